ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
BUILD ?= $(ROOT)/build/unit/enc_input
RTL := $(ROOT)/rtl
VERILATOR ?= verilator
SEEDS ?= 1 2 3 4 5 6 7 8
FRAMES ?= 40

SRCS := $(RTL)/hsr_pkg.sv $(RTL)/hsr_regs_pkg.sv $(RTL)/hsr_reset_sync.sv $(RTL)/hsr_fifo.sv \
        $(RTL)/hsr_fifo_chk.sv $(RTL)/hsr_apb_slave.sv $(RTL)/hsr_cfg_stage.sv \
        $(RTL)/hsr_cfg_derive.sv $(RTL)/hsr_cfg_check.sv $(RTL)/hsr_cfg_bank.sv $(RTL)/hsr_regs.sv \
        $(RTL)/hsr_regs_chk.sv $(RTL)/hsr_enc_splitter.sv $(RTL)/hsr_enc_splitter_chk.sv \
        $(RTL)/hsr_chunk_packer.sv $(RTL)/hsr_chunk_packer_chk.sv tb_enc_input.sv

# Both builds' port shapes: slices, pixels per beat, widest slice
BUILDS := small large
PARAMS_small := 2 2 1280
PARAMS_large := 8 8 960

.PHONY: all run clean

all: run

define bench
$(BUILD)/$(1)/Vtb_enc_input: $(SRCS) tb_enc_input.cpp
	@mkdir -p $(BUILD)/$(1)
	$(VERILATOR) --cc --exe --build -j 2 --assert --x-assign unique --x-initial unique \
	  -Wno-fatal -Wno-lint -Wno-style --top-module tb_enc_input --Mdir $(BUILD)/$(1) -o Vtb_enc_input \
	  -GNUM_SLICES=$(word 1,$(PARAMS_$(1))) -GPIXELS_PER_BEAT=$(word 2,$(PARAMS_$(1))) \
	  -GMAX_SLICE_WIDTH=$(word 3,$(PARAMS_$(1))) \
	  -CFLAGS "-O1 -std=c++17 -DTB_NUM_SLICES=$(word 1,$(PARAMS_$(1))) \
	  -DTB_PIXELS_PER_BEAT=$(word 2,$(PARAMS_$(1))) -DTB_MAX_SLICE_WIDTH=$(word 3,$(PARAMS_$(1)))" \
	  -CFLAGS -I$(ROOT)/sw $(SRCS) tb_enc_input.cpp
endef

$(foreach b,$(BUILDS),$(eval $(call bench,$(b))))

run: $(foreach b,$(BUILDS),$(BUILD)/$(b)/Vtb_enc_input)
	@set -e; for build in $(BUILDS); do for seed in $(SEEDS); do \
	  $(BUILD)/$$build/Vtb_enc_input +seed=$$seed +frames=$(FRAMES); done; done

clean:
	rm -rf $(BUILD)
