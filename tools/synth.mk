# SYNTHESIS
GATESYN ?= gatesyn
BUILD_DIR ?= build
TOPS ?= hsr_enc hsr_dec
BUILDS ?= large small

SYNTH_DIR ?= $(BUILD_DIR)/synth
SYNTH_SCRIPT := tools/synth.tcl
SYNTH_SDC ?= syn/hsr.sdc
SYNTH_THREADS ?= 4
SYNTH_FLAT ?= 0
# With fail, a path from an input port to an output port stops the run. The in2out targets check
# the list of a finished run instead.
SYNTH_IN2OUT ?= report
SYNTH_TAG = $(if $(filter 1,$(SYNTH_FLAT)),.flat)

# LIBRARIES
# RVT cells at the slow corner (SS, 0.63 V, 100 C) first, because the first library sets the
# units, then the Liberty files of the macros that the RAM wrappers place. The barred cells are
# those the layout flow bars on this platform.
SYNTH_LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_CELL_LIBS ?= $(addprefix $(SYNTH_LIB_DIR)/asap7sc7p5t_, \
  SIMPLE_RVT_SS_nldm_211120.lib.gz \
  AO_RVT_SS_nldm_211120.lib.gz \
  OA_RVT_SS_nldm_211120.lib.gz \
  INVBUF_RVT_SS_nldm_220122.lib.gz \
  SEQ_RVT_SS_nldm_220123.lib)
SYNTH_MACRO_LIST ?= rtl/macro_models.f
# The shared simulation bodies of the macro models are not macros.
SYNTH_MACROS = $(filter-out hsr_sim_%,$(basename $(notdir $(shell cat $(SYNTH_MACRO_LIST)))))
SYNTH_MACRO_LIBS = $(foreach macro,$(SYNTH_MACROS),$(SYNTH_LIB_DIR)/$(macro).lib)
SYNTH_DONT_USE ?= *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# ENGINES
# The modules of one slice engine stay apart, built in place with the timing of the whole, so
# that the cell report gives the area of each engine. The colour history match is kept inside
# the core to give its own figure. A module that a checker reads by hierarchical name is
# flattened whatever this list says.
SYNTH_KEEP_hsr_enc ?= hsr_enc_infifo hsr_enc_core hsr_enc_ich_match hsr_enc_ssenc hsr_enc_balance \
  hsr_enc_muxmodel hsr_enc_ratebuf
SYNTH_KEEP_hsr_dec ?= hsr_dec_rxbuf hsr_dec_front hsr_dec_back hsr_dec_outbuf
SYNTH_ENGINE_hsr_enc ?= slice0:g_slice[0].
SYNTH_ENGINE_hsr_dec ?= engine0:g_engine[0].

# NAMED PATHS
# NAME:END:START, with * for any text in the instance names.
SYNTH_PATHS_hsr_enc ?= \
  enc_loop:g_slice[*].u_core.u_loop.*:* \
  enc_rate_ctrl:g_slice[*].u_core.u_rate_ctrl.*:* \
  enc_rc_fullness:g_slice[*].u_core.u_rate_ctrl.reported_entry*:* \
  enc_rc_qp:g_slice[*].u_core.u_rate_ctrl.result_*:* \
  enc_rc_bound:g_slice[*].u_core.u_rate_ctrl.bound_*:* \
  enc_rc_limit:g_slice[*].u_core.u_rate_ctrl.limit_*:* \
  enc_decide:g_slice[*].u_core.u_decide.*:* \
  enc_ich_match:g_slice[*].u_core.u_ich_match.*:* \
  enc_ich_pick:g_slice[*].u_core.u_ich_match.pick_*:* \
  enc_lookahead:g_slice[*].u_core.u_lookahead.*:* \
  enc_muxmodel:g_slice[*].u_muxmodel.*:* \
  enc_mux_pop:g_slice[*].g_sub[*].u_balance.*:g_slice[*].u_muxmodel.* \
  balance_macro_in:g_slice[*].g_sub[*].u_balance.*u_macro*:* \
  balance_macro_out:*:g_slice[*].g_sub[*].u_balance.*u_macro* \
  ratebuf_macro_in:g_slice[*].u_ratebuf.*u_macro*:* \
  ratebuf_macro_out:*:g_slice[*].u_ratebuf.*u_macro* \
  packer_in:u_packer.*:* \
  packer_out:*:u_packer.*
