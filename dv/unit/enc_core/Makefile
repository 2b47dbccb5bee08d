ROOT      := ../../..
RTL       := $(ROOT)/rtl
BUILD     := $(ROOT)/build/enccore/unit
VERILATOR ?= verilator
SEEDS     ?= 1 2 3 4 5 6 7 8
# Seeds of the core bench run again with stalls in half the cycles, which hold the decisions back
# while the colour history's copies and pushes go on.
STALL_SEEDS ?= 1 2

CORE_SRCS := \
  $(RTL)/hsr_pkg.sv \
  $(RTL)/hsr_enc_core_pkg.sv \
  $(RTL)/hsr_ram_pkg.sv \
  $(RTL)/hsr_ram_sp.sv \
  $(addprefix $(RTL)/,$(shell cat $(RTL)/macro_models.f)) \
  $(RTL)/hsr_color_fwd.sv \
  $(RTL)/hsr_linebuf.sv \
  $(RTL)/hsr_linebuf_chk.sv \
  $(RTL)/hsr_rate_ctrl.sv \
  $(RTL)/hsr_rate_ctrl_chk.sv \
  $(RTL)/hsr_enc_ich.sv \
  $(RTL)/hsr_enc_ich_chk.sv \
  $(RTL)/hsr_enc_lookahead.sv \
  $(RTL)/hsr_enc_ich_match.sv \
  $(RTL)/hsr_enc_ich_match_chk.sv \
  $(RTL)/hsr_enc_decide.sv \
  $(RTL)/hsr_enc_loop.sv \
  $(RTL)/hsr_enc_sizes.sv \
  $(RTL)/hsr_enc_core.sv \
  $(RTL)/hsr_enc_core_chk.sv

LINEBUF_SRCS := $(RTL)/hsr_pkg.sv $(RTL)/hsr_ram_pkg.sv $(RTL)/hsr_ram_sp.sv \
  $(addprefix $(RTL)/,$(shell cat $(RTL)/macro_models.f)) \
  $(RTL)/hsr_linebuf.sv $(RTL)/hsr_linebuf_chk.sv

RATE_SRCS := $(RTL)/hsr_pkg.sv $(RTL)/hsr_rate_ctrl.sv $(RTL)/hsr_rate_ctrl_chk.sv

TB_SRCS := tb_cfg_banks.sv

# The model's C++ goes into 16 files rather than one per build job, so that a mutant recompiles
# only the files its line reaches and finds the rest in the compiler cache.
VFLAGS := --cc --exe --build -j 2 --output-groups 16 --assert -Wno-fatal -Wno-lint -Wno-style \
  --top-module tb_enc_core -O2 -CFLAGS "-O1 -std=c++17"

include ../rtl_home.mk

.PHONY: all run trace lint clean

all: run

$(BUILD)/Vtb_enc_core: $(CORE_SRCS) $(TB_SRCS) tb_enc_core.sv tb_enc_core.cpp tb_config.h
	@mkdir -p $(BUILD)
	$(VERILATE) $(VFLAGS) --Mdir $(abspath $(BUILD)) -o Vtb_enc_core \
	  $(call from_home,$(CORE_SRCS) $(TB_SRCS) tb_enc_core.sv tb_enc_core.cpp)

$(BUILD)/rate/Vtb_rate_ctrl: $(RATE_SRCS) $(TB_SRCS) tb_rate_ctrl.sv tb_rate_ctrl.cpp tb_config.h
	@mkdir -p $(BUILD)/rate
	$(VERILATE) $(subst tb_enc_core,tb_rate_ctrl,$(VFLAGS)) --Mdir $(abspath $(BUILD))/rate -o Vtb_rate_ctrl \
	  $(call from_home,$(RATE_SRCS) $(TB_SRCS) tb_rate_ctrl.sv tb_rate_ctrl.cpp)

$(BUILD)/large/Vtb_enc_core: $(CORE_SRCS) $(TB_SRCS) tb_enc_core.sv tb_enc_core.cpp tb_config.h
	@mkdir -p $(BUILD)/large
	$(VERILATE) $(VFLAGS) -GMAX_SLICE_WIDTH=960 --Mdir $(abspath $(BUILD))/large -o Vtb_enc_core \
	  $(call from_home,$(CORE_SRCS) $(TB_SRCS) tb_enc_core.sv tb_enc_core.cpp)

