# LAYOUT
# One slice engine of the encoder and one of the decoder, large configuration, taken unit by unit
# through OpenROAD-flow-scripts with laypnr as its OpenROAD. Each unit is synthesized alone, with
# its parameters at the large defaults, and its netlist enters the flow in place of the flow's own
# synthesis. The flow files (config.mk, constraint.sdc, report.tcl) lie in syn/pnr. A unit with
# clocks of its own (the clock-crossing FIFO) has its own constraints there, named UNIT.sdc, which
# synthesis and the flow both take in place of constraint.sdc.
LAYPNR_EXE ?= $(shell command -v $(LAYPNR))
PNR_DIR ?= $(BUILD_DIR)/pnr
PNR_FLOW_DIR ?= syn/pnr
PNR_CONFIG = $(abspath $(PNR_FLOW_DIR)/config.mk)
PNR_CORES ?= 2
# The core is the longest layout by far. It is listed first, so that make -j starts it first, and
# keeps two threads when PNR_CORES gives the other units one.
PNR_CORES_hsr_enc_core ?= 2
PNR_FLOW_FILES = $(addprefix $(PNR_FLOW_DIR)/,config.mk constraint.sdc macro_place.tcl report.tcl ports.tcl) \
  $(wildcard $(PNR_FLOW_DIR)/hsr_*.sdc)
PNR_SYNTH_THREADS ?= 2
PNR_STOP ?= finish
PNR_ENC_UNITS ?= hsr_enc_core hsr_enc_infifo hsr_enc_ssenc hsr_enc_balance hsr_enc_muxmodel \
  hsr_enc_ratebuf hsr_chunk_packer
PNR_DEC_UNITS ?= hsr_dec_rxbuf hsr_dec_front hsr_dec_back hsr_dec_outbuf hsr_chunk_demux
PNR_CDC_UNITS ?= hsr_cdc_fifo hsr_cdc_handshake
PNR_UNITS ?= $(PNR_ENC_UNITS) $(PNR_DEC_UNITS) $(PNR_CDC_UNITS)
PNR_FIRST_NETLIST = $(PNR_DIR)/$(firstword $(PNR_UNITS))/synth/$(firstword $(PNR_UNITS)).v
# Copies of a unit in one engine, for the engine totals of the summary.
PNR_COPIES_hsr_enc_ssenc = 3
PNR_COPIES_hsr_enc_balance = 3
PNR_SUMMARY ?= python3 $(PNR_FLOW_DIR)/summary.py

# Clocks and resets of each unit, for synthesis and the equivalence job.
PNR_CLOCKS_hsr_cdc_fifo = wr_clk rd_clk
PNR_RESETS_hsr_cdc_fifo = wr_rst_n rd_rst_n
PNR_CLOCKS_hsr_cdc_handshake = src_clk dst_clk
PNR_RESETS_hsr_cdc_handshake = src_rst_n dst_rst_n
pnr_clocks = $(or $(PNR_CLOCKS_$(1)),clk)
pnr_resets = $(or $(PNR_RESETS_$(1)),rst_n)

pnr_list = $(if $(filter $(1),$(PNR_ENC_UNITS)),rtl/hsr_enc.f,$(if $(filter $(1),$(PNR_CDC_UNITS)), \
  rtl/hsr_cdc.f,rtl/hsr_dec.f))
pnr_sdc = $(firstword $(wildcard $(PNR_FLOW_DIR)/$(1).sdc) $(PNR_FLOW_DIR)/constraint.sdc)
pnr_results = $(PNR_DIR)/$(1)/results/asap7/$(1)/base
pnr_reports = $(PNR_DIR)/$(1)/reports/asap7/$(1)/base

pnr_synth_args = top $(1) list $(call pnr_list,$(1)) out $(PNR_DIR)/$(1)/synth/run \
  clocks '$(call pnr_clocks,$(1))' reset '$(call pnr_resets,$(1))' \
  sdc $(call pnr_sdc,$(1)) threads $(PNR_SYNTH_THREADS) stages $(PNR_DIR)/$(1)/synth/run/stages \
  $(foreach library,$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS),lib $(library)) \
  $(foreach pattern,$(SYNTH_DONT_USE),dont_use '$(pattern)')

# The stock flow's stages race under make -j and must stop at their first error, so the flow runs
# with one job and without the caller's -k.
pnr_flow = $(MAKE) -j1 -S --no-print-directory -C $(PNR_DIR)/$(1) -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(PNR_CONFIG) DESIGN_NAME=$(1) WORK_HOME=$(abspath $(PNR_DIR)/$(1)) \
  SYNTH_NETLIST_FILES=$(abspath $(PNR_DIR)/$(1)/synth/$(1).v) \
  OPENROAD_EXE=$(LAYPNR_EXE) NUM_CORES=$(or $(PNR_CORES_$(1)),$(PNR_CORES))

.PHONY: pnr pnr-synth pnr-summary pnr-crossings

pnr: $(addprefix pnr.,$(PNR_UNITS))
	@$(MAKE) --no-print-directory pnr-summary

