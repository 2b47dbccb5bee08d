ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
BUILD ?= $(ROOT)/build/encbits/enc_mux
RTL := $(ROOT)/rtl
INFRA_SRCS ?= $(RTL)/hsr_ram_pkg.sv $(RTL)/hsr_ram_1r1w.sv $(RTL)/hsr_ram_1r1w_chk.sv $(RTL)/hsr_fifo.sv $(RTL)/hsr_fifo_chk.sv \
              $(RTL)/macro_models/hsr_sim_regfile.sv $(wildcard $(RTL)/macro_models/fakeregfile_*.sv)
SRCS := $(RTL)/hsr_pkg.sv $(INFRA_SRCS) \
        $(RTL)/hsr_enc_balance.sv $(RTL)/hsr_enc_muxmodel.sv \
        $(RTL)/hsr_enc_balance_chk.sv $(RTL)/hsr_enc_muxmodel_chk.sv \
        $(ROOT)/dv/unit/enc_mux/tb_enc_mux.sv
SEEDS ?= 1 2 3 4 5 6 7 8
LINES ?= 300

.PHONY: all run clean

all: run

$(BUILD)/Vtb_enc_mux: $(SRCS) $(ROOT)/dv/unit/enc_mux/tb_enc_mux.cpp
	verilator --cc --exe --build -j 2 --assert --x-assign unique --x-initial unique \
	  -Wno-fatal -Wno-lint -Wno-style --top-module tb_enc_mux --Mdir $(BUILD) -o Vtb_enc_mux \
	  -CFLAGS -O1 $(SRCS) $(ROOT)/dv/unit/enc_mux/tb_enc_mux.cpp

run: $(BUILD)/Vtb_enc_mux
	@for seed in $(SEEDS); do $(BUILD)/Vtb_enc_mux +seed=$$seed +lines=$(LINES) || exit 1; done

clean:
	rm -rf $(BUILD)