SYNTH_PATHS_hsr_dec ?= \
  dec_loop:g_engine[*].u_back.u_loop.*:* \
  dec_rate_ctrl:g_engine[*].u_front.u_rate_ctrl.*:* \
  dec_rc_fullness:g_engine[*].u_front.u_rate_ctrl.reported_entry*:* \
  dec_rc_qp:g_engine[*].u_front.u_rate_ctrl.result_*:* \
  dec_rc_bound:g_engine[*].u_front.u_rate_ctrl.bound_*:* \
  dec_rc_limit:g_engine[*].u_front.u_rate_ctrl.limit_*:* \
  dec_ssdec:g_engine[*].u_front.*:g_engine[*].u_front.g_funnel[*].u_funnel.head* \
  dec_stuff:g_engine[*].u_front.stuff_s2*:* \
  dec_funnel:g_engine[*].u_front.g_funnel[*].u_funnel.*:* \
  dec_front:g_engine[*].u_front.*:* \
  dec_ich:g_engine[*].u_back.u_ich.*:* \
  rxbuf_macro_in:g_engine[*].u_rxbuf.*u_macro*:* \
  rxbuf_macro_out:*:g_engine[*].u_rxbuf.*u_macro* \
  demux_in:u_demux.*:* \
  demux_out:*:u_demux.*

synth_list = $(or $(LIST_$(1)),rtl/$(1).f)
synth_sources = $(addprefix $(dir $(call synth_list,$(1))), \
  $(shell grep -v -e '^[[:space:]]*$$' -e '^[[:space:]]*//' -e '^[[:space:]]*\#' $(call synth_list,$(1))))

# $(1) top, $(2) build
synth_args = top $(1) list $(call synth_list,$(1)) out $(SYNTH_DIR)/$(1).$(2)$(SYNTH_TAG) sdc $(SYNTH_SDC) \
  threads $(SYNTH_THREADS) in2out $(SYNTH_IN2OUT) \
  $(foreach library,$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS),lib $(library)) \
  $(foreach pattern,$(SYNTH_DONT_USE),dont_use '$(pattern)') \
  $(foreach parameter,$(PARAMS_$(2)),param $(parameter)) \
  $(if $(filter 1,$(SYNTH_FLAT)),,$(foreach module,$(SYNTH_KEEP_$(1)),keep $(module)) \
    $(foreach engine,$(SYNTH_ENGINE_$(1)),engine '$(subst :, ,$(engine))')) \
  $(foreach path,$(SYNTH_PATHS_$(1)),path '$(subst :, ,$(path))')

.PHONY: synth

# One top at a time, because each run takes SYNTH_THREADS cores of a shared machine.
.NOTPARALLEL: synth
synth: $(foreach top,$(TOPS),synth.$(top))

# TIMING
# The run passes only when the estimate of the layout (FLOW-040) meets the clock. A log without
# that line, or with a line in another form, fails as well. The netlist is kept, so the check
# runs again on every call and the gate-level checks can still use a netlist that misses.
# $(1) log, $(2) name of the run
synth_timing_check = line=$$(grep -h '^Note: \[FLOW-040\]' $(1) | tail -1); \
  case "$$line" in \
    *" is met with "*" ps to spare"*) \
      echo "PASS  synth timing $(2): estimate meets the clock, $$(echo "$$line" | sed 's/.* is met with \([0-9.]*\) ps.*/+\1/') ps";; \
    *" is missed by "*" ps"*) \
      echo "FAIL  synth timing $(2): estimate misses the clock, $$(echo "$$line" | sed 's/.* is missed by \([0-9.]*\) ps.*/-\1/') ps"; exit 1;; \
    *) echo "FAIL  synth timing $(2): no estimate line in $(1)"; exit 1;; \
  esac

