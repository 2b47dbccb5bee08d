ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)
THIS := $(abspath $(lastword $(MAKEFILE_LIST)))
BUILD ?= $(ROOT)/build/tb

-include $(ROOT)/tools/tools.mk

# FRONT END
# verilator, or simulator for the project simulator's Verilator-compatible front end
FRONTEND ?= verilator
VERILATE_verilator := verilator
VERILATE_simulator := $(SIM_VERILATE)
VERILATE = $(VERILATE_$(FRONTEND))

COVERAGE ?= 0
VARIANT := $(if $(filter 1,$(COVERAGE)),coverage,$(FRONTEND))

# BLOCKS = enc or dec pairs that RTL block with the bench's model-based stand-in of the other
BLOCKS ?= enc dec
PAIRING := $(if $(filter enc,$(BLOCKS)),$(if $(filter dec,$(BLOCKS)),,-enc-only),-dec-only)
STANDIN_DEFINES := $(if $(filter enc,$(BLOCKS)),,-DHSR_STANDIN_ENC) $(if $(filter dec,$(BLOCKS)),,-DHSR_STANDIN_DEC)
RUNTIME_BLOCK := $(firstword $(BLOCKS))

OUT := $(BUILD)/$(VARIANT)$(PAIRING)

CONFIGS ?= large small
PARAMS_large := 8 8 960
PARAMS_small := 2 2 1280

# TOOLS AND FLAGS
CXX ?= g++
CXXFLAGS := -O2 -std=c++17 -Wall -Wno-unused-parameter
JOBS ?= 2
BUILD_JOBS ?= 2
SEED ?= 7
TEST_TIMEOUT ?= 900
LONG_TIMEOUT ?= 86400
RTL := $(ROOT)/rtl
MODEL := $(ROOT)/dv/model
TB := $(ROOT)/dv/tb
VERILATOR_ROOT_DIR := $(shell verilator --getenv VERILATOR_ROOT 2>/dev/null)

# LINK CLOCK
# A top whose port list has link_clk gets the bench's second clock. The stand-in of a block
# follows its RTL file, so a pairing with one stand-in runs in the mode of both. ENC_LINK_CLK
# and DEC_LINK_CLK (1 or 0) override the detection.
close := )
port_list = $(shell sed -n '/^module hsr_$(1)\b/,/$(close);/p' $(RTL)/hsr_$(1).sv 2>/dev/null | sed 's|//.*||')
comma := ,
ENC_LINK_CLK ?= $(if $(filter link_clk link_clk$(comma),$(call port_list,enc)),1,0)
DEC_LINK_CLK ?= $(if $(filter link_clk link_clk$(comma),$(call port_list,dec)),1,0)
LINK_DEFINES := $(if $(filter 1,$(ENC_LINK_CLK)),-DHSR_ENC_LINK_CLK) $(if $(filter 1,$(DEC_LINK_CLK)),-DHSR_DEC_LINK_CLK)

# The model's C++ is compiled in OUTPUT_GROUPS files rather than one per build job, so that the
# large encoder's 185 MB of C++ can use every job that make offers and a mutant recompiles only
# the files its line reaches.
OUTPUT_GROUPS ?= 24
VFLAGS := --cc --assert --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
          --build-jobs $(BUILD_JOBS) --output-groups $(OUTPUT_GROUPS) -O3 \
          $(if $(filter coverage,$(VARIANT)),--coverage-line --coverage-user)
PLUSARGS := +verilator+rand+reset+2 +verilator+seed+$(SEED)
# Optimization of the verilated model's C++. The coverage build compiles its model at lower
# levels, because the large build's coverage model is about four times the small one's C++,
# and the mutant runs lower it to save compile time.
MODEL_OPT ?= $(if $(filter coverage,$(VARIANT)),OPT_FAST=-O1 OPT_SLOW=-O0,OPT_FAST=-O2 OPT_SLOW=-O1) OPT_GLOBAL=-O2
MACROS := $(wildcard $(RTL)/macro_models.f)
# RTL_PATHS=relative verilates from the folder above RTL and reads the sources by their path from
# there, so the file names in the model's messages do not depend on where the tree lies. The
# mutant runs use it: a mutant's copy then changes only the C++ that its line reaches, and the
# rest is found in the compiler cache. Coverage keeps absolute names for its annotation.
RTL_PATHS ?= absolute
VERILATE_DIR := $(if $(filter relative,$(RTL_PATHS)),$(abspath $(RTL)/..),$(ROOT))
RTL_READ := $(if $(filter relative,$(RTL_PATHS)),$(notdir $(abspath $(RTL))),$(RTL))

