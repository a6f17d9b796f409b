# =============================================================================
# Makefile : top-level harness builds and test lists
# =============================================================================

SHELL       := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c

DV_DIR  := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
ROOT    := $(abspath $(DV_DIR)/..)
RTL_DIR ?= $(ROOT)/rtl
JOBS    ?= 2
# Test runs are single-threaded, so they run one per core
TEST_JOBS ?= $(shell nproc)

# ---- Parameter set of a single build -----------------------------------------------
LX_PORTS       ?= 64
LX_CLASSES     ?= 4
LX_SLOT_CYCLES ?= 12
LX_PLANES      ?= 1
SET            := $(LX_PORTS)_$(LX_CLASSES)_$(LX_SLOT_CYCLES)$(if $(filter-out 1,$(LX_PLANES)),_$(LX_PLANES))
DV_BUILD       := $(ROOT)/build/dv
BUILD_DIR      ?= $(DV_BUILD)/$(SET)

# ---- Lists ---------------------------------------------------------------------------
# Tests that fail for a listed reason stay in the list; the summary reports them apart.
KNOWN_ISSUES ?= $(DV_DIR)/tests/cases/known_issues.list
# A list line is: name ports_classes_slotcycles seed --scenario NAME [options]
LIST       ?= $(DV_DIR)/tests/cases/top.list
LONG_LIST  ?= $(DV_DIR)/tests/cases/long.list
list_names  = $(shell awk '!/^[[:space:]]*(\#|$$)/ { print $$1 }' $1)
list_sets   = $(sort $(shell awk '!/^[[:space:]]*(\#|$$)/ { print $$2 }' $1))
set_of      = $(shell awk -v name=$2 '$$1 == name { print $$2 }' $1)