# $(1) top, $(2) build
define synth_rules
.PHONY: synth.$(1).$(2)

synth.$(1).$(2): $(SYNTH_DIR)/$(1).$(2)$(SYNTH_TAG)/$(1).v
	@$$(call synth_timing_check,$(SYNTH_DIR)/$(1).$(2)$(SYNTH_TAG)/synth.log,$(1) $(2)$(SYNTH_TAG))

$(SYNTH_DIR)/$(1).$(2)$(SYNTH_TAG)/$(1).v: $(call synth_sources,$(1)) $(SYNTH_SDC) $(SYNTH_SCRIPT) tools/synth.mk \
    $(call synth_list,$(1)) $(SYNTH_MACRO_LIST)
	@mkdir -p $(SYNTH_DIR)/$(1).$(2)$(SYNTH_TAG)
	@rm -f $$@
	@echo "synthesis: $(1) $(2) in $(SYNTH_DIR)/$(1).$(2)$(SYNTH_TAG)"
	@start=$$$$(date +%s); \
	$(GATESYN) $(SYNTH_SCRIPT) $$(call synth_args,$(1),$(2)) > $(SYNTH_DIR)/$(1).$(2)$(SYNTH_TAG)/synth.log 2>&1; \
	status=$$$$?; \
	echo "wall_seconds $$$$(($$$$(date +%s) - start))" > $(SYNTH_DIR)/$(1).$(2)$(SYNTH_TAG)/wall.txt; \
	if [ $$$$status -ne 0 ] || [ ! -s $$@ ]; then \
	  tail -20 $(SYNTH_DIR)/$(1).$(2)$(SYNTH_TAG)/synth.log; echo "FAIL  synth $(1) $(2)"; rm -f $$@; exit 1; \
	fi
	@grep -h -e '^Note: \[FLOW-04[0-4]\]' -e '^Note: \[FLOW-046\]' $(SYNTH_DIR)/$(1).$(2)$(SYNTH_TAG)/synth.log
	@column -t -s '	' $(SYNTH_DIR)/$(1).$(2)$(SYNTH_TAG)/groups.tsv | cut -c1-120
	@grep -h '^in2out: ' $(SYNTH_DIR)/$(1).$(2)$(SYNTH_TAG)/synth.log
	@echo "synthesis: $(1) $(2) done, $$$$(cat $(SYNTH_DIR)/$(1).$(2)$(SYNTH_TAG)/wall.txt), reports in $(SYNTH_DIR)/$(1).$(2)$(SYNTH_TAG)"
endef

$(foreach top,$(TOPS),$(foreach build,$(BUILDS),$(eval $(call synth_rules,$(top),$(build)))))
$(foreach top,$(TOPS),$(eval synth.$(top): synth.$(top).large))
$(foreach top,$(TOPS),$(eval .PHONY: synth.$(top)))

# INPUT TO OUTPUT
# Every output port of a top must come from a register. in2out.TOP.BUILD fails when the
# synthesis run listed any path from an input port to an output port.
.PHONY: in2out

in2out: $(foreach top,$(TOPS),in2out.$(top).large)

# $(1) top, $(2) build
define in2out_rules
.PHONY: in2out.$(1).$(2)

in2out.$(1).$(2): $(SYNTH_DIR)/$(1).$(2)$(SYNTH_TAG)/$(1).v
	@report=$(SYNTH_DIR)/$(1).$(2)$(SYNTH_TAG)/in2out.rpt; \
	test -f $$$$report || { echo "FAIL  in2out $(1) $(2): no $$$$report"; exit 1; }; \
	paths=$$$$(($$$$(wc -l < $$$$report) - 1)); \
	if [ $$$$paths -ne 0 ]; then \
	  head -21 $$$$report | column -t; echo "FAIL  in2out $(1) $(2): $$$$paths input to output paths"; exit 1; \
	fi; \
	echo "PASS  in2out $(1) $(2): no input to output path"
endef

$(foreach top,$(TOPS),$(foreach build,$(BUILDS),$(eval $(call in2out_rules,$(top),$(build)))))