# HIERARCHICAL BLOCKS
# In the configs of HIER_CONFIGS the units listed in HIER_BLOCKS are verilated once as blocks of
# their own, shared by every instance with the same parameters, and the top sees each as a
# wrapper. The large encoder's model otherwise holds eight inlined copies of the coding core.
# The small config stays flat: with two engines it saves little compile time, and its tests ran
# about 15% slower through the wrappers, rate_129_3840 among them. The coverage build stays flat
# as well: with Verilator 5.052 the counters inside the blocks read in the billions after a short
# run, so every point there counts as hit, and each wrapper adds points of its own. The
# simulator's front end was not tried with blocks and builds flat models.
# Every listed unit has parameters. Without a parameter file the final verilation of Verilator
# 5.052 ignores the libraries of parameterized blocks and inlines those units again, so an empty
# one is given.
HIER_BLOCKS := $(ROOT)/dv/hier_blocks.vlt
HIER_CONFIGS ?= large
hier_flags = $(if $(filter verilator,$(VARIANT)),$(if $(filter $(1),$(HIER_CONFIGS)),--hierarchical \
  --hierarchical-params-file /dev/null $(HIER_BLOCKS)))

TB_HEADERS := $(wildcard $(TB)/*.h) $(MODEL)/hsr_model.h $(MODEL)/hsr_model_errors.h
# SOURCES_enc and SOURCES_dec replace a block's file list and parameters, for a netlist with its
# cell models
SOURCES_enc ?=
SOURCES_dec ?=

# MODEL DEPENDENCIES
# A block's model depends on its own file list and the files it names, the macro list and its
# files, the files that these include, and the coverage build's cover file. SOURCES_<block>
# takes the place of the block's list. RTL_DEPENDS, when given, replaces all of them for every
# block, and RTL_DEPENDS= keeps existing models while the RTL is being edited.
list_files = $(addprefix $(dir $(1)),$(shell grep -v -e '^[[:space:]]*$$' -e '^[[:space:]]*//' $(1) 2>/dev/null))
included = $(wildcard $(shell grep -H '^[[:space:]]*`include' $(1) /dev/null 2>/dev/null | \
  sed -n 's|^\(.*/\)[^/]*:[[:space:]]*`include[[:space:]]*"\([^"]*\)".*|\1\2|p'))
block_files = $(or $(SOURCES_$(1)),$(RTL)/hsr_$(1).f $(call list_files,$(RTL)/hsr_$(1).f)) \
  $(if $(MACROS),$(MACROS) $(call list_files,$(MACROS))) \
  $(if $(filter coverage,$(VARIANT)),$(RTL)/hsr_$(1)_cov.sv)
ifeq ($(origin RTL_DEPENDS),undefined)
block_depends = $(sort $(call block_files,$(1)) $(call included,$(call block_files,$(1))))
else
block_depends = $(RTL_DEPENDS)
endif

.PHONY: all build common test test-long quality coverage selftest run-suite reset-seeds flip-seeds soak clean
.DELETE_ON_ERROR:

all: build

build: $(foreach c,$(CONFIGS),$(OUT)/$(c)/hsr_tb)

# SHARED OBJECTS
$(BUILD)/common/hsr_model.o: $(MODEL)/hsr_model.cpp $(MODEL)/hsr_model.h
	@mkdir -p $(@D)
	$(CXX) $(CXXFLAGS) -c -o $@ $<

$(BUILD)/common/hsr_model_errors.o: $(MODEL)/hsr_model_errors.cpp $(MODEL)/hsr_model_errors.h $(MODEL)/hsr_model.h
	@mkdir -p $(@D)
	$(CXX) $(CXXFLAGS) -c -o $@ $<

$(BUILD)/common/%.o: $(TB)/%.cpp $(TB_HEADERS)
	@mkdir -p $(@D)
	$(CXX) $(CXXFLAGS) -I$(MODEL) -c -o $@ $<

COMMON_OBJECTS := $(BUILD)/common/hsr_model.o $(BUILD)/common/hsr_model_errors.o $(BUILD)/common/images.o \
                  $(BUILD)/common/cases.o $(BUILD)/common/stream_errors.o $(BUILD)/common/rate_cases.o \
                  $(BUILD)/common/crc_cases.o $(BUILD)/common/backpressure_cases.o $(BUILD)/common/hole_cases.o \
                  $(BUILD)/common/flush_cases.o $(BUILD)/common/link_cases.o

# built ahead when test and coverage run side by side, as both link these objects
common: $(COMMON_OBJECTS)

# VERILATED TOPS
# $(1) config, $(2) block (enc or dec). WRAP_<block> names a wrapper with the block's ports
# and TOP_<block> its module, for a unit bench that stands in for part of the block.
define verilate_block
$(OUT)/$(1)/$(2)/Vhsr_$(2)__ALL.a: $(call block_depends,$(2)) $(WRAP_$(2)) $(if $(call hier_flags,$(1)),$(HIER_BLOCKS))
	@test -n "$(VERILATE)" || { echo "no front end command for FRONTEND=$(FRONTEND) (tools/tools.mk defines SIM_VERILATE)"; exit 1; }
	@test -f $(RTL)/hsr_$(2).f || { echo "rtl/hsr_$(2).f is missing"; exit 1; }
	@mkdir -p $$(@D)
	cd $(VERILATE_DIR) && $(VERILATE) $(VFLAGS) $(call hier_flags,$(1)) --prefix Vhsr_$(2) \
	  --top-module $(or $(TOP_$(2)),hsr_$(2)) --Mdir $$(@D) \
	  $(if $(MACROS),-F $(RTL_READ)/macro_models.f) $(or $(SOURCES_$(2)),-GNUM_SLICES=$(word 1,$(PARAMS_$(1))) \
	  -GPIXELS_PER_BEAT=$(word 2,$(PARAMS_$(1))) -GMAX_SLICE_WIDTH=$(word 3,$(PARAMS_$(1))) \
	  -F $(RTL_READ)/hsr_$(2).f) $(WRAP_$(2)) \
	  $(if $(filter coverage,$(VARIANT)),$(RTL_READ)/hsr_$(2)_cov.sv)
	$(MAKE) -C $$(@D) -f Vhsr_$(2).mk $$(if $$(findstring jobserver,$$(MAKEFLAGS)),,-j $(BUILD_JOBS)) \
	  Vhsr_$(2)__ALL.a libverilated.a $(MODEL_OPT)
endef

# $(1) config. The bench's main file is compiled from the config's folder with the models'
# headers named from there, so its command names no build folder and a mutant's bench finds it
# in the compiler cache.
define link_bench
$(OUT)/$(1)/main.o: $(TB)/main.cpp $(TB_HEADERS) $(foreach b,$(BLOCKS),$(OUT)/$(1)/$(b)/Vhsr_$(b)__ALL.a)
	cd $(OUT)/$(1) && $(OBJCACHE) $(CXX) $(CXXFLAGS) -I$(MODEL) $(foreach b,$(BLOCKS),-I$(b)) $(STANDIN_DEFINES) $(LINK_DEFINES) \
	  $$(addprefix -isystem ,$$(patsubst $(OUT)/$(1)/%,%,$$(call runtime_includes,$(OUT)/$(1)/$(RUNTIME_BLOCK)))) \
	  -DVM_COVERAGE=$(if $(filter coverage,$(VARIANT)),1,0) \
	  -DHSR_NUM_SLICES=$(word 1,$(PARAMS_$(1))) -DHSR_PIXELS_PER_BEAT=$(word 2,$(PARAMS_$(1))) \
	  -DHSR_MAX_SLICE_WIDTH=$(word 3,$(PARAMS_$(1))) -c -o main.o $$<

$(OUT)/$(1)/hsr_tb: $(OUT)/$(1)/main.o $(COMMON_OBJECTS)
	$(CXX) -o $$@ $$^ $(foreach b,$(BLOCKS),$(OUT)/$(1)/$(b)/Vhsr_$(b)__ALL.a) \
	  $(OUT)/$(1)/$(RUNTIME_BLOCK)/libverilated.a -lpthread
endef

# The runtime headers are those that came with the generated model, or Verilator's own.
runtime_includes = $(or $(patsubst %/verilated.h,%,$(firstword $(wildcard $(1)/*/include/verilated.h))),$(VERILATOR_ROOT_DIR)/include) \
                   $(or $(patsubst %/verilated.h,%/vltstd,$(firstword $(wildcard $(1)/*/include/verilated.h))),$(VERILATOR_ROOT_DIR)/include/vltstd)

$(foreach c,$(CONFIGS),$(foreach b,$(BLOCKS),$(eval $(call verilate_block,$(c),$(b)))))
$(foreach c,$(CONFIGS),$(eval $(call link_bench,$(c))))

# SUITES
test: build
	@$(MAKE) --no-print-directory -f $(THIS) run-suite SUITE=test TARGET=test

test-long: build
	@$(MAKE) --no-print-directory -f $(THIS) run-suite SUITE=long TARGET=test-long TEST_TIMEOUT=$(LONG_TIMEOUT)

quality: build
	-@$(MAKE) --no-print-directory -f $(THIS) run-suite SUITE=quality TARGET=quality
	@python3 $(ROOT)/dv/quality_report.py $(OUT)/results/quality | sed 's/^/[quality] /'

# A test that fails under the coverage build fails the target, as in test, and a listed test
# that wrote no data fails its build's report. Build and run times are printed apart.
# The time-out is longer than the test suite's because the counters slow every test, most of
# all rate_129_3840.
COVERAGE_DIR := $(BUILD)/coverage
COVERAGE_TIMEOUT ?= 3600

# SELECTION
# Generated by dv/coverage_select.py from the per-test data of CI's coverage run on the RTL and
# bench of 57eea98 (the small suite but rate_129_3840, and 51 tests of the large build). Each
# build's list covers exactly the points of that run, chosen by the tests' measured wall time,
# and the longest runs start first. COVERAGE_MISSED limits the missed points of each block and
# kind to that run's count, so that a point which the selection loses after an RTL change fails
# the report. When it fails, run the whole suite with counters and generate the lists again.
# The last five names of each list were added by hand for the repairs of release 1.2, and the
# decoder's branch limits are the counts of that landing's run, whose new abort branches no listed
# test reaches.
COVERAGE_SMALL_TESTS ?= bp_edge_offsets bp_ich_random_01 bp_left_edge_offsets \
  clamp_ycbcr8_near_white crc_initial_offset crc_min_width_12b crc_mismatch_decoder_off \
  crc_random_flips_data dec_backpressure_abort err_enc_early_start_line_boundary err_enc_long_line \
  err_enc_start_with_tlast_early err_field_header err_reset_decoder_alone \
  err_reset_encoder_alone_encoder_side err_syntax_tlast_same_line_crc_off \
  err_tkeep_extra_abort_mid_chunk err_tkeep_hole err_tlast_early err_update_hold_edges \
  noise_12bit_qp0 short_frames_backpressure underrun_slow_link ycbcr12_288_crc_off \
  err_short_frame_behind_output err_short_frame_behind_output_sweep err_damaged_chunk_once \
  dec_front_back_to_back link_start_first_chunk_12b_noise_tail
COVERAGE_LARGE_TESTS ?= backpressure_12b basic_rgb8_crc_off bp_left_edge_offsets \
  dec_backpressure_abort err_enc_early_start_mid_line err_enc_extra_lines err_enc_long_line \
  err_enc_long_line_into_start err_enc_short_line err_field_coarse err_field_ich_index \
  err_random_flips_all_slices err_reset_decoder_alone err_tkeep_extra err_tkeep_hole err_tlast_early \
  err_tlast_missing err_update_hold_edges noise_12bit_qp0 noise_8bit_qp_top random_04 \
  reset_encoder_mid_traffic underrun_slow_link ycbcr8_150 err_short_frame_behind_output \
  err_short_frame_behind_output_sweep err_damaged_chunk_once dec_front_back_to_back \
  link_start_first_chunk_12b_noise_tail
COVERAGE_LONG_TESTS ?= dec_backpressure_abort bp_left_edge_offsets underrun_slow_link \
  err_reset_decoder_alone err_enc_extra_lines err_enc_long_line err_enc_long_line_into_start \
  err_enc_early_start_mid_line
COVERAGE_MISSED ?= small:hsr_enc:line:25 small:hsr_enc:branch:28 small:hsr_dec:line:25 \
  small:hsr_dec:branch:24 large:hsr_enc:line:25 large:hsr_enc:branch:28 large:hsr_dec:line:26 \
  large:hsr_dec:branch:29

# The whole suite with counters, by hand:
#   make -C dv coverage COVERAGE_TESTS='small/* large/*' COVERAGE_SKIP= COVERAGE_MISSED=
COVERAGE_TESTS ?= $(addprefix small/,$(COVERAGE_SMALL_TESTS)) $(addprefix large/,$(COVERAGE_LARGE_TESTS))
# rate_129_3840 stays in test but not here: under the counters it takes about half an hour
# alone, longer than the rest of the run. The coverage figures are taken without it.
COVERAGE_SKIP ?= small/rate_129_3840
coverage:
	@start=$$(date +%s); $(MAKE) --no-print-directory -f $(THIS) COVERAGE=1 build || exit 1; \
	  echo "[coverage] build of $(CONFIGS) took $$(( $$(date +%s) - start )) s"
	@start=$$(date +%s); status=0; \
	$(MAKE) --no-print-directory -f $(THIS) COVERAGE=1 run-suite SUITE=test TARGET=coverage \
	  TEST_TIMEOUT=$(COVERAGE_TIMEOUT) TESTS="$(COVERAGE_TESTS)" SKIP_TESTS="$(COVERAGE_SKIP)" \
	  LONG_TESTS="$(COVERAGE_LONG_TESTS)" || \
	  { echo "FAIL  coverage: a test failed under the coverage build or was not found"; status=1; }; \
	echo "[coverage] run of $(CONFIGS) took $$(( $$(date +%s) - start )) s"; \
	results=$(COVERAGE_DIR)/results/test; \
	for c in $(CONFIGS); do \
	  files=; missing=0; \
	  for name in $$(awk -v c=$$c '$$1 == c { print $$2 }' $$results/list); do \
	    if [ -s $$results/$$c/$$name/coverage.dat ]; then files="$$files $$results/$$c/$$name/coverage.dat"; \
	    else echo "FAIL  coverage $$c/$$name: no coverage data was written"; missing=1; fi; \
	  done; \
	  [ $$missing -eq 0 ] || status=1; \
	  if [ -z "$$files" ]; then echo "FAIL  coverage $$c: no test of the build ran"; status=1; continue; fi; \
	  rm -rf $(COVERAGE_DIR)/annotated/$$c $(COVERAGE_DIR)/$$c.dat; mkdir -p $(COVERAGE_DIR)/annotated/$$c; \
	  verilator_coverage --write $(COVERAGE_DIR)/$$c.dat $$files && \
	  verilator_coverage --annotate $(COVERAGE_DIR)/annotated/$$c --annotate-min 1 $(COVERAGE_DIR)/$$c.dat \
	    > $(COVERAGE_DIR)/$$c.annotate.txt || { echo "FAIL  coverage $$c: merge failed"; status=1; continue; }; \
	  python3 $(ROOT)/dv/coverage_report.py $(COVERAGE_DIR)/$$c.dat --exclusions $(ROOT)/dv/coverage_exclusions.tsv \
	    --build $$c $(if $(COVERAGE_MISSED),--missed-limit $(COVERAGE_MISSED)) > $(COVERAGE_DIR)/$$c.report.txt; \
	  rc=$$?; sed "s/^/[coverage] $$c /" $(COVERAGE_DIR)/$$c.report.txt; \
	  [ $$rc -eq 0 ] || status=1; \
	done; exit $$status

# Runs every test of SUITE on every config, JOBS at a time, then prints the
# measurements and the closing count. A marked test is a known failure, listed and not counted,
# only when the bench ends it with exit status 3 and RESULT KNOWN on the check that its mark
# names. Otherwise it passes or fails as any other test.
# LONG_TESTS start first, in their own order, so that the longest test does not run alone at the
# end. TESTS, when set, narrows the suite to the tests it names, as test, config/test or
# config/*. SKIP_TESTS leaves out the tests it names, as test or config/test. A name in TESTS
# that matches no test of a build in CONFIGS fails the run, because a renamed test would
# otherwise drop out of a list unnoticed.
# LONG_TESTS also get LONG_TEST_TIMEOUT when that is longer than TEST_TIMEOUT. Beside the other
# CI lanes rate_129_3840 took 719 s, too close to the 900 s that suits every other test. The
# bench's cycle watchdog still ends a run that stops making progress, so the time-out only
# guards against a hung simulation.
LONG_TESTS ?= rate_129_3840 rate_129_narrow dec_backpressure_random_ready crc_backpressure_last_beat \
  dec_backpressure_random_holds dec_backpressure_long_holds
LONG_TEST_TIMEOUT ?= 1800
TESTS ?=
SKIP_TESTS ?=
RESULTS = $(OUT)/results/$(SUITE)
run-suite:
	@rm -rf $(RESULTS) && mkdir -p $(RESULTS)
	@for c in $(CONFIGS); do $(OUT)/$$c/hsr_tb --suite $(SUITE) --list | sed "s|^|$$c |" || exit 1; done > $(RESULTS)/list.bench
	@awk -v long="$(LONG_TESTS)" -v only="$(TESTS)" \
	  -v skip="$(SKIP_TESTS)" \
	  'BEGIN { long_count = split(long, names, " "); for (i in names) first[names[i]] = i; \
	           split(only, names, " "); for (i in names) chosen[names[i]] = 1; \
	           split(skip, names, " "); for (i in names) skipped[names[i]] = 1 } \
	   { configs[$$1] = 1; named[$$2] = named[$$1 "/" $$2] = named[$$1 "/*"] = 1 } \
	   only != "" && !($$2 in chosen) && !(($$1 "/" $$2) in chosen) && !(($$1 "/*") in chosen) { next } \
	   ($$2 in skipped) || (($$1 "/" $$2) in skipped) { next } \
	   $$2 in first { held[first[$$2], ++held_count[first[$$2]]] = $$0; next } { rest[++count] = $$0 } \
	   END { for (i = 1; i <= long_count; i++) for (j = 1; j <= held_count[i]; j++) print held[i, j]; \
	         for (i = 1; i <= count; i++) print rest[i]; \
	         for (name in chosen) { split(name, parts, "/"); \
	           if (!(name in named) && (!(2 in parts) || parts[1] in configs)) unknown = unknown " " name } \
	         if (unknown != "") { print "FAIL  TESTS names no test of SUITE=$(SUITE) in the builds:" unknown > "/dev/stderr"; exit 1 } }' \
	  $(RESULTS)/list.bench > $(RESULTS)/list
	@test -s $(RESULTS)/list || { echo "FAIL  no test of SUITE=$(SUITE) TESTS=$(TESTS) in the builds"; exit 1; }
	@awk -v long="$(LONG_TESTS)" -v normal=$(TEST_TIMEOUT) -v extended=$(LONG_TEST_TIMEOUT) \
	  'BEGIN { split(long, names, " "); for (i in names) first[names[i]] = 1; \
	           if (extended < normal) extended = normal } \
	   { print $$1, $$2, ($$2 in first) ? extended : normal }' $(RESULTS)/list | \
	  xargs -P $(JOBS) -n 3 sh -c 'mkdir -p $(RESULTS)/$$0/$$1; start=$$(date +%s); \
	  timeout $$2 $(OUT)/$$0/hsr_tb --suite $(SUITE) --test $$1 --workdir $(RESULTS)/$$0/$$1 \
	    $(PLUSARGS) > $(RESULTS)/$$0/$$1/log 2>&1; echo $$? > $(RESULTS)/$$0/$$1/rc; \
	  echo $$(( $$(date +%s) - start )) > $(RESULTS)/$$0/$$1/seconds'
	@pass=0; fail=0; known=0; \
	while read config name flag; do \
	  log=$(RESULTS)/$$config/$$name/log; rc=$$(cat $(RESULTS)/$$config/$$name/rc 2>/dev/null || echo none); \
	  waived=$${flag#known:}; mark=$${flag:+ (listed as a known failure on $$waived)}; \
	  grep -h "^measure \|^quality " $$log 2>/dev/null | sed "s|^|[$(TARGET)] $$config/$$name |"; \
	  if [ "$$rc" = 0 ] && grep -q "^RESULT PASS" $$log; then \
	    echo "PASS  $$config/$$name$$mark"; pass=$$((pass+1)); \
	  elif [ "$$rc" = 3 ] && [ -n "$$flag" ] && grep -q "^RESULT KNOWN $$waived $$name: " $$log; then \
	    echo "KNOWN $$config/$$name: $$(grep -h "^RESULT KNOWN" $$log | head -1 | sed 's/^RESULT KNOWN [^:]*: //')"; \
	    known=$$((known+1)); \
	  else \
	    reason=$$(grep -h "^RESULT FAIL" $$log | head -1 | sed 's/^RESULT FAIL [^:]*: //'); \
	    line=$$(grep -h "^RESULT" $$log | head -1); \
	    [ -n "$$reason" ] || reason="$${line:-no result line} (exit status $$rc, 124 is a time-out): $$(tail -1 $$log)"; \
	    echo "FAIL  $$config/$$name$$mark: $$reason"; fail=$$((fail+1)); \
	  fi; \
	done < $(RESULTS)/list; \
	echo "[$(TARGET)] longest runs: $$(while read config name flag; do \
	  echo "$$(cat $(RESULTS)/$$config/$$name/seconds 2>/dev/null || echo 0) $$config/$$name"; \
	done < $(RESULTS)/list | sort -rn | head -5 | awk '{ printf "%s%s %d s", (NR > 1 ? ", " : ""), $$2, $$1 }')"; \
	echo "$$known known failures, not counted below"; \
	echo "$$pass passed, $$fail failed"; \
	test $$fail -eq 0

# RESET WITH MANY START STATES
# Each random-reset seed gives the flops that reset does not reach other start
# values, so the short tests below run once per seed and config.
RESET_SEEDS ?= $(shell seq 1 16)
RESET_TESTS ?= basic_rgb8 reset_first_cycle
reset-seeds: build
	@rm -rf $(OUT)/results/reset-seeds
	@pass=0; fail=0; for c in $(CONFIGS); do for t in $(RESET_TESTS); do for s in $(RESET_SEEDS); do \
	  dir=$(OUT)/results/reset-seeds/$$c/$$t/$$s; mkdir -p $$dir; \
	  timeout $(TEST_TIMEOUT) $(OUT)/$$c/hsr_tb --suite test --test $$t --workdir $$dir \
	    +verilator+rand+reset+2 +verilator+seed+$$s > $$dir/log 2>&1; \
	  if grep -q "^RESULT PASS" $$dir/log; then pass=$$((pass+1)); \
	  else fail=$$((fail+1)); echo "FAIL  $$c/$$t seed $$s: $$(grep -m1 '%Error\|^RESULT' $$dir/log | cut -c1-220)"; fi; \
	done; done; done; echo "$$pass passed, $$fail failed"; test $$fail -eq 0

# CORRUPTION WITH MANY SEEDS
# --seed moves the flipped bits, the damaged slice, the stalls and the images of
# each bit-flip test, so every seed damages a different place.
FLIP_SEEDS ?= $(shell seq 1001 1020)
FLIP_TESTS ?= err_field_header err_field_prefix err_field_suffix err_field_bp_offset err_field_ich_index \
              err_field_coarse err_field_stuffing err_field_padding err_field_substream_padding \
              err_random_flip_0 err_random_flip_1 err_random_flip_2 err_random_flips_all_slices \
              crc_random_flips_0 crc_random_flips_1 crc_random_flips_2 crc_random_flips_3 crc_random_flips_data \
              crc_field_flip
flip-seeds: build
	@rm -rf $(OUT)/results/flip-seeds
	@for c in $(CONFIGS); do for t in $(FLIP_TESTS); do for s in $(FLIP_SEEDS); do echo $$c $$t $$s; done; done; done | \
	  xargs -P $(JOBS) -n 3 sh -c 'dir=$(OUT)/results/flip-seeds/$$0/$$1/$$2; mkdir -p $$dir; \
	    timeout $(TEST_TIMEOUT) $(OUT)/$$0/hsr_tb --suite test --test $$1 --seed $$2 --workdir $$dir $(PLUSARGS) \
	      > $$dir/log 2>&1; echo $$? > $$dir/rc'
	@pass=0; fail=0; for c in $(CONFIGS); do for t in $(FLIP_TESTS); do for s in $(FLIP_SEEDS); do \
	  dir=$(OUT)/results/flip-seeds/$$c/$$t/$$s; \
	  if [ "$$(cat $$dir/rc 2>/dev/null)" = 0 ] && grep -q "^RESULT PASS" $$dir/log; then pass=$$((pass+1)); \
	  else fail=$$((fail+1)); echo "FAIL  $$c/$$t seed $$s: $$(grep -m1 '^RESULT' $$dir/log | cut -c1-300)"; fi; \
	done; done; done; echo "$$pass passed, $$fail failed"; test $$fail -eq 0

# SOAK OVER FRESH SEEDS
# Each run takes its seed as the case seed (--seed) and as the random-reset seed, so the random
# tests' configurations, the images, the stalls, the flipped bits and the start state all move
# with it. A build's earlier soak results are removed, and every run keeps its wall time in its
# folder. The default tests are the random configurations and those whose seed moves a flipped
# bit or the stalls.
SOAK_SEEDS ?= $(shell seq 5001 5004)
SOAK_TESTS ?= random_00 random_01 random_02 random_03 random_04 random_05 random_06 random_07 \
              random_refused bp_ich_random_00 bp_ich_random_01 backpressure backpressure_12b \
              short_frames_backpressure \
              err_random_flip_0 err_random_flip_1 err_random_flip_2 err_random_flips_all_slices \
              err_field_header err_field_prefix err_field_suffix err_field_bp_offset err_field_ich_index \
              err_field_coarse err_field_stuffing err_field_padding err_field_substream_padding \
              err_tkeep_extra err_tkeep_extra_row_end err_enc_short_line_stalls err_enc_early_start_mid_line_stalls
SOAK_SUITE ?= test
SOAK_DIR = $(OUT)/results/soak/$(SOAK_SUITE)
soak: build
	@for c in $(CONFIGS); do rm -rf $(SOAK_DIR)/$$c; done
	@for c in $(CONFIGS); do for s in $(SOAK_SEEDS); do for t in $(SOAK_TESTS); do echo $$c $$t $$s; done; done; done | \
	  xargs -P $(JOBS) -n 3 sh -c 'dir=$(SOAK_DIR)/$$0/$$1/$$2; mkdir -p $$dir; start=$$(date +%s); \
	    timeout $(TEST_TIMEOUT) $(OUT)/$$0/hsr_tb --suite $(SOAK_SUITE) --test $$1 --seed $$2 --workdir $$dir \
	      +verilator+rand+reset+2 +verilator+seed+$$2 > $$dir/log 2>&1; echo $$? > $$dir/rc; \
	    echo $$(( $$(date +%s) - start )) > $$dir/seconds'
	@pass=0; fail=0; for c in $(CONFIGS); do for s in $(SOAK_SEEDS); do for t in $(SOAK_TESTS); do \
	  dir=$(SOAK_DIR)/$$c/$$t/$$s; \
	  if [ "$$(cat $$dir/rc 2>/dev/null)" = 0 ] && grep -q "^RESULT PASS" $$dir/log; then pass=$$((pass+1)); \
	  else fail=$$((fail+1)); \
	    reason=$$(grep -m1 '^RESULT FAIL' $$dir/log | cut -c1-300); \
	    [ -n "$$reason" ] || reason="no result line (exit status $$(cat $$dir/rc 2>/dev/null || echo none), 124 is a time-out)"; \
	    echo "FAIL  $$c/$$t seed $$s: $$reason"; \
	    echo "      rerun: $(OUT)/$$c/hsr_tb --suite $(SOAK_SUITE) --test $$t --seed $$s +verilator+rand+reset+2 +verilator+seed+$$s"; \
	  fi; \
	done; done; done; echo "$$pass passed, $$fail failed"; test $$fail -eq 0

# SELF-CHECK OF THE BENCH
# The bench runs against behavioural stand-ins built on the model, first clean
# and then with a planted fault that each check must catch.
SELF := $(BUILD)/selftest$(if $(strip $(LINK_DEFINES)),-link)
$(SELF)/%/hsr_tb: $(TB)/main.cpp $(TB_HEADERS) $(COMMON_OBJECTS)
	@mkdir -p $(@D)
	$(CXX) $(CXXFLAGS) -I$(MODEL) -isystem $(VERILATOR_ROOT_DIR)/include -isystem $(VERILATOR_ROOT_DIR)/include/vltstd \
	  -DHSR_STANDIN $(LINK_DEFINES) -DHSR_NUM_SLICES=$(word 1,$(PARAMS_$*)) -DHSR_PIXELS_PER_BEAT=$(word 2,$(PARAMS_$*)) \
	  -DHSR_MAX_SLICE_WIDTH=$(word 3,$(PARAMS_$*)) -o $@ $< $(COMMON_OBJECTS) \
	  $(VERILATOR_ROOT_DIR)/include/verilated.cpp $(VERILATOR_ROOT_DIR)/include/verilated_threads.cpp -lpthread

SELF_CLEAN := basic_rgb8 first_line_group backpressure mid_frame_write three_frames upper_bits testsrc2_8b
# test:option:value, and optionally :pattern that one of the ERROR lines must match
SELF_FAULTS := basic_rgb8:--inject-chunk:3 backpressure:--inject-chunk:0 basic_rgb8:--inject-pixel:5 \
               mid_frame_write:--inject-pixel:40 \
               throughput_128_text_product:--inject-input-stall:100:input.ready.low \
               throughput_128_text_product:--inject-pixel-gap:5:output.gap \
               rate_129_narrow:--inject-chunk-short:3:kept.bytes

selftest: $(foreach c,$(CONFIGS),$(SELF)/$(c)/hsr_tb)
	@pass=0; fail=0; for c in $(CONFIGS); do \
	  for t in $(SELF_CLEAN); do \
	    if $(SELF)/$$c/hsr_tb --test $$t --workdir $(SELF)/$$c/$$t > $(SELF)/$$c/$$t.log 2>&1; \
	    then pass=$$((pass+1)); echo "PASS  $$c/$$t"; else fail=$$((fail+1)); echo "FAIL  $$c/$$t: $$(grep RESULT $(SELF)/$$c/$$t.log)"; fi; \
	  done; \
	  for f in $(SELF_FAULTS); do \
	    set -- $$(echo $$f | tr ':' ' '); t=$$1; option=$$2; beat=$$3; pattern=$${4:-.}; \
	    log=$(SELF)/$$c/$$t$$option.log; \
	    if $(SELF)/$$c/hsr_tb --test $$t $$option $$beat --workdir $(SELF)/$$c/$$t > $$log 2>&1; \
	    then fail=$$((fail+1)); echo "FAIL  $$c/$$t $$option $$beat: the planted fault went unnoticed"; \
	    elif ! grep '^ERROR' $$log | grep -q "$$pattern"; \
	    then fail=$$((fail+1)); echo "FAIL  $$c/$$t $$option $$beat: only other checks fired: $$(grep -m1 '^ERROR' $$log | cut -c1-150)"; \
	    else pass=$$((pass+1)); echo "PASS  $$c/$$t $$option $$beat caught: $$(grep '^ERROR' $$log | grep -m1 "$$pattern" | cut -c1-150)"; fi; \
	  done; \
	done; echo "$$pass passed, $$fail failed"; test $$fail -eq 0

clean:
	rm -rf $(BUILD)
