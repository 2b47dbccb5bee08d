ROOT    ?= $(abspath ../../..)
BUILD   ?= $(ROOT)/build/deccrc
RTL     := $(ROOT)/rtl
SEED    ?= 1
FRAMES  ?= 300

VERILATOR ?= verilator
SLANG     ?= slang

SOURCES := $(RTL)/hsr_pkg.sv $(RTL)/hsr_fifo.sv $(RTL)/hsr_fifo_chk.sv $(RTL)/hsr_crc_step.sv \
	$(RTL)/hsr_chunk_demux.sv $(RTL)/hsr_chunk_demux_chk.sv tb_dec_crc.sv
SIM     := $(BUILD)/obj/Vtb_dec_crc

.PHONY: all test lint clean

all: $(SIM)

$(SIM): $(SOURCES) test_dec_crc.cpp | $(BUILD)
	$(VERILATOR) --cc --exe --build -j 2 --assert -Wno-fatal -Wno-lint -Wno-style \
		--top-module tb_dec_crc --Mdir $(BUILD)/obj -O2 \
		-CFLAGS "-O2 -std=c++17" $(SOURCES) $(abspath test_dec_crc.cpp) \
		> $(BUILD)/build.log 2>&1 || (tail -40 $(BUILD)/build.log; exit 1)

test: $(SIM)
	($(SIM) +seed=$(SEED) +frames=$(FRAMES); echo $$? > $(BUILD)/test.status) | tee $(BUILD)/test.log; exit $$(cat $(BUILD)/test.status)

lint: | $(BUILD)
	$(VERILATOR) --lint-only -Wall --top-module tb_dec_crc $(ROOT)/rtl/lint/verilator.vlt $(SOURCES)
	$(SLANG) --top tb_dec_crc -q $(SOURCES)

$(BUILD):
	mkdir -p $@

clean:
	rm -rf $(BUILD)/obj $(BUILD)/*.log $(BUILD)/test.status
