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
