BUILD_DIR ?= build

# TOPS AND BUILDS
# Each top T is read from rtl/T.f unless LIST_T names another list. Lint and elaboration run once
# per top and build, with the build's parameters given to the top.
TOPS ?= hsr_enc hsr_dec
BUILDS ?= large small
PARAMS_large :=
PARAMS_small := NUM_SLICES=2 PIXELS_PER_BEAT=2 MAX_SLICE_WIDTH=1280

list_of = $(or $(LIST_$(1)),rtl/$(1).f)

# Wrappers that no top instantiates yet are linted and elaborated as tops of their own, once, with
# their parameter defaults (build "default").
WRAPPERS ?= hsr_cdc_sync hsr_cdc_fifo hsr_cdc_handshake
LIST_hsr_cdc_sync ?= rtl/hsr_cdc.f
LIST_hsr_cdc_fifo ?= rtl/hsr_cdc.f
LIST_hsr_cdc_handshake ?= rtl/hsr_cdc.f
PARAMS_default :=

MACRO_LIST := rtl/macro_models.f
MACRO_MODELS := $(addprefix rtl/,$(shell cat $(MACRO_LIST)))

# COMPILER CACHE
# When ccache is installed, every C++ compile of the simulation models goes through it, with the
# cache in the build folder. The mutant runs gain most: each row rebuilds a model whose C++
# differs from the unmutated one in a few files. Generated headers are always newer than the
# compile that reads them, so their times are not checked, only their contents.
CCACHE ?= $(shell command -v ccache 2>/dev/null)
ifneq ($(CCACHE),)
export OBJCACHE := $(CCACHE)
export CCACHE_DIR ?= $(abspath $(BUILD_DIR))/ccache
export CCACHE_SLOPPINESS := pch_defines,time_macros,include_file_mtime,include_file_ctime
export CCACHE_MAXSIZE ?= 20G
endif

# OPEN TOOLS
VERILATOR ?= verilator
SLANG ?= slang
VERIBLE_FORMAT ?= verible-verilog-format
VERILATOR_LINT := $(VERILATOR) --lint-only -Wall rtl/lint/verilator.vlt
SLANG_LINT := $(SLANG) -F rtl/lint/slang.f

include tools/tools.mk
include tools/synth.mk
include tools/pnr.mk
include tools/gate.mk
include formal/formal.mk

FORMAT_FILES = $(sort $(shell find rtl dv -name '*.sv' -o -name '*.svh' 2>/dev/null))

RUNS := $(foreach top,$(TOPS),$(foreach build,$(BUILDS),$(top).$(build))) $(addsuffix .default,$(WRAPPERS))

.PHONY: help lint lint-verilator lint-slang lint-format elab test test-unit coverage mutants

help:
	@echo "Targets:"
	@echo "  lint   Verilator -Wall and slang on every top and build, then the Verible format check"
	@echo "  elab   elaboration check of synthesis on every top and build (latches, loops, drivers)"
	@echo "  test   the testbench suite in dv/"
	@echo "  coverage  line, branch and cover-point coverage of the test suite, both builds"
	@echo "  formal    the proofs in formal/"
	@echo "  mutants   every row of dv/mutants/mutants.tsv against its test"
	@echo "  help   this text"
	@echo "Variables:"
	@echo "  TOPS=\"$(TOPS)\"   WRAPPERS=\"$(WRAPPERS)\"   BUILDS=\"$(BUILDS)\"   LIST_<top>=<file list>   BUILD_DIR=$(BUILD_DIR)"

# LINT
lint: lint-verilator lint-slang lint-format

lint-verilator: $(addprefix verilator.,$(RUNS))
lint-slang: $(addprefix slang.,$(RUNS))

# $(1) top, $(2) build
define lint_rules
.PHONY: verilator.$(1).$(2) slang.$(1).$(2) elab.$(1).$(2)

verilator.$(1).$(2):
	@mkdir -p $(BUILD_DIR)/lint
	@$(VERILATOR_LINT) --Mdir $(BUILD_DIR)/lint/$(1).$(2) -F $(MACRO_LIST) -F $(call list_of,$(1)) \
	  --top-module $(1) $(addprefix -G,$(PARAMS_$(2))) > $(BUILD_DIR)/lint/$(1).$(2).verilator.log 2>&1 \
	  || { cat $(BUILD_DIR)/lint/$(1).$(2).verilator.log; echo "FAIL  verilator $(1) $(2)"; exit 1; }
	@echo "PASS  verilator $(1) $(2)"