pnr-synth: $(addprefix pnr-synth.,$(PNR_UNITS))

pnr-summary:
	@$(PNR_SUMMARY) $(foreach unit,$(PNR_UNITS),$(unit)$(if $(PNR_COPIES_$(unit)),*$(PNR_COPIES_$(unit)))=$(call pnr_reports,$(unit)))

# The crossing check of the summary on the synthesis netlists, before layout.
pnr-crossings: $(foreach unit,$(PNR_UNITS),$(PNR_DIR)/$(unit)/synth/ports.rpt)
	@$(PNR_SUMMARY) --ports $(foreach unit,$(PNR_UNITS),$(unit)=$(PNR_DIR)/$(unit)/synth/ports.rpt)

# $(1) unit
define pnr_rules
.PHONY: pnr.$(1) pnr-synth.$(1)

pnr-synth.$(1): $(PNR_DIR)/$(1)/synth/$(1).v

# Synthesis runs in synth/run and its netlist replaces synth/UNIT.v only when it differs, so that a
# change of the RTL that leaves a unit as it was does not lay the unit out again.
$(PNR_DIR)/$(1)/synth/$(1).stamp: $(foreach top,$(if $(filter $(1),$(PNR_CDC_UNITS)),hsr_cdc,hsr_enc hsr_dec), \
    $(call synth_sources,$(top))) $(call pnr_sdc,$(1)) $(SYNTH_SCRIPT) $(SYNTH_MACRO_LIST)
	@rm -rf $(PNR_DIR)/$(1)/synth/run
	@mkdir -p $(PNR_DIR)/$(1)/synth/run
	@echo "layout: synthesis of $(1)"
	@start=$$$$(date +%s); \
	DESIGN_NAME=$(1) $(GATESYN) $(SYNTH_SCRIPT) $(call pnr_synth_args,$(1)) > $(PNR_DIR)/$(1)/synth/run/synth.log 2>&1; \
	status=$$$$?; \
	echo "wall_seconds $$$$(($$$$(date +%s) - start))" > $(PNR_DIR)/$(1)/synth/run/wall.txt; \
	if [ $$$$status -ne 0 ] || [ ! -s $(PNR_DIR)/$(1)/synth/run/$(1).v ]; then \
	  tail -20 $(PNR_DIR)/$(1)/synth/run/synth.log; echo "FAIL  layout synthesis $(1)"; exit 1; \
	fi
	@if cmp -s $(PNR_DIR)/$(1)/synth/run/$(1).v $(PNR_DIR)/$(1)/synth/$(1).v; then \
	  echo "layout: synthesis of $(1) done, netlist unchanged, $$$$(cat $(PNR_DIR)/$(1)/synth/run/wall.txt)"; \
	else \
	  cp $(PNR_DIR)/$(1)/synth/run/$(1).v $(PNR_DIR)/$(1)/synth/$(1).v; \
	  echo "layout: synthesis of $(1) done, new netlist, $$$$(cat $(PNR_DIR)/$(1)/synth/run/wall.txt)"; \
	fi
	@touch $$@

$(PNR_DIR)/$(1)/synth/$(1).v: $(PNR_DIR)/$(1)/synth/$(1).stamp
	@test -s $$@

# The flow redoes every stage on each call, so a finished unit is left alone until its netlist
# or the flow files change. Under make pnr the other units wait for the first unit's netlist, so
# that make -j starts the first unit's layout before theirs.
$(call pnr_reports,$(1))/signoff.rpt: $(PNR_DIR)/$(1)/synth/$(1).v $(PNR_FLOW_FILES) \
    | $(if $(filter pnr,$(MAKECMDGOALS)),$(filter-out $(PNR_DIR)/$(1)/%,$(PNR_FIRST_NETLIST)))
	@rm -rf $(PNR_DIR)/$(1)/results $(PNR_DIR)/$(1)/reports $(PNR_DIR)/$(1)/logs $(PNR_DIR)/$(1)/objects
	@echo "layout: $(1) in $(PNR_DIR)/$(1)"
	@start=$$$$(date +%s); \
	$(call pnr_flow,$(1)) $(PNR_STOP) > $(PNR_DIR)/$(1)/flow.log 2>&1; \
	status=$$$$?; \
	echo "wall_seconds $$$$(($$$$(date +%s) - start))" > $(PNR_DIR)/$(1)/wall.txt; \
	if [ $$$$status -ne 0 ] || [ ! -s $$@ ]; then \
	  tail -30 $(PNR_DIR)/$(1)/flow.log; echo "FAIL  layout $(1)"; exit 1; \
	fi
	@echo "layout: $(1) done, $$$$(cat $(PNR_DIR)/$(1)/wall.txt)"

pnr.$(1): $(call pnr_reports,$(1))/signoff.rpt

