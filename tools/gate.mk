# GATE-LEVEL SIMULATION
# The synthesized netlists of the whole encoder and decoder of GATE_CONFIG (small by default),
# with the ASAP7 cell models and the macro models. Three checks:
# - gate-reset: four-state simulation from unknown state, every control output known after reset
# - gate-test: one top-level test of the testbench on the netlists, through SIM_VERILATE
# - gate-cdc: the crossing wrappers' four-state start bench on their layout synthesis netlists
GATE_CONFIG ?= small
GATE_DIR ?= $(BUILD_DIR)/gate
GATE_TEST ?= basic_rgb8
GATE_SEED ?= 7
GATE_CELL_DIR ?= $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELL_MODELS = $(sort $(wildcard $(GATE_CELL_DIR)/*RVT*.v)) $(GATE_CELL_DIR)/empty.v
GATE_NETLIST_enc = $(SYNTH_DIR)/hsr_enc.$(GATE_CONFIG)/hsr_enc.v
GATE_NETLIST_dec = $(SYNTH_DIR)/hsr_dec.$(GATE_CONFIG)/hsr_dec.v
GATE_MACRO_MODELS = $(addprefix rtl/,$(shell grep -v -e '^[[:space:]]*$$' -e '^[[:space:]]*//' rtl/macro_models.f))
GATE_BENCH = $(abspath $(GATE_DIR))/tb/simulator/$(GATE_CONFIG)/hsr_tb

GATE_RTL_LIST = $(GATE_DIR)/reset-rtl/files.f
GATE_PIXELS_small := 2
GATE_PIXELS_large := 8
GATE_RTL_PARAMS = '+define+HSR_GATE_PARAMS=\#(.NUM_SLICES(2),.PIXELS_PER_BEAT(2),.MAX_SLICE_WIDTH(1280))'

GATE_CDC_UNITS ?= $(PNR_CDC_UNITS)
GATE_CDC_NETLISTS = $(foreach unit,$(GATE_CDC_UNITS),$(PNR_DIR)/$(unit)/synth/$(unit).v)

.PHONY: gate gate-reset gate-reset-rtl gate-test gate-cdc gate-netlists

# Every check runs even when another fails, and the target fails if any does.
gate:
	@$(MAKE) --no-print-directory -k gate-reset gate-test gate-cdc

gate-netlists: $(GATE_NETLIST_enc) $(GATE_NETLIST_dec)

gate-reset: gate-netlists
	@mkdir -p $(GATE_DIR)/reset
	@start=$$(date +%s); \
	$(POPPY) sim -nospecify --timescale 1ns/1ps --top hsr_gate_reset_tb --seed $(GATE_SEED) \
	  +define+HSR_GATE_PIXELS_PER_BEAT=$(GATE_PIXELS_$(GATE_CONFIG)) \
	  rtl/hsr_pkg.sv $(GATE_CELL_MODELS) $(GATE_MACRO_MODELS) $(GATE_NETLIST_enc) $(GATE_NETLIST_dec) \
	  dv/gate/hsr_gate_reset_tb.sv > $(GATE_DIR)/reset/sim.log 2>&1; \
	status=$$?; \
	echo "wall_seconds $$(($$(date +%s) - start))" > $(GATE_DIR)/reset/wall.txt; \
	tail -5 $(GATE_DIR)/reset/sim.log; \
	if [ $$status -ne 0 ] || ! grep -q '^PASS' $(GATE_DIR)/reset/sim.log; then \
	  echo "FAIL  gate-reset (exit $$status), log in $(GATE_DIR)/reset/sim.log"; exit 1; fi; \
	echo "PASS  gate-reset, $$(cat $(GATE_DIR)/reset/wall.txt)"

gate-test: gate-netlists
	@mkdir -p $(GATE_DIR)/test
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory -C dv build FRONTEND=simulator CONFIGS=$(GATE_CONFIG) \
	  BUILD=$(abspath $(GATE_DIR))/tb \
	  SOURCES_enc="$(abspath $(GATE_CELL_MODELS) $(GATE_NETLIST_enc))" \
	  SOURCES_dec="$(abspath $(GATE_CELL_MODELS) $(GATE_NETLIST_dec))" \
	  RTL_DEPENDS="$(abspath $(GATE_NETLIST_enc) $(GATE_NETLIST_dec))" > $(GATE_DIR)/test/build.log 2>&1 \
	  || { tail -20 $(GATE_DIR)/test/build.log; echo "FAIL  gate-test: build"; exit 1; }; \
	echo "wall_seconds $$(($$(date +%s) - start))" > $(GATE_DIR)/test/build_wall.txt; \
	start=$$(date +%s); \
	$(GATE_BENCH) --suite test --test $(GATE_TEST) --workdir $(abspath $(GATE_DIR))/test/run \
	  +verilator+rand+reset+2 +verilator+seed+$(GATE_SEED) > $(GATE_DIR)/test/run.log 2>&1; \
	status=$$?; \
	echo "wall_seconds $$(($$(date +%s) - start))" > $(GATE_DIR)/test/run_wall.txt; \
	tail -5 $(GATE_DIR)/test/run.log; \
	if [ $$status -ne 0 ]; then echo "FAIL  gate-test $(GATE_TEST) (exit $$status)"; exit 1; fi; \
	echo "PASS  gate-test $(GATE_TEST), build $$(cat $(GATE_DIR)/test/build_wall.txt), run $$(cat $(GATE_DIR)/test/run_wall.txt)"

# The wrappers are synthesized alone with their default parameters, as for their layout.
gate-cdc: $(GATE_CDC_NETLISTS)
	@$(MAKE) --no-print-directory -C dv/unit/cdc xstart BUILD=$(abspath $(GATE_DIR))/cdc \
	  XSTART_NAME=gate-cdc SIM_BENCH_OPTIONS=-nospecify \
	  XSTART_DESIGN="$(abspath $(GATE_CELL_MODELS) $(GATE_CDC_NETLISTS))"

# The same reset bench on the RTL of the small build, to tell an unknown output of the RTL from
# one of the netlist.
gate-reset-rtl:
	@mkdir -p $(GATE_DIR)/reset-rtl
	@cat rtl/hsr_enc.f rtl/hsr_dec.f | grep -v -e '^[[:space:]]*$$' -e '^[[:space:]]*//' \
	  | awk '!seen[$$0]++' | sed 's|^|rtl/|' > $(GATE_RTL_LIST)
	@$(POPPY) sim --timescale 1ns/1ps --top hsr_gate_reset_tb --seed $(GATE_SEED) $(GATE_RTL_PARAMS) \
	  $(GATE_MACRO_MODELS) -f $(GATE_RTL_LIST) dv/gate/hsr_gate_reset_tb.sv \
	  > $(GATE_DIR)/reset-rtl/sim.log 2>&1; \
	status=$$?; \
	tail -5 $(GATE_DIR)/reset-rtl/sim.log; \
	if [ $$status -ne 0 ] || ! grep -q '^PASS' $(GATE_DIR)/reset-rtl/sim.log; then \
	  echo "FAIL  gate-reset-rtl (exit $$status), log in $(GATE_DIR)/reset-rtl/sim.log"; exit 1; fi; \
	echo "PASS  gate-reset-rtl"