slang.$(1).$(2):
	@mkdir -p $(BUILD_DIR)/lint
	@$(SLANG_LINT) -F $(MACRO_LIST) -F $(call list_of,$(1)) --top $(1) $(addprefix -G,$(PARAMS_$(2))) \
	  > $(BUILD_DIR)/lint/$(1).$(2).slang.log 2>&1 \
	  || { cat $(BUILD_DIR)/lint/$(1).$(2).slang.log; echo "FAIL  slang $(1) $(2)"; exit 1; }
	@echo "PASS  slang $(1) $(2)"

elab.$(1).$(2):
	@mkdir -p $(BUILD_DIR)/elab
	@$(call elab_check,$(1),$(call list_of,$(1)),$(PARAMS_$(2))) > $(BUILD_DIR)/elab/$(1).$(2).log 2>&1 \
	  || { cat $(BUILD_DIR)/elab/$(1).$(2).log; echo "FAIL  elab $(1) $(2)"; exit 1; }
	@echo "PASS  elab $(1) $(2) ($$$$(grep -c '^Warning' $(BUILD_DIR)/elab/$(1).$(2).log) warnings in $(BUILD_DIR)/elab/$(1).$(2).log)"
endef

$(foreach top,$(TOPS),$(foreach build,$(BUILDS),$(eval $(call lint_rules,$(top),$(build)))))
$(foreach top,$(WRAPPERS),$(eval $(call lint_rules,$(top),default)))

lint-format:
	@test -n "$(FORMAT_FILES)" || { echo "FAIL  format: no SystemVerilog files found"; exit 1; }
	@failed=0; for file in $(FORMAT_FILES); do \
	  $(VERIBLE_FORMAT) --verify $$file > /dev/null 2>&1 || { echo "needs formatting: $$file"; failed=$$((failed + 1)); }; \
	done; \
	if [ $$failed -ne 0 ]; then echo "FAIL  format: $$failed files differ from $(VERIBLE_FORMAT)"; exit 1; fi
	@echo "PASS  format ($(words $(FORMAT_FILES)) files)"

# ELABORATION
elab: $(addprefix elab.,$(RUNS))

# TESTBENCH
# The unit benches with the model's self-test run beside the top-level build and suite. Their
# logs are printed in that order once both have ended, so that the suite's closing count comes
# last. The whole-encoder check of enc_input links the encoder models of the top-level build, so
# it starts when that build ends and runs beside the suite.
UNIT_BENCHES := enc_core:run enc_mux:run enc_input:run dec_front:test dec_abort:raster dec_crc:test cdc:test \
  cdc:xstart
TB_BUILD = $(or $(BUILD),$(CURDIR)/build/tb)/$(or $(FRONTEND),verilator)
ENC_INPUT_TOP := $(BUILD_DIR)/unit/enc_input_top

test:
	@mkdir -p $(BUILD_DIR)/unit; rm -f $(BUILD_DIR)/test-unit.rc $(ENC_INPUT_TOP).rc; status=0; \
	{ $(MAKE) --no-print-directory test-unit UNIT_BENCHES="$(patsubst enc_input:run,enc_input:run-input,$(UNIT_BENCHES))" \
	    > $(BUILD_DIR)/test-unit.log 2>&1; echo $$? > $(BUILD_DIR)/test-unit.rc; } & \
	if $(MAKE) --no-print-directory -C dv build > $(BUILD_DIR)/test-top.log 2>&1; then \
	  { start=$$(date +%s); \
	    $(MAKE) --no-print-directory -j1 -C dv/unit/enc_input run-top BUILD=$(abspath $(BUILD_DIR))/unit/enc_input \
	      TOP_MODELS=$(TB_BUILD) $(if $(CONFIGS),BUILDS="$(CONFIGS)") > $(ENC_INPUT_TOP).log 2>&1; \
	    echo "$$? $$(( $$(date +%s) - start ))" > $(ENC_INPUT_TOP).rc; } & \
	  $(MAKE) --no-print-directory -C dv test >> $(BUILD_DIR)/test-top.log 2>&1 || status=1; \
	else echo "FAIL  enc_input whole encoder: the top-level build failed" > $(ENC_INPUT_TOP).log; status=1; fi; \
	wait; cat $(BUILD_DIR)/test-unit.log $(ENC_INPUT_TOP).log; \
	[ "$$(cat $(BUILD_DIR)/test-unit.rc 2>/dev/null)" = 0 ] || status=1; \
	set -- $$(cat $(ENC_INPUT_TOP).rc 2>/dev/null || echo none 0); \
	if [ "$$1" = 0 ]; then echo "PASS  unit bench enc_input whole encoder ($$2 s)"; \
	else echo "FAIL  unit bench enc_input whole encoder (exit status $$1, $$2 s, log $(ENC_INPUT_TOP).log)"; status=1; fi; \
	cat $(BUILD_DIR)/test-top.log; exit $$status

