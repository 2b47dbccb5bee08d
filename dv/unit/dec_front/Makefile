ROOT    ?= $(abspath ../../..)
BUILD   ?= $(ROOT)/build/decfront
RTL     := $(ROOT)/rtl
SEED    ?= 1
CASES   ?= 40

VERILATOR ?= verilator
SLANG     ?= slang
FORMAT    ?= verible-verilog-format

# Sources of the units under test, then what they instantiate
OWN_SOURCES := \
	$(RTL)/hsr_chunk_demux.sv \
	$(RTL)/hsr_chunk_demux_chk.sv \
	$(RTL)/hsr_dec_rxbuf.sv \
	$(RTL)/hsr_dec_rxbuf_chk.sv \
	$(RTL)/hsr_dec_wordq.sv \
	$(RTL)/hsr_dec_funnel.sv \
	$(RTL)/hsr_dec_ssdec.sv \
	$(RTL)/hsr_dec_parse.sv \
	$(RTL)/hsr_dec_front.sv \
	$(RTL)/hsr_dec_front_chk.sv

USED_SOURCES := \
	$(RTL)/hsr_crc_step.sv \
	$(RTL)/hsr_fifo.sv \
	$(RTL)/hsr_fifo_chk.sv \
	$(RTL)/hsr_ram_pkg.sv \
	$(RTL)/hsr_ram_sp.sv \
	$(RTL)/hsr_ram_sp_chk.sv \
	$(RTL)/macro_models/hsr_sim_ram_sp.sv \
	$(RTL)/macro_models/fakeram7_128x64.sv \
	$(RTL)/hsr_rate_ctrl.sv \
	$(RTL)/hsr_rate_ctrl_chk.sv

SOURCES := $(RTL)/hsr_pkg.sv $(USED_SOURCES) $(OWN_SOURCES) tb_dec_front.sv
SIM     := $(BUILD)/obj/Vtb_dec_front

include ../rtl_home.mk

.PHONY: all test lint format clean trace

all: $(SIM)

$(SIM): $(SOURCES) test_dec_front.cpp | $(BUILD)
	$(VERILATE) --cc --exe --build -j 2 --assert -Wno-fatal -Wno-lint -Wno-style \
		--top-module tb_dec_front --Mdir $(abspath $(BUILD))/obj -O2 \
		-CFLAGS "-O2 -std=c++17" $(call from_home,$(SOURCES) test_dec_front.cpp) \
		> $(abspath $(BUILD))/build.log 2>&1 || (tail -40 $(abspath $(BUILD))/build.log; exit 1)

test: $(SIM)
	($(SIM) +seed=$(SEED) +cases=$(CASES); echo $$? > $(BUILD)/test.status) | tee $(BUILD)/test.log; exit $$(cat $(BUILD)/test.status)

# Lint of the units this folder tests; the files of other units are linted by their owners.
lint: | $(BUILD)
	$(VERILATOR) --lint-only -Wall --top-module tb_dec_front lint_waivers.vlt $(SOURCES)
	$(SLANG) --top tb_dec_front -q $(SOURCES)

format:
	$(FORMAT) --inplace $(OWN_SOURCES) tb_dec_front.sv

$(BUILD):
	mkdir -p $@

clean:
	rm -rf $(BUILD)/obj $(BUILD)/obj_trace $(BUILD)/*.log $(BUILD)/test.status $(BUILD)/trace.vcd

# Waveform build for debugging, written to $(BUILD)/trace.vcd
trace: $(SOURCES) test_dec_front.cpp | $(BUILD)
	$(VERILATOR) --cc --exe --build -j 2 --assert --trace -Wno-fatal -Wno-lint -Wno-style \
		--top-module tb_dec_front --Mdir $(BUILD)/obj_trace -O2 \
		-CFLAGS "-O2 -std=c++17 -DTRACE=\\\"$(BUILD)/trace.vcd\\\"" $(SOURCES) \
		$(abspath test_dec_front.cpp) > $(BUILD)/build_trace.log 2>&1 || \
		(tail -40 $(BUILD)/build_trace.log; exit 1)
