ROOT    ?= $(abspath ../../..)
BUILD   ?= $(ROOT)/build/unit/dec_abort
RTL     := $(ROOT)/rtl
SEEDS   ?= 1 2 3

VERILATOR ?= verilator

.PHONY: test raster clean

test: raster

# RASTER BENCH
# Two output buffers and the raster output, with frame aborts at random times.
RASTER_SOURCES := $(RTL)/hsr_pkg.sv $(RTL)/hsr_fifo.sv $(RTL)/hsr_fifo_chk.sv $(RTL)/hsr_ram_pkg.sv $(RTL)/hsr_ram_1r1w.sv \
  $(RTL)/hsr_ram_1r1w_chk.sv $(addprefix $(RTL)/,$(shell cat $(RTL)/macro_models.f)) \
  $(RTL)/hsr_dec_outbuf.sv $(RTL)/hsr_dec_outbuf_chk.sv $(RTL)/hsr_raster_out.sv \
  $(RTL)/hsr_raster_out_chk.sv tb_raster_abort.sv
RASTER_SIM := $(BUILD)/raster/Vtb_raster_abort

$(RASTER_SIM): $(RASTER_SOURCES)
	@mkdir -p $(BUILD)/raster
	$(VERILATOR) --binary --timing -j 2 --assert -Wno-fatal -Wno-lint -Wno-style \
	  --top-module tb_raster_abort --Mdir $(BUILD)/raster -O2 $(RASTER_SOURCES) \
	  > $(BUILD)/raster/build.log 2>&1 || (tail -40 $(BUILD)/raster/build.log; exit 1)

raster: $(RASTER_SIM)
	@fail=0; for seed in $(SEEDS); do \
	  $(RASTER_SIM) +seed=$$seed > $(BUILD)/raster/seed$$seed.log 2>&1; \
	  if [ $$? -eq 0 ] && grep -q "^PASS" $(BUILD)/raster/seed$$seed.log; then \
	    echo "PASS  raster_abort seed $$seed: $$(grep 'aborts' $(BUILD)/raster/seed$$seed.log)"; \
	  else echo "FAIL  raster_abort seed $$seed: $$(grep -m3 'ERROR\|FAIL\|%Error' $(BUILD)/raster/seed$$seed.log | tr '\n' ' ')"; \
	    fail=1; fi; \
	done; exit $$fail

clean:
	rm -rf $(BUILD)
