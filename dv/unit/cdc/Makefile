ROOT    ?= $(abspath ../../..)
BUILD   ?= $(ROOT)/build/unit/cdc
RTL     ?= $(ROOT)/rtl
SEEDS   ?= 1 2 3

VERILATOR ?= verilator

SOURCES := $(addprefix $(RTL)/,hsr_reset_sync.sv hsr_cdc_sync.sv hsr_cdc_sync_chk.sv \
  hsr_cdc_half_reset.sv hsr_cdc_reset_chk.sv hsr_cdc_fifo.sv hsr_cdc_fifo_chk.sv hsr_cdc_handshake.sv \
  hsr_cdc_handshake_chk.sv) tb_cdc.sv
SIM := $(BUILD)/obj/Vtb_cdc

include ../rtl_home.mk
include $(ROOT)/tools/tools.mk

# FOUR-STATE START
# XSTART_DESIGN may name netlists and their cell models in place of the RTL.
XSTART_DESIGN ?= $(filter-out tb_cdc.sv,$(SOURCES))
XSTART_NAME ?= cdc xstart
XSTART_LOG = $(BUILD)/xstart/sim.log

.PHONY: test xstart clean

$(SIM): $(SOURCES)
	@mkdir -p $(BUILD)/obj
	$(VERILATE) --binary --timing -j 2 --assert -Wno-fatal -Wno-lint -Wno-style \
	  --top-module tb_cdc --Mdir $(abspath $(BUILD))/obj -O2 $(call from_home,$(SOURCES)) \
	  > $(abspath $(BUILD))/build.log 2>&1 || (tail -40 $(abspath $(BUILD))/build.log; exit 1)

test: $(SIM)
	@fail=0; for seed in $(SEEDS); do \
	  $(SIM) +seed=$$seed > $(BUILD)/seed$$seed.log 2>&1; \
	  if [ $$? -eq 0 ] && grep -q "^PASS" $(BUILD)/seed$$seed.log; then \
	    echo "PASS  cdc seed $$seed: $$(grep -h '^fifo\|^measure' $(BUILD)/seed$$seed.log | tr '\n' ' ')"; \
	  else echo "FAIL  cdc seed $$seed: $$(grep -m3 'ERROR\|FAIL\|%Error' $(BUILD)/seed$$seed.log | tr '\n' ' ')"; \
	    fail=1; fi; \
	done; exit $$fail

xstart:
	@mkdir -p $(BUILD)/xstart
	@$(call sim_bench,tb_cdc_xstart,$(XSTART_DESIGN) $(abspath tb_cdc_xstart.sv)) > $(XSTART_LOG) 2>&1; \
	status=$$?; \
	if [ $$status -eq 0 ] && grep -q '^PASS' $(XSTART_LOG); then \
	  grep '^case ' $(XSTART_LOG); echo "PASS  $(XSTART_NAME): $$(sed -n 's/^PASS *//p' $(XSTART_LOG))"; \
	else \
	  grep -o 'FAIL  .*' $(XSTART_LOG) | head -60; \
	  grep -o 'hsr_cdc_[a-z_]*: .*' $(XSTART_LOG) | sort | uniq -c | sort -rn | head -5; \
	  grep -m3 -A1 'hsr_cdc_[a-z_]*: ' $(XSTART_LOG); \
	  grep -q 'FAIL  \|hsr_cdc_[a-z_]*: ' $(XSTART_LOG) || tail -20 $(XSTART_LOG); \
	  first=$$(grep -m1 -o 'hsr_cdc_[a-z_]*: .*' $(XSTART_LOG)); \
	  echo "FAIL  $(XSTART_NAME) (exit $$status)$${first:+: $$first}"; echo "log in $(XSTART_LOG)"; exit 1; \
	fi

clean:
	rm -rf $(BUILD)