# COVERAGE AND MUTANTS
coverage:
	$(MAKE) -C dv coverage

# Each mutant builds and runs only its own test, and make's -j sets how many rows run together.
# A row's build is mostly the single-threaded verilation and a few compiles that miss the cache,
# and its tests run one at a time, so every job runs a row. Rows proved equivalent are proved
# again by their own proofs, beside the mutant runs. The anchor check runs first and fails the
# target on a row that no longer finds its line.
MAKE_JOBS := $(patsubst -j%,%,$(filter -j%,$(MAKEFLAGS)))
MUTANT_JOBS ?= $(or $(MAKE_JOBS),2)
MUTANT_FLAGS ?=
MUTANT_BUILD := $(abspath $(BUILD_DIR))/mutants
mutants:
	@status=0; start=$$(date +%s); mkdir -p $(MUTANT_BUILD); rm -f $(MUTANT_BUILD)/equiv.rc; \
	python3 dv/mutants/anchors.py || status=1; \
	{ python3 dv/mutants/equiv.py $$(awk -F'\t' '/^#/ { next } !column { for (i = 1; i <= NF; i++) if ($$i == "result") column = i; next } \
	    $$column ~ /^equivalent/ { print $$1 }' dv/mutants/mutants.tsv) \
	    --build $(MUTANT_BUILD)/equiv > $(MUTANT_BUILD)/equiv.log 2>&1; echo $$? > $(MUTANT_BUILD)/equiv.rc; } & \
	python3 dv/mutants/run.py --jobs $(MUTANT_JOBS) --build $(MUTANT_BUILD) \
	  $(MUTANT_FLAGS) || status=1; \
	wait; cat $(MUTANT_BUILD)/equiv.log; [ "$$(cat $(MUTANT_BUILD)/equiv.rc 2>/dev/null)" = 0 ] || status=1; \
	echo "mutants: $$(( $$(date +%s) - start )) s with $(MUTANT_JOBS) jobs on $$(nproc) cores"; \
	exit $$status

# The unit benches run side by side, each in its own build folder and log. Inside a bench the
# models are still built one at a time, each with the simulator's own two compile jobs: under the
# caller's -j, two models of one bench built side by side lost their precompiled headers. A bench
# listed with a second target shares its build folder, and the second target's log and result
# carry the target's name (cdc-xstart).
unit_log = name=$${bench%%:*}; log=$$name; \
  case "$$seen" in *" $$name "*) log=$$name-$${bench\#*:};; esac; seen="$$seen$$name "
test-unit:
	$(MAKE) -C dv/model test BUILD=$(abspath $(BUILD_DIR))/model
	@mkdir -p $(BUILD_DIR)/unit; seen=" "; \
	for bench in $(UNIT_BENCHES); do \
	  $(unit_log); rm -f $(BUILD_DIR)/unit/$$log.rc; \
	  { start=$$(date +%s); \
	    $(MAKE) -j1 -C dv/unit/$$name $${bench#*:} BUILD=$(abspath $(BUILD_DIR))/unit/$$name \
	      > $(BUILD_DIR)/unit/$$log.log 2>&1; \
	    echo "$$? $$(( $$(date +%s) - start ))" > $(BUILD_DIR)/unit/$$log.rc; } & \
	done; wait; \
	status=0; seen=" "; for bench in $(UNIT_BENCHES); do \
	  $(unit_log); cat $(BUILD_DIR)/unit/$$log.log; \
	  set -- $$(cat $(BUILD_DIR)/unit/$$log.rc 2>/dev/null || echo none 0); \
	  if [ "$$1" = 0 ]; then echo "PASS  unit bench $$log ($$2 s)"; \
	  else echo "FAIL  unit bench $$log (exit status $$1, $$2 s, log $(BUILD_DIR)/unit/$$log.log)"; status=1; fi; \
	done; exit $$status