$(BUILD)/linebuf/Vtb_linebuf: $(LINEBUF_SRCS) tb_linebuf.sv tb_linebuf.cpp
	@mkdir -p $(BUILD)/linebuf
	$(VERILATE) $(subst tb_enc_core,tb_linebuf,$(VFLAGS)) -GMAX_SLICE_WIDTH=960 --Mdir $(abspath $(BUILD))/linebuf \
	  -o Vtb_linebuf $(call from_home,$(LINEBUF_SRCS) tb_linebuf.sv tb_linebuf.cpp)

run: $(BUILD)/linebuf/Vtb_linebuf $(BUILD)/Vtb_enc_core $(BUILD)/large/Vtb_enc_core $(BUILD)/rate/Vtb_rate_ctrl
	@set -e; for seed in $(SEEDS); do $(BUILD)/linebuf/Vtb_linebuf +seed=$$seed +max_width=960; done
	@set -e; for seed in $(SEEDS); do $(BUILD)/rate/Vtb_rate_ctrl +seed=$$seed; done
	@set -e; for seed in $(SEEDS); do $(BUILD)/Vtb_enc_core +seed=$$seed +max_width=1280; done
	@set -e; for seed in $(STALL_SEEDS); do $(BUILD)/Vtb_enc_core +seed=$$seed +max_width=1280 +stall_pct=50; done
	@set -e; for seed in $(SEEDS); do $(BUILD)/large/Vtb_enc_core +seed=$$seed +max_width=960; done

# Each bench alone, for a run that needs only one of them
.PHONY: run-linebuf run-rate run-core
run-linebuf: $(BUILD)/linebuf/Vtb_linebuf
	@set -e; for seed in $(SEEDS); do $(BUILD)/linebuf/Vtb_linebuf +seed=$$seed +max_width=960; done

run-rate: $(BUILD)/rate/Vtb_rate_ctrl
	@set -e; for seed in $(SEEDS); do $(BUILD)/rate/Vtb_rate_ctrl +seed=$$seed; done

run-core: $(BUILD)/Vtb_enc_core
	@set -e; for seed in $(SEEDS); do $(BUILD)/Vtb_enc_core +seed=$$seed +max_width=1280; done
	@set -e; for seed in $(STALL_SEEDS); do $(BUILD)/Vtb_enc_core +seed=$$seed +max_width=1280 +stall_pct=50; done

# One seed of the core test with a waveform, written into the build folder.
SEED ?= 1
trace: $(CORE_SRCS) $(TB_SRCS) tb_enc_core.sv tb_enc_core.cpp tb_config.h
	@mkdir -p $(BUILD)/trace
	$(VERILATOR) $(VFLAGS) --trace -CFLAGS -DTRACE --Mdir $(BUILD)/trace -o Vtb_enc_core \
	  $(CORE_SRCS) $(TB_SRCS) tb_enc_core.sv tb_enc_core.cpp
	cd $(BUILD)/trace && ./Vtb_enc_core +seed=$(SEED) +max_width=1280

lint:
	$(VERILATOR) --lint-only -Wall $(RTL)/lint/verilator.vlt --top-module hsr_rate_ctrl $(RTL)/hsr_pkg.sv $(RTL)/hsr_rate_ctrl.sv $(RTL)/hsr_rate_ctrl_chk.sv
	$(VERILATOR) --lint-only -Wall $(RTL)/lint/verilator.vlt --top-module hsr_linebuf $(RTL)/hsr_pkg.sv $(RTL)/hsr_ram_pkg.sv $(RTL)/hsr_ram_sp.sv $(addprefix $(RTL)/,$(shell cat $(RTL)/macro_models.f)) $(RTL)/hsr_linebuf.sv $(RTL)/hsr_linebuf_chk.sv
	$(VERILATOR) --lint-only -Wall $(RTL)/lint/verilator.vlt --top-module hsr_enc_core $(CORE_SRCS)
	slang -F $(RTL)/lint/slang.f --top hsr_enc_core $(CORE_SRCS)

clean:
	rm -rf $(BUILD)
