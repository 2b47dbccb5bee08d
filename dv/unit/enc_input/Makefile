ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
BUILD ?= $(ROOT)/build/unit/enc_input
RTL := $(ROOT)/rtl
VERILATOR ?= verilator
SEEDS ?= 1 2 3 4 5 6 7 8
FRAMES ?= 40
TOP_SEEDS ?= 1 2 3 4
TOP_FRAMES ?= 12
MODEL := $(ROOT)/dv/model
MIN_WIDTH := $(shell sed -n 's/.*MIN_SLICE_WIDTH *= *\([0-9][0-9]*\);.*/\1/p' $(RTL)/hsr_pkg.sv)
ifeq ($(MIN_WIDTH),)
$(error MIN_SLICE_WIDTH not found in $(RTL)/hsr_pkg.sv)
endif
RTL_DEPENDS := $(wildcard $(RTL)/*.sv $(RTL)/*.f $(RTL)/macro_models/*.sv)

SRCS := $(RTL)/hsr_pkg.sv $(RTL)/hsr_regs_pkg.sv $(RTL)/hsr_reset_sync.sv $(RTL)/hsr_fifo.sv \
        $(RTL)/hsr_fifo_chk.sv $(RTL)/hsr_apb_slave.sv $(RTL)/hsr_cfg_stage.sv \
        $(RTL)/hsr_cfg_derive.sv $(RTL)/hsr_cfg_check.sv $(RTL)/hsr_cfg_bank.sv $(RTL)/hsr_regs.sv \
        $(RTL)/hsr_regs_chk.sv $(RTL)/hsr_enc_splitter.sv $(RTL)/hsr_enc_splitter_chk.sv \
        $(RTL)/hsr_crc_step.sv $(RTL)/hsr_crc_step_chk.sv $(RTL)/hsr_chunk_packer.sv \
        $(RTL)/hsr_chunk_packer_chk.sv tb_enc_input.sv

# Both builds' port shapes: slices, pixels per beat, widest slice
BUILDS := small large
PARAMS_small := 2 2 1280
PARAMS_large := 8 8 960

.PHONY: all run clean

all: run

define bench
$(BUILD)/$(1)/Vtb_enc_input: $(SRCS) tb_enc_input.cpp input_reference.h
	@mkdir -p $(BUILD)/$(1)
	$(VERILATOR) --cc --exe --build -j 2 --assert --x-assign unique --x-initial unique \
	  -Wno-fatal -Wno-lint -Wno-style --top-module tb_enc_input --Mdir $(BUILD)/$(1) -o Vtb_enc_input \
	  -GNUM_SLICES=$(word 1,$(PARAMS_$(1))) -GPIXELS_PER_BEAT=$(word 2,$(PARAMS_$(1))) \
	  -GMAX_SLICE_WIDTH=$(word 3,$(PARAMS_$(1))) \
	  -CFLAGS "-O1 -std=c++17 -DTB_NUM_SLICES=$(word 1,$(PARAMS_$(1))) \
	  -DTB_PIXELS_PER_BEAT=$(word 2,$(PARAMS_$(1))) -DTB_MAX_SLICE_WIDTH=$(word 3,$(PARAMS_$(1))) -DTB_MIN_SLICE_WIDTH=$(MIN_WIDTH)" \
	  -CFLAGS -I$(ROOT)/sw $(SRCS) tb_enc_input.cpp
endef

# The whole encoder against the model, on the same damaged streams
define top_bench
$(BUILD)/top_$(1)/Vhsr_enc: $(RTL_DEPENDS) tb_enc_top.cpp input_reference.h $(MODEL)/hsr_model.cpp $(MODEL)/hsr_model.h
	@mkdir -p $(BUILD)/top_$(1)
	$(VERILATOR) --cc --exe --build -j 2 --assert --x-assign unique --x-initial unique \
	  -Wno-fatal -Wno-lint -Wno-style --top-module hsr_enc --Mdir $(BUILD)/top_$(1) -o Vhsr_enc \
	  -GNUM_SLICES=$(word 1,$(PARAMS_$(1))) -GPIXELS_PER_BEAT=$(word 2,$(PARAMS_$(1))) \
	  -GMAX_SLICE_WIDTH=$(word 3,$(PARAMS_$(1))) \
	  -CFLAGS "-O1 -std=c++17 -DTB_NUM_SLICES=$(word 1,$(PARAMS_$(1))) \
	  -DTB_PIXELS_PER_BEAT=$(word 2,$(PARAMS_$(1))) -DTB_MAX_SLICE_WIDTH=$(word 3,$(PARAMS_$(1))) -DTB_MIN_SLICE_WIDTH=$(MIN_WIDTH)" \
	  -CFLAGS -I$(MODEL) -F $(RTL)/macro_models.f -F $(RTL)/hsr_enc.f \
	  $(CURDIR)/tb_enc_top.cpp $(MODEL)/hsr_model.cpp
endef

$(foreach b,$(BUILDS),$(eval $(call bench,$(b))))
$(foreach b,$(BUILDS),$(eval $(call top_bench,$(b))))

run: $(foreach b,$(BUILDS),$(BUILD)/$(b)/Vtb_enc_input $(BUILD)/top_$(b)/Vhsr_enc)
	@set -e; for build in $(BUILDS); do for seed in $(SEEDS); do \
	  $(BUILD)/$$build/Vtb_enc_input +seed=$$seed +frames=$(FRAMES); done; done
	@set -e; for build in $(BUILDS); do for seed in $(TOP_SEEDS); do \
	  $(BUILD)/top_$$build/Vhsr_enc +seed=$$seed +frames=$(TOP_FRAMES); done; done

clean:
	rm -rf $(BUILD)