$(PNR_DIR)/$(1)/synth/ports.rpt: $(PNR_DIR)/$(1)/synth/$(1).v $(call pnr_sdc,$(1)) \
    $(PNR_FLOW_DIR)/ports.tcl $(PNR_FLOW_DIR)/unit_ports.tcl
	@DESIGN_NAME=$(1) SDC_FILE=$(call pnr_sdc,$(1)) SYNTH_NETLIST_FILES=$(PNR_DIR)/$(1)/synth/$(1).v \
	  LIB_FILES='$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)' REPORTS_DIR=$(PNR_DIR)/$(1)/synth \
	  $(LAYPNR_EXE) -exit -no_splash $(PNR_FLOW_DIR)/unit_ports.tcl > $(PNR_DIR)/$(1)/synth/ports.log 2>&1 \
	  || { tail -20 $(PNR_DIR)/$(1)/synth/ports.log; echo "FAIL  port figures $(1)"; exit 1; }
endef

$(foreach unit,$(PNR_UNITS),$(eval $(call pnr_rules,$(unit))))

# EQUIVALENCE
# Each routed unit against its RTL, with the RAM macros as black boxes compared at their pins. The
# checker refuses inputs in its working folder and paths through links, so the reference, the
# routed netlist and the synthesis stages are copied one folder below it.
# EQ_NETLIST=synth checks the unit's synthesis netlist instead, without waiting for the layout.
EQ_BUDGET_SECONDS ?= 3600
EQ_RESET ?=
EQ_RESET_CYCLES ?= 2
# free: the netlist has to agree whatever an x of the RTL holds. dont_care: an x may be any value
# that serves, as the checker's notes advise where the reference's findings name x.
EQ_GOLDEN_X ?= free
EQ_NETLIST ?= route
eq_netlist = $(if $(filter synth,$(EQ_NETLIST)),$(PNR_DIR)/$(1)/synth/$(1).v,$(call pnr_results,$(1))/6_final.v)
eq_needs = $(if $(filter synth,$(EQ_NETLIST)),$(PNR_DIR)/$(1)/synth/$(1).v,$(call pnr_reports,$(1))/signoff.rpt)
EQ_LIBS = $(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)

.PHONY: eq
.NOTPARALLEL: eq
eq: $(addprefix eq.,$(PNR_UNITS))

# $(1) unit
define eq_rules
.PHONY: eq.$(1)

eq.$(1): $(call eq_needs,$(1))
	@rm -rf $(PNR_DIR)/$(1)/eq
	@mkdir -p $(PNR_DIR)/$(1)/eq/in
	@cp $(call eq_netlist,$(1)) $(PNR_DIR)/$(1)/eq/in/net.v
	@cp -r $(PNR_DIR)/$(1)/synth/run/stages $(PNR_DIR)/$(1)/eq/in/st
	@$(GATESYN) ref --top $(1) --ignore-assertions $(addprefix --lib ,$(EQ_LIBS)) \
	  -o $(PNR_DIR)/$(1)/eq/in/ref.v --findings $(PNR_DIR)/$(1)/eq/findings.txt \
	  $(call synth_sources,$(notdir $(basename $(call pnr_list,$(1))))) \
	  > $(PNR_DIR)/$(1)/eq/ref.log 2>&1 || { tail -20 $(PNR_DIR)/$(1)/eq/ref.log; echo "FAIL  eq $(1): reference"; exit 1; }
	@{ echo "input_paths:"; \
	  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	  echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
	  echo "verilog_design1_top: '$(1)'"; \
	  echo "verilog_design2_top: '$(1)'"; \
	  echo "liberty_files: [$(subst $(space),$(comma) ,$(foreach library,$(EQ_LIBS),'$(library)'))]"; \
	  echo "mode: replace"; \
	  echo "golden_x: $(EQ_GOLDEN_X)"; \
	  echo "coarse_cells: true"; \
	  echo "clock: [$(subst $(space),$(comma) ,$(foreach clock,$(call pnr_clocks,$(1)),'$(clock)'))]"; \
	  $(if $(word 2,$(call pnr_clocks,$(1))),echo "control_rule: off";) \
	  echo "reset: {$(subst |, ,$(subst $(space),$(comma) ,$(foreach reset,$(or $(EQ_RESET),$(call pnr_resets,$(1))),$(reset):|0)))}"; \
	  echo "reset_cycles: $(EQ_RESET_CYCLES)"; \
	  echo "hints: ['in/st']"; \
	  echo "budget_wall_s: $(EQ_BUDGET_SECONDS)"; \
	  echo "threads: $(PNR_SYNTH_THREADS)"; \
	  echo "report_json: report.json"; } > $(PNR_DIR)/$(1)/eq/job.yaml
	@start=$$$$(date +%s); \
	cd $(PNR_DIR)/$(1)/eq && $(EQCHECK) --config job.yaml > eqcheck.log 2>&1; \
	status=$$$$?; \
	echo "wall_seconds $$$$(($$$$(date +%s) - start))" > wall.txt; \
	tail -5 eqcheck.log; \
	if [ $$$$status -ne 0 ]; then echo "FAIL  eq $(1) (exit $$$$status)"; exit 1; fi; \
	echo "PASS  eq $(1), $$$$(cat wall.txt)"
endef

comma := ,
space := $(empty) $(empty)
$(foreach unit,$(PNR_UNITS),$(eval $(call eq_rules,$(unit))))