# ---- Sources -------------------------------------------------------------------------
TB_SOURCES    := $(wildcard $(DV_DIR)/tb/*.cpp)
TB_HEADERS    := $(wildcard $(DV_DIR)/tb/*.h)
MODEL_SOURCES := $(filter-out %/wba_study.cpp,$(wildcard $(DV_DIR)/model/*.cpp))
MODEL_HEADERS := $(wildcard $(DV_DIR)/model/*.h)
RTL_SOURCES    = $(addprefix $(RTL_DIR)/,$(shell sed -e 's://.*::' $(RTL_DIR)/lx.f $(RTL_DIR)/lx_chk.f))

CXX      ?= g++
CXXFLAGS := -std=c++17 -O2 -Wall -Wextra -I$(DV_DIR)/tb -I$(DV_DIR)/model

# ---- Verilator ----------------------------------------------------------------------
# Generated functions are cut at 2,000 statements, because the compiler's time and memory grow
# faster than the size of a function. Uncut, the 64-port build took three times the CPU time
# and 5 GB per compile job.
VERILATOR_FLAGS := --cc --exe -O3 --assert --x-assign unique --x-initial unique \
                   --output-split-cfuncs 2000 -Wno-fatal -Wno-lint -Wno-style --top-module lx_top

# The 64-port model is large, so the C++ of the design is compiled with light optimization.
OPT_FAST ?= -O1
OPT_SLOW ?= -O0
set_field        = $(word $2,$(subst _, ,$1))

# ---- Model-only harness --------------------------------------------------------------
TB_BUILD     := $(ROOT)/build/tb
MODEL_BINARY := $(TB_BUILD)/lx_tb_model
TB_OBJECTS   := $(patsubst $(DV_DIR)/%.cpp,$(TB_BUILD)/obj/%.o,$(TB_SOURCES) $(MODEL_SOURCES))

# WBA study of the reference model, read by the multicast target tests
STUDY_FILE   := $(TB_BUILD)/wba_study.txt
export STUDY_FILE

# Results
RESULTS       := $(ROOT)/build/dv/results
MODEL_RESULTS := $(TB_BUILD)/results
LONG_RESULTS  := $(ROOT)/build/dv/results-long

.PHONY: all build run test test-model-only test-long model-only study study-grid determinism summary \
        sweep sweep-summary clean FORCE

all: test

# ---- One parameter set ---------------------------------------------------------------
build: $(BUILD_DIR)/lx_tb

# Verilator runs again only when the design or the list of harness files changes; an edit of
# the harness alone recompiles its own objects.
HARNESS_LIST := $(BUILD_DIR)/harness.list

$(HARNESS_LIST): FORCE
	@mkdir -p $(BUILD_DIR)
	@echo "$(TB_SOURCES) $(MODEL_SOURCES)" | cmp -s - $@ || echo "$(TB_SOURCES) $(MODEL_SOURCES)" > $@

# Generated files are grouped into one file per compile job. Mutant builds keep them apart
# (OUTPUT_GROUPS=0) and name the design files relative to the design folder (RELATIVE_RTL=1),
# so that the assertion messages do not carry the folder of the copy and the compiler cache
# holds every file that the one-line change leaves alone.
OUTPUT_GROUPS ?= $(JOBS)
RELATIVE_RTL  ?= 0
RTL_ABS        = $(abspath $(RTL_DIR))
RTL_ARG        = $(if $(filter 1,$(RELATIVE_RTL)),$(notdir $(RTL_ABS)),$(RTL_ABS))

$(BUILD_DIR)/obj/Vlx_top.mk: $(RTL_SOURCES) $(RTL_DIR)/lx.f $(RTL_DIR)/lx_chk.f $(HARNESS_LIST)
	cd $(dir $(RTL_ABS)) && verilator $(VERILATOR_FLAGS) \
	  $(if $(filter-out 0,$(OUTPUT_GROUPS)),--output-groups $(OUTPUT_GROUPS)) \
	  +define+LX_PORTS=$(LX_PORTS) +define+LX_CLASSES=$(LX_CLASSES) +define+LX_SLOT_CYCLES=$(LX_SLOT_CYCLES) \
	  +define+LX_PLANES=$(LX_PLANES) -F $(RTL_ARG)/lx.f -F $(RTL_ARG)/lx_chk.f --Mdir $(abspath $(BUILD_DIR))/obj \
	  -o $(abspath $(BUILD_DIR))/lx_tb \
	  -CFLAGS "-std=c++17 -DLX_TB_VERILATED -DLX_TB_PORTS=$(LX_PORTS) -DLX_TB_CLASSES=$(LX_CLASSES) \
	           -DLX_TB_SLOT_CYCLES=$(LX_SLOT_CYCLES) -DLX_TB_PLANES=$(LX_PLANES) -I$(DV_DIR)/tb -I$(DV_DIR)/model" \
	  $(TB_SOURCES) $(MODEL_SOURCES)

$(BUILD_DIR)/lx_tb: $(BUILD_DIR)/obj/Vlx_top.mk $(TB_SOURCES) $(TB_HEADERS) $(MODEL_SOURCES) $(MODEL_HEADERS)
	$(MAKE) -C $(BUILD_DIR)/obj -f Vlx_top.mk -j $(JOBS) OPT_FAST=$(OPT_FAST) OPT_SLOW=$(OPT_SLOW) OPT_GLOBAL=-O2

# Sets named in a list, built one after another, each with JOBS compile jobs
$(DV_BUILD)/%/lx_tb: FORCE
	@$(MAKE) --no-print-directory -f $(DV_DIR)/Makefile build \
	  LX_PORTS=$(call set_field,$*,1) LX_CLASSES=$(call set_field,$*,2) LX_SLOT_CYCLES=$(call set_field,$*,3) \
	  LX_PLANES=$(or $(call set_field,$*,4),1) BUILD_DIR=$(DV_BUILD)/$*

# One test of the list, on the build of its own parameter set
RUN_DIR = $(DV_BUILD)/$(call set_of,$(LIST),$(TEST))

# A test that compares against the WBA study needs its output first.
run: $(if $(TEST),$(if $(shell grep -E '^$(TEST)[[:space:]].*STUDY' $(LIST)),$(STUDY_FILE)))
	@test -n "$(TEST)" || { echo "run: set TEST to a test of $(LIST)"; exit 2; }
	@$(DV_DIR)/tb/run_test.sh $(LIST) $(TEST) $(RUN_DIR)/lx_tb $(RUN_DIR)/results
	@read -r status _ log < $(RUN_DIR)/results/$(TEST).result; tail -n 40 $$log; [ $$status = PASS ]

# ---- Model-only harness -------------------------------------------------------------
model-only: $(MODEL_BINARY)

$(TB_BUILD)/obj/%.o: $(DV_DIR)/%.cpp $(TB_HEADERS) $(MODEL_HEADERS)
	@mkdir -p $(@D)
	$(CXX) $(CXXFLAGS) -c $< -o $@

$(MODEL_BINARY): $(TB_OBJECTS)
	$(CXX) $(CXXFLAGS) $^ -o $@

# ---- WBA study -----------------------------------------------------------------------
study: $(STUDY_FILE)

$(STUDY_FILE): $(MODEL_SOURCES) $(MODEL_HEADERS) $(DV_DIR)/model/wba_study.cpp
	@mkdir -p $(TB_BUILD)
	$(MAKE) --no-print-directory -C $(DV_DIR)/model BUILD=$(TB_BUILD)/model $(TB_BUILD)/model/wba_study
	$(TB_BUILD)/model/wba_study > $@.$$$$ && mv $@.$$$$ $@

# Grid of WEIGHT_A and WEIGHT_F that chose their reset values, outside CI
STUDY_JOBS ?= 2
study-grid:
	@mkdir -p $(TB_BUILD)
	$(MAKE) --no-print-directory -C $(DV_DIR)/model BUILD=$(TB_BUILD)/model $(TB_BUILD)/model/wba_study
	$(TB_BUILD)/model/wba_study --grid 1 --jobs $(STUDY_JOBS) | tee $(TB_BUILD)/wba_grid.txt

# ---- Test lists ----------------------------------------------------------------------
# Every test writes NAME.result; the summary counts them and runs the matching report.
define test_rule
$(2)/$(1).result: $(3)
	@$(DV_DIR)/tb/run_test.sh $(4) $(1) $(3) $(2) $(5)
endef

TEST_NAMES := $(call list_names,$(LIST))
LONG_NAMES := $(if $(wildcard $(LONG_LIST)),$(call list_names,$(LONG_LIST)))

# RTL results do not depend on their binary: a set that failed to build fails its tests.
define rtl_rule
$(2)/$(1).result:
	@$(DV_DIR)/tb/run_test.sh $(3) $(1) $(DV_BUILD)/$(call set_of,$(3),$(1))/lx_tb $(2)
endef

$(foreach name,$(TEST_NAMES),$(eval $(call rtl_rule,$(name),$(RESULTS),$(LIST))))
$(foreach name,$(TEST_NAMES),$(eval $(call test_rule,$(name),$(MODEL_RESULTS),$(MODEL_BINARY),$(LIST),--model-only)))
$(foreach name,$(LONG_NAMES),$(eval $(call rtl_rule,$(name),$(LONG_RESULTS),$(LONG_LIST))))

# Unit testbenches at 64 ports, kept out of CI for their build time
LONG_UNITS       ?= lx_crx lx_mcsel lx_ucm lx_voq
LONG_UNIT_CONFIG ?= 64_4_12
UNIT_LONG_BUILD   = $(DV_BUILD)/unit-long

$(LONG_RESULTS)/unit_%.result:
	@mkdir -p $(@D) $(UNIT_LONG_BUILD)/$*
	@log=$(UNIT_LONG_BUILD)/$*/test.log; \
	name=unit_$*_$(LONG_UNIT_CONFIG); \
	status=FAIL; \
	if $(MAKE) --no-print-directory -C $(DV_DIR)/unit/$* test CONFIGS=$(LONG_UNIT_CONFIG) \
	    RTL_DIR=$(RTL_DIR) BUILD_DIR=$(UNIT_LONG_BUILD)/$* BUILD=$(UNIT_LONG_BUILD)/$* JOBS=$(JOBS) \
	    > $$log 2>&1 < /dev/null; then \
	  status=PASS; \
	fi; \
	echo "$$status $$name $$log" > $@; \
	printf '%-4s %s\n' $$status $$name

# The RTL builds run first, one at a time, so compile jobs stay at JOBS.
test:
	@rm -rf $(RESULTS)
	@mkdir -p $(DV_BUILD)
	@$(MAKE) --no-print-directory -f $(DV_DIR)/Makefile study > $(DV_BUILD)/study.log 2>&1 & \
	for set in $(call list_sets,$(LIST)); do \
	  $(MAKE) --no-print-directory -f $(DV_DIR)/Makefile $(DV_BUILD)/$$set/lx_tb \
	    > $(DV_BUILD)/build-$$set.log 2>&1 || { tail -n 40 $(DV_BUILD)/build-$$set.log; \
	    echo "build of $$set failed"; }; \
	done; \
	wait
	@$(MAKE) --no-print-directory -j$(TEST_JOBS) -f $(DV_DIR)/Makefile \
	  $(addprefix $(RESULTS)/,$(addsuffix .result,$(TEST_NAMES)))
	@$(MAKE) --no-print-directory -f $(DV_DIR)/Makefile summary SUMMARY_DIR=$(RESULTS)

test-model-only: $(MODEL_BINARY) $(STUDY_FILE)
	@rm -rf $(MODEL_RESULTS)
	@$(MAKE) --no-print-directory -f $(DV_DIR)/Makefile $(addprefix $(MODEL_RESULTS)/,$(addsuffix .result,$(TEST_NAMES)))
	@$(MAKE) --no-print-directory -f $(DV_DIR)/Makefile determinism
	@$(MAKE) --no-print-directory -f $(DV_DIR)/Makefile summary SUMMARY_DIR=$(MODEL_RESULTS)

test-long: $(STUDY_FILE)
	@rm -rf $(LONG_RESULTS)
	@mkdir -p $(DV_BUILD)
	@for set in $(call list_sets,$(LONG_LIST)); do \
	  $(MAKE) --no-print-directory -f $(DV_DIR)/Makefile $(DV_BUILD)/$$set/lx_tb \
	    > $(DV_BUILD)/build-$$set.log 2>&1 || echo "build of $$set failed"; \
	done
	@$(MAKE) --no-print-directory -f $(DV_DIR)/Makefile $(addprefix $(LONG_RESULTS)/,$(addsuffix .result,$(LONG_NAMES)))
	@$(MAKE) --no-print-directory -f $(DV_DIR)/Makefile $(addprefix $(LONG_RESULTS)/unit_,$(addsuffix .result,$(LONG_UNITS)))
	@$(MAKE) --no-print-directory -f $(DV_DIR)/Makefile summary SUMMARY_DIR=$(LONG_RESULTS)

# The first test of the list, run twice on its seed, must give the same output digest.
DETERMINISM_TEST := $(firstword $(TEST_NAMES))
determinism: $(MODEL_BINARY)
	@mkdir -p $(MODEL_RESULTS)/repeat
	@$(DV_DIR)/tb/run_test.sh $(LIST) $(DETERMINISM_TEST) $(MODEL_BINARY) $(MODEL_RESULTS)/repeat \
	  --model-only > /dev/null
	@first=$$(grep -h '^cycles .* digest' $(MODEL_RESULTS)/$(DETERMINISM_TEST).log || true); \
	second=$$(grep -h '^cycles .* digest' $(MODEL_RESULTS)/repeat/$(DETERMINISM_TEST).log || true); \
	log=$(MODEL_RESULTS)/determinism.log; \
	echo "first:  $$first" > $$log; \
	echo "second: $$second" >> $$log; \
	if [ -n "$$first" ] && [ "$$first" = "$$second" ]; then status=PASS; else status=FAIL; fi; \
	echo "$$status determinism $$log" > $(MODEL_RESULTS)/determinism.result; \
	printf '%-4s %s\n' $$status determinism

# Matching reports of the dumps, then the count
summary:
	@shopt -s nullglob; \
	for dump in $(SUMMARY_DIR)/*.match; do \
	  name=$$(basename $$dump .match); \
	  log=$(SUMMARY_DIR)/$$name.report; \
	  if python3 $(DV_DIR)/scripts/match_report.py $$dump > $$log 2>&1; then status=PASS; else status=FAIL; fi; \
	  echo "$$status match_report_$$name $$log" > $(SUMMARY_DIR)/match_report_$$name.result; \
	  printf '%-4s %s\n' $$status match_report_$$name; \
	  tail -n 6 $$log; \
	done; \
	results=($(SUMMARY_DIR)/*.result); \
	for result in "$${results[@]}"; do \
	  read -r status name log < $$result; \
	  if [ $$status != PASS ]; then echo "---- $$name ----"; tail -n 12 $$log; fi; \
	done; \
	awk 'FNR == NR { if ($$0 !~ /^[[:space:]]*(#|$$)/) known[$$1] = 1; next } \
	     { if ($$1 == "PASS") passed++; \
	       else if ($$2 in known) { known_failed++; printf "known issue: %s\n", $$2 } \
	       else failed++ } \
	     END { printf "%d known issues failed as listed\n", known_failed; \
	           printf "%d passed, %d failed\n", passed, failed; exit (failed > 0 || passed == 0) }' \
	  $(KNOWN_ISSUES) "$${results[@]}"

# ---- Seed sweep, outside CI ---------------------------------------------------------------
# Each set of SWEEP_SETS runs the list lines of every set mapped to it (listed:run), once for each
# seed of SWEEP_SEEDS. Tests of SWEEP_EXCLUDE are left out. SWEEP_TESTS and SWEEP_SKIP are
# optional awk regular expressions on the test name, the first to keep and the second to leave
# out. Both go through make and awk, so they must not contain a dollar sign or a backslash. The
# lists with the seed column replaced are written under the build folder.
SWEEP_SEEDS   ?=
SWEEP_TESTS   ?=
SWEEP_SKIP    ?=
SWEEP_SETS    ?= 8_1_10 16_4_12 64_4_12
SWEEP_MAP     ?= 8_1_10:8_1_10 16_4_12:16_4_12 16_4_14:16_4_12 24_4_16:16_4_12 64_4_12:64_4_12
SWEEP_EXCLUDE ?= $(DV_DIR)/tests/cases/sweep_exclude.list
SWEEP_JOBS    ?= 3
SWEEP_DIR     ?= $(DV_BUILD)/sweep

sweep:
	@test -n "$(SWEEP_SEEDS)" || { echo "sweep: set SWEEP_SEEDS"; exit 2; }
	@for set in $(SWEEP_SETS); do \
	  rm -rf $(SWEEP_DIR)/$$set; \
	  mkdir -p $(SWEEP_DIR)/$$set; \
	  awk -v target=$$set -v seeds="$(SWEEP_SEEDS)" -v map="$(SWEEP_MAP)" \
	      -v keep='$(SWEEP_TESTS)' -v leave='$(SWEEP_SKIP)' ' \
	    BEGIN { pairs = split(map, pair, " "); \
	            for (i = 1; i <= pairs; i++) { split(pair[i], sets, ":"); if (sets[2] == target) from[sets[1]] = 1 } \
	            count = split(seeds, seed, " ") } \
	    /^[[:space:]]*(#|$$)/ { next } \
	    FILENAME == ARGV[1] { skip[$$1] = 1; next } \
	    !($$2 in from) || ($$1 in skip) { next } \
	    (keep != "" && $$1 !~ keep) || (leave != "" && $$1 ~ leave) { next } \
	    { options = $$0; \
	      sub(/^[[:space:]]*[^[:space:]]+[[:space:]]+[^[:space:]]+[[:space:]]+[^[:space:]]+[[:space:]]+/, "", options); \
	      for (i = 1; i <= count; i++) printf "%s_seed%s %s %s %s\n", $$1, seed[i], target, seed[i], options }' \
	    $(SWEEP_EXCLUDE) $(LIST) > $(SWEEP_DIR)/$$set/sweep.list; \
	  $(MAKE) --no-print-directory -f $(DV_DIR)/Makefile $(DV_BUILD)/$$set/lx_tb \
	    > $(DV_BUILD)/build-$$set.log 2>&1 || echo "build of $$set failed"; \
	done

# A test that compares against the WBA study needs its output first
	@if cat $(addsuffix /sweep.list,$(addprefix $(SWEEP_DIR)/,$(SWEEP_SETS))) | grep -q STUDY; then \
	  $(MAKE) --no-print-directory -f $(DV_DIR)/Makefile study > $(DV_BUILD)/study.log 2>&1 || echo "study failed"; \
	fi

# Runs
	@for set in $(SWEEP_SETS); do \
	  awk -v set=$$set '{ print set, $$1 }' $(SWEEP_DIR)/$$set/sweep.list; \
	done | xargs -r -P $(SWEEP_JOBS) -L 1 sh -c \
	  '$(DV_DIR)/tb/run_test.sh $(SWEEP_DIR)/$$0/sweep.list $$1 $(DV_BUILD)/$$0/lx_tb $(SWEEP_DIR)/$$0'

# Count
	@$(MAKE) --no-print-directory -f $(DV_DIR)/Makefile sweep-summary SWEEP_SETS="$(SWEEP_SETS)"

# Matching reports of the dumps, then the count over every set of SWEEP_SETS
sweep-summary:
	@shopt -s nullglob; \
	for dump in $(addsuffix /*.match,$(addprefix $(SWEEP_DIR)/,$(SWEEP_SETS))); do \
	  name=$$(basename $$dump .match); \
	  log=$${dump%.match}.report; \
	  if python3 $(DV_DIR)/scripts/match_report.py $$dump > $$log 2>&1; then status=PASS; else status=FAIL; fi; \
	  echo "$$status match_report_$$name $$log" > $$(dirname $$dump)/match_report_$$name.result; \
	  printf '%-4s %s\n' $$status match_report_$$name; \
	done; \
	results=($(addsuffix /*.result,$(addprefix $(SWEEP_DIR)/,$(SWEEP_SETS)))); \
	for result in "$${results[@]}"; do \
	  read -r status name log < $$result; \
	  if [ $$status != PASS ]; then echo "---- $$name ----"; tail -n 12 $$log; fi; \
	done; \
	awk 'FILENAME == ARGV[1] { if ($$0 !~ /^[[:space:]]*(#|$$)/) known[$$1] = 1; next } \
	     { base = $$2; sub(/_seed[0-9]+$$/, "", base); \
	       if ($$1 == "PASS") passed++; \
	       else if (base in known) { known_failed++; printf "known issue: %s\n", $$2 } \
	       else { failed++; printf "failed: %s\n", $$2 } } \
	     END { printf "%d known issues failed as listed\n", known_failed; \
	           printf "%d passed, %d failed\n", passed, failed; exit (failed > 0 || passed == 0) }' \
	  $(KNOWN_ISSUES) "$${results[@]}"

clean:
	rm -rf $(DV_BUILD) $(TB_BUILD)

FORCE:
