GATESYN ?= gatesyn
POPPY ?= poppy
EQCHECK ?= eqcheck
LAYPNR ?= laypnr

# ELABORATION CHECK
# The macro models are read as trusted sources and kept as black boxes, because synthesis takes
# the macros from their Liberty files.
ELAB_MACROS = $(foreach model,$(MACRO_MODELS),--ours $(model) --blackbox $(basename $(notdir $(model))))

# $(call elab_check,top,file list,parameter overrides as NAME=VALUE)
elab_check = $(GATESYN) lint --top $(1) --rules chip --no-latches $(ELAB_MACROS) -F $(2) \
  $(addprefix -G,$(3))

# SIMULATOR
# SIM_VERILATE takes Verilator's options and the same C++ harness. SIM_RUN compiles and runs a
# SystemVerilog testbench in four-state logic.
SIM_VERILATE = $(POPPY) verilate
SIM_RUN = $(POPPY) sim

# $(call sim_bench,top,sources) runs a SystemVerilog testbench in four-state logic on two threads at
# most, and fails on any $error. SIM_BENCH_OPTIONS adds options of the simulator (-nospecify for a
# netlist).
SIM_BENCH_OPTIONS ?=
sim_bench = $(SIM_RUN) --timescale 1ns/1ps --threads 1 --build-threads 2 $(SIM_BENCH_OPTIONS) \
  --top $(1) $(2)
