ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
BUILD ?= $(ROOT)/build/unit/enc_input
RTL := $(ROOT)/rtl
VERILATOR ?= verilator
SEEDS ?= 1 2 3 4 5 6 7 8
FRAMES ?= 40
TOP_SEEDS ?= 1 2 3 4
TOP_FRAMES ?= 12
RUN_JOBS ?= $(or $(JOBS),4)
# TOP_MODELS names a folder of the top-level bench's models (<build>/enc/Vhsr_enc__ALL.a), which
# the whole-encoder check then links instead of verilating the encoder again.
TOP_MODELS ?=
CXX ?= g++
VERILATOR_INCLUDE := $(shell $(VERILATOR) --getenv VERILATOR_ROOT 2>/dev/null)/include
# runtime headers shipped with a model, else Verilator's own
runtime_include = $(or $(patsubst %/verilated.h,%,$(firstword $(wildcard $(1)/*/include/verilated.h))),$(VERILATOR_INCLUDE))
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
TB_DEFINES = -DTB_NUM_SLICES=$(word 1,$(PARAMS_$(1))) -DTB_PIXELS_PER_BEAT=$(word 2,$(PARAMS_$(1))) \
  -DTB_MAX_SLICE_WIDTH=$(word 3,$(PARAMS_$(1))) -DTB_MIN_SLICE_WIDTH=$(MIN_WIDTH)

ifeq ($(TOP_MODELS),)
define top_bench
$(BUILD)/top_$(1)/Vhsr_enc: $(RTL_DEPENDS) tb_enc_top.cpp input_reference.h $(MODEL)/hsr_model.cpp $(MODEL)/hsr_model.h
	@mkdir -p $(BUILD)/top_$(1)
	$(VERILATOR) --cc --exe --build -j 2 --assert --x-assign unique --x-initial unique \
	  -Wno-fatal -Wno-lint -Wno-style --top-module hsr_enc --Mdir $(BUILD)/top_$(1) -o Vhsr_enc \
	  -GNUM_SLICES=$(word 1,$(PARAMS_$(1))) -GPIXELS_PER_BEAT=$(word 2,$(PARAMS_$(1))) \
	  -GMAX_SLICE_WIDTH=$(word 3,$(PARAMS_$(1))) \
	  -CFLAGS "-O1 -std=c++17 $(TB_DEFINES)" \
	  -CFLAGS -I$(MODEL) -F $(RTL)/macro_models.f -F $(RTL)/hsr_enc.f \
	  $(CURDIR)/tb_enc_top.cpp $(MODEL)/hsr_model.cpp
endef
else
# The top-level bench verilated that model from the same file lists and parameters, with the same
# assertions and X handling, so only the harness and the reference model are compiled here.
define top_bench
$(BUILD)/top_$(1)/tb_enc_top.o: tb_enc_top.cpp input_reference.h $(MODEL)/hsr_model.h \
  $(wildcard $(TOP_MODELS)/$(1)/enc/Vhsr_enc__ALL.a)
	@test -f $(TOP_MODELS)/$(1)/enc/Vhsr_enc__ALL.a || { echo "FAIL  enc_input: no encoder model in $(TOP_MODELS)/$(1)/enc"; exit 1; }
	@mkdir -p $(BUILD)/top_$(1)
	$(OBJCACHE) $(CXX) -O2 -std=c++17 $(TB_DEFINES) -I$(MODEL) -I$(TOP_MODELS)/$(1)/enc \
	  -isystem $(call runtime_include,$(TOP_MODELS)/$(1)/enc) \
	  -isystem $(call runtime_include,$(TOP_MODELS)/$(1)/enc)/vltstd -c -o $$@ tb_enc_top.cpp

$(BUILD)/top_$(1)/Vhsr_enc: $(BUILD)/top_$(1)/tb_enc_top.o $(BUILD)/hsr_model.o \
  $(wildcard $(TOP_MODELS)/$(1)/enc/Vhsr_enc__ALL.a)
	$(CXX) -o $$@ $$(filter %.o,$$^) $(TOP_MODELS)/$(1)/enc/Vhsr_enc__ALL.a $(TOP_MODELS)/$(1)/enc/libverilated.a \
	  -lpthread
endef

$(BUILD)/hsr_model.o: $(MODEL)/hsr_model.cpp $(MODEL)/hsr_model.h
	@mkdir -p $(BUILD)
	$(OBJCACHE) $(CXX) -O2 -std=c++17 -c -o $@ $<
endif

$(foreach b,$(BUILDS),$(eval $(call bench,$(b))))
$(foreach b,$(BUILDS),$(eval $(call top_bench,$(b))))

# RUNS
# Every seed is a process of its own, RUN_JOBS at a time, with the whole-encoder runs first as
# they take longest. The logs are printed in a fixed order once all have ended.
INPUT_RUNS := $(foreach b,$(BUILDS),$(foreach s,$(SEEDS),input:$(b):$(s)))
TOP_RUNS := $(foreach b,$(BUILDS),$(foreach s,$(TOP_SEEDS),top:$(b):$(s)))

define run_list
	@mkdir -p $(BUILD)/runs; for run in $(1); do rm -f $(BUILD)/runs/$$(echo $$run | tr ':' '_').*; done
	@for run in $(1); do echo $$run | tr ':' ' '; done | xargs -P $(RUN_JOBS) -n 3 sh -c \
	  'case $$0 in input) bench=$(BUILD)/$$1/Vtb_enc_input; frames=$(FRAMES) ;; \
	                  *) bench=$(BUILD)/top_$$1/Vhsr_enc; frames=$(TOP_FRAMES) ;; esac; \
	   $$bench +seed=$$2 +frames=$$frames > $(BUILD)/runs/$$0_$$1_$$2.log 2>&1; \
	   echo $$? > $(BUILD)/runs/$$0_$$1_$$2.rc'
	@failed=0; for run in $(1); do name=$$(echo $$run | tr ':' '_'); cat $(BUILD)/runs/$$name.log; \
	  if [ "$$(cat $(BUILD)/runs/$$name.rc 2>/dev/null)" != 0 ] || ! grep -q '^PASS  enc_' $(BUILD)/runs/$$name.log; then \
	    echo "FAIL  enc_input run $$run (exit status $$(cat $(BUILD)/runs/$$name.rc 2>/dev/null || echo none))"; \
	    failed=$$((failed + 1)); fi; \
	done; test $$failed -eq 0
endef

.PHONY: run-input run-top

run: $(foreach b,$(BUILDS),$(BUILD)/$(b)/Vtb_enc_input $(BUILD)/top_$(b)/Vhsr_enc)
	$(call run_list,$(TOP_RUNS) $(INPUT_RUNS))

run-input: $(foreach b,$(BUILDS),$(BUILD)/$(b)/Vtb_enc_input)
	$(call run_list,$(INPUT_RUNS))

run-top: $(foreach b,$(BUILDS),$(BUILD)/top_$(b)/Vhsr_enc)
	$(call run_list,$(TOP_RUNS))

clean:
	rm -rf $(BUILD)
