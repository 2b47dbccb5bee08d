# Layout of one unit of a slice engine, large configuration. DESIGN_NAME and SYNTH_NETLIST_FILES
# are given on the command line, one unit a run.
export PLATFORM            = asap7
export DESIGN_NAME        ?= hsr_enc_core
export DESIGN_NICKNAME     = $(DESIGN_NAME)
# A unit with clocks of its own has its constraints in UNIT.sdc beside this file.
export SDC_FILE            = $(firstword $(wildcard $(dir $(DESIGN_CONFIG))$(DESIGN_NAME).sdc) \
  $(dir $(DESIGN_CONFIG))constraint.sdc)

# CORNERS
# Slow (SS, 0.63 V, 100 C) and fast (FF, 0.77 V, 25 C) cells. The RAM macros come with one
# Liberty view only, so the same view is read at both corners.
export CORNERS             = WC BC
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES) $(MACRO_LIBS)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES) $(MACRO_LIBS)

# MACROS
# The RAM shapes are read off the netlist, so that every unit takes the macros its RAM wrappers
# chose.
MACROS := $(sort $(shell grep -ohE '^[[:space:]]*fake(ram7|regfile)_[0-9]+x[0-9]+' $(SYNTH_NETLIST_FILES)))
MACRO_LIBS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export ADDITIONAL_LEFS     = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS     = $(MACRO_LIBS)
export GDS_ALLOW_EMPTY     = fake.*

# FLOORPLAN AND PLACEMENT
# Units that are mostly RAM get a lower utilization, so that the core is taller than their
# tallest macro. The chunk demux has about 1,960 pins, which a core at 45% cannot line, and the
# chunk packer about 3,880, most of them the rate buffers' beats.
UTILIZATION_hsr_dec_rxbuf  = 20
UTILIZATION_hsr_chunk_demux = 30
UTILIZATION_hsr_chunk_packer = 15
UTILIZATION_hsr_enc_ratebuf = 20
UTILIZATION_hsr_enc_infifo  = 30
UTILIZATION_hsr_dec_outbuf  = 30
UTILIZATION_hsr_enc_balance = 35
export CORE_UTILIZATION   ?= $(or $(UTILIZATION_$(DESIGN_NAME)),45)
export PLACE_DENSITY      ?= 0.60
export MACRO_PLACE_HALO    = 2 2
export TNS_END_PERCENT     = 100

# REGISTER FILES
# Units with register-file macros place them by script in two columns facing the middle of the
# core. Five macros stand three high, so those units get a core about twice as tall as wide.
ASPECT_RATIO_hsr_enc_infifo = 2.2
ASPECT_RATIO_hsr_dec_outbuf = 2.2
export CORE_ASPECT_RATIO   = $(or $(ASPECT_RATIO_$(DESIGN_NAME)),1)
export MACRO_PLACEMENT_TCL = $(if $(filter fakeregfile_%,$(MACROS)),$(dir $(DESIGN_CONFIG))macro_place.tcl)

# HOLD
# A margin on hold at the fast corner covers the spread between placement and the extracted
# routes.
export HOLD_SLACK_MARGIN   = 20
export SETUP_SLACK_MARGIN  = 0
export POST_FINAL_REPORT_TCL = $(dir $(DESIGN_CONFIG))report.tcl
