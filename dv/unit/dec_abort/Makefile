ROOT    ?= $(abspath ../../..)
BUILD   ?= $(ROOT)/build/unit/dec_abort
RTL     := $(ROOT)/rtl
CONFIGS ?= small large
SEED    ?= 7
SEEDS   ?= 1 2 3
JOBS    ?= 2

VERILATOR ?= verilator

.PHONY: test raster traffic clean

test: raster traffic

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

# TRAFFIC
# The top-level testbench, with the decoder inside a wrapper that stands in for the input
# side's frame abort. The first test meets a short frame; the others check that the stand-in
# and the back half leave normal traffic alone.
TESTS ?= reset_encoder_mid_traffic reset_decoder_mid_traffic reset_first_cycle short_frames_backpressure

WRAP := $(abspath hsr_dec_abort_wrap.sv)
TB_BUILD := $(BUILD)/tb
RESULTS := $(BUILD)/results

traffic:
	$(MAKE) -C $(ROOT)/dv build BUILD=$(TB_BUILD) CONFIGS="$(CONFIGS)" TOP_dec=hsr_dec_abort_wrap WRAP_dec=$(WRAP)
	@rm -rf $(RESULTS) && mkdir -p $(RESULTS)
	@for c in $(CONFIGS); do for t in $(TESTS); do echo "$$c $$t"; done; done | xargs -P $(JOBS) -n 2 sh -c \
	  'mkdir -p $(RESULTS)/$$0/$$1; $(TB_BUILD)/verilator/$$0/hsr_tb --suite test --test $$1 \
	   --workdir $(RESULTS)/$$0/$$1 +verilator+rand+reset+2 +verilator+seed+$(SEED) > $(RESULTS)/$$0/$$1/log 2>&1; true'
	@pass=0; fail=0; for c in $(CONFIGS); do for t in $(TESTS); do \
	  if grep -q "^RESULT PASS" $(RESULTS)/$$c/$$t/log; then echo "PASS  $$c/$$t"; pass=$$((pass+1)); \
	  else echo "FAIL  $$c/$$t: $$(grep -h '^RESULT\|^ERROR' $(RESULTS)/$$c/$$t/log | head -2 | tr '\n' ' ')"; \
	    fail=$$((fail+1)); fi; \
	done; done; echo "$$pass passed, $$fail failed"; test $$fail -eq 0

clean:
	rm -rf $(BUILD)
