# =============================================================================
# Makefile : lint, elaboration, tests and implementation runs
# =============================================================================

SHELL         := /bin/bash
.SHELLFLAGS   := -eu -o pipefail -c
.DEFAULT_GOAL := all

# ---- Settings ----------------------------------------------------------------
TOP          ?= lx_top
RTL_DIR      ?= rtl
BUILD_ROOT   ?= build
JOBS         ?= 2
COMPILE_JOBS ?= 1
TOP_LIST     ?= dv/tests/cases/top.list
LOG_TAIL     ?= 30

# Shipped builds, each named ports_classes_slotcycles[_planes]. The sets of
# HEAVY_PORTS ports or more come last, so that in CI the harness builds of
# make test take the large-build slots first.
BUILDS      ?= 37_3_13 24_4_16_4 24_4_16 16_4_14 16_4_12_2 16_4_12 13_2_11 11_3_15 8_1_10_2 \
               8_1_10 64_4_12_4 64_4_12 64_4_10
ELAB_BUILDS ?= 37_3_13 24_4_16_4 24_4_16 16_4_14 16_4_12_2 16_4_12 13_2_11 11_3_15 8_1_10_2 \
               8_1_10 64_4_12_4 64_4_12
ELAB_FLAT   ?= 8_1_10

# Wrapper shapes linted alone, each named depth x width
WRAPPER_SHAPES ?= 128x48 100x13 300x70 1x8

# Harness builds of make test, make coverage and make mutants share one
# compiler cache. The runtime library and every harness file but the one that
# takes the build set are then compiled once for all sets and targets.
ifneq ($(shell command -v ccache 2> /dev/null),)
export OBJCACHE         ?= ccache
export CCACHE_DIR       ?= $(abspath $(BUILD_ROOT))/ccache
export CCACHE_MAXSIZE   ?= 5G
export CCACHE_NOHASHDIR ?= 1
endif

# Implementation runs
SYNTH_PORTS       ?= 64
SYNTH_CLASSES     ?= 4
SYNTH_SLOT_CYCLES ?= 12
SYNTH_PLANES      ?= 1
PNR_PORTS         ?= 16
PNR_CLASSES       ?= 4
PNR_SLOT_CYCLES   ?= 12
PNR_PLANES        ?= 1
# Units of lx_top, largest first. make synth-units synthesizes and links
# those of SYNTH_UNIT_LIST and keeps the others as black boxes.
LX_UNITS          := lx_mcsel lx_voq lx_ctx lx_mcib lx_ucm lx_crx lx_merge lx_cred lx_xcfg \
                     lx_csr lx_slot
SYNTH_UNIT_LIST   ?= $(LX_UNITS)
SYNTH_LINK_NAME   ?= $(TOP)
# The ten-cycle build shares the pick of lx_mcsel and the merge in one cycle,
# so make synth-units-ten links the units of that path alone.
SYNTH_PATH_UNITS  ?= lx_mcib lx_mcsel lx_merge
# Units up to 40,000 cells are laid out whole, smallest first, and so is
# lx_rst_sync, the only logic of lx_top's own. lx_voq is larger, so its bank
# (with the register-file tile) and its history are laid out alone, and
# lx_voq as a whole at the reduced build of PNR_REDUCED_PORTS and
# PNR_REDUCED_CLASSES, under 40,000 cells.
PNR_UNITS         ?= lx_rst_sync lx_voq_hist lx_slot lx_voq_bank lx_csr lx_xcfg lx_merge lx_cred \
                     lx_ucm lx_mcsel lx_mcib lx_ctx lx_crx
PNR_REDUCED_UNITS   ?= lx_voq
PNR_REDUCED_PORTS   ?= 8
PNR_REDUCED_CLASSES ?= 3
# Layout runs one unit at a time on every core. Detailed routing keeps every
# thread busy, and two large units at once can take more memory than the
# machine has (60,000 cells take about 18 GB).
PNR_CORES         ?= $(shell nproc)

# ---- Derived -----------------------------------------------------------------
RTL_F        = $(RTL_DIR)/lx.f
CHK_F        = $(RTL_DIR)/lx_chk.f
LINT_WAIVERS = scripts/lx_lint.vlt
LINT_DIR     = $(BUILD_ROOT)/lint
ELAB_DIR     = $(BUILD_ROOT)/elab

build_field  = $(word $2,$(subst _, ,$1))
build_planes = $(or $(call build_field,$1,4),1)

# A build of HEAVY_PORTS ports or more takes several GB in Verilator, Yosys or
# the harness compile. Lint, elaboration and the harness builds of make test
# hold one of HEAVY_SLOTS slots for each such build, so that the targets of CI
# stay within the memory of the machine when they run side by side. The
# harness builds of those sets also compile on at most HEAVY_JOBS jobs.
HEAVY_PORTS ?= 48
HEAVY_SLOTS ?= 2
HEAVY_JOBS  ?= 2
HEAVY_DIR    = $(abspath $(BUILD_ROOT))/heavy
is_heavy     = $(shell [ $(call build_field,$1,1) -ge $(HEAVY_PORTS) ] && echo yes)
heavy        = $(if $(call is_heavy,$1),scripts/heavy.sh $(HEAVY_DIR) $(HEAVY_SLOTS))
heavy_jobs   = $(if $(call is_heavy,$1),$(shell echo $$(( $(COMPILE_JOBS) < $(HEAVY_JOBS) ? $(COMPILE_JOBS) : $(HEAVY_JOBS) ))),$(COMPILE_JOBS))
# Set names carry the plane count only where it is above one
plane_suffix = $(if $(filter-out 1,$1),_$1)
define_args  = $(1)LX_PORTS=$(call build_field,$2,1) \
               $(1)LX_CLASSES=$(call build_field,$2,2) \
               $(1)LX_SLOT_CYCLES=$(call build_field,$2,3) \
               $(1)LX_PLANES=$(call build_planes,$2)
# Top-level list lines are: name ports_classes_slotcycles[_planes] seed options
TOP_ENTRIES := $(if $(wildcard $(TOP_LIST)),$(shell awk '!/^[[:space:]]*(\#|$$)/ && NF >= 4 \
                 && $$2 ~ /^[0-9]+_[0-9]+_[0-9]+(_[124])?$$/ { print $$1 "@" $$2 }' $(TOP_LIST)))
TOP_BAD     := $(if $(wildcard $(TOP_LIST)),$(shell awk '!/^[[:space:]]*(\#|$$)/ && (NF < 4 \
                 || $$2 !~ /^[0-9]+_[0-9]+_[0-9]+(_[124])?$$/) { print NR }' $(TOP_LIST)))
TOP_SETS    := $(sort $(foreach entry,$(TOP_ENTRIES),$(word 2,$(subst @, ,$(entry)))))
top_set      = $(word 2,$(subst @, ,$(filter $1@%,$(TOP_ENTRIES))))

UNIT_NAMES := $(patsubst dv/unit/%/Makefile,%,$(wildcard dv/unit/*/Makefile))
ALL_TESTS  := $(addprefix unit/,$(UNIT_NAMES)) \
              $(foreach entry,$(TOP_ENTRIES),top/$(firstword $(subst @, ,$(entry))))

# make test and make test-one each keep their unit builds, harness builds and
# results under a run folder of their own, so that both can run at once on one
# BUILD_ROOT. make test-one takes a folder per test.
TEST_ROOT ?= $(BUILD_ROOT)/test
ONE_ROOT  ?= $(BUILD_ROOT)/test-one/$(subst /,-,$(TEST))
RUN_ROOT  ?= $(TEST_ROOT)
RESULTS    = $(RUN_ROOT)/results

DV_VARS = RTL_DIR=$(abspath $(RTL_DIR)) \
          LIST=$(abspath $(TOP_LIST)) \
          DV_BUILD=$(abspath $(RUN_ROOT)/dv) \
          RESULTS=$(abspath $(RUN_ROOT)/dv/results) \
          TB_BUILD=$(abspath $(RUN_ROOT)/tb) \
          JOBS=$(COMPILE_JOBS)
dv_set_vars = BUILD_DIR=$(abspath $(RUN_ROOT)/dv/$1) $(call define_args,,$1)

ORFS_VARS  = DESIGN_CONFIG=$(abspath syn/config.mk) RTL_DIR=$(abspath $(RTL_DIR))
SYNTH_VARS = $(ORFS_VARS) WORK_HOME=$(abspath $(BUILD_ROOT)/syn) LX_PORTS=$(SYNTH_PORTS) \
             LX_CLASSES=$(SYNTH_CLASSES) LX_SLOT_CYCLES=$(SYNTH_SLOT_CYCLES) \
             LX_PLANES=$(SYNTH_PLANES) LX_WIRE_ALLOWANCE=1
UNITS_SET         = $(SYNTH_PORTS)_$(SYNTH_CLASSES)_$(SYNTH_SLOT_CYCLES)$(call plane_suffix,$(SYNTH_PLANES))
UNITS_VARS        = $(ORFS_VARS) WORK_HOME=$(abspath $(BUILD_ROOT)/units) LX_PORTS=$(SYNTH_PORTS) \
                    LX_CLASSES=$(SYNTH_CLASSES) LX_SLOT_CYCLES=$(SYNTH_SLOT_CYCLES) \
                    LX_PLANES=$(SYNTH_PLANES) LX_WIRE_ALLOWANCE=1
UNITS_RESULTS     = $(abspath $(BUILD_ROOT)/units/results/asap7)
UNITS_TOP         = $(UNITS_RESULTS)/$(SYNTH_LINK_NAME)_$(UNITS_SET)/base
UNITS_REPORT_ROOT = $(abspath $(BUILD_ROOT)/units/reports/asap7)
UNITS_REPORTS     = $(UNITS_REPORT_ROOT)/$(SYNTH_LINK_NAME)_$(UNITS_SET)/base
UNITS_GLUE        = $(UNITS_RESULTS)/$(TOP)_glue_$(UNITS_SET)/base

# Key of a unit's netlists: the build set, the unit's own sources, the shared
# sources (package and wrappers) and every file of the flow that shapes them.
# A unit's own sources are its file and the files that carry its name as a
# prefix. The glue is keyed by lx_top.
RTL_SOURCES    := $(shell sed -e 's://.*$$::' $(RTL_F))
unit_sources    = $(filter $1.sv $1_%.sv,$(RTL_SOURCES))
SHARED_SOURCES  = $(filter-out $(foreach unit,$(LX_UNITS) $(TOP),$(call unit_sources,$(unit))), \
                    $(RTL_SOURCES))
FLOW_INPUTS     = syn/config.mk syn/constraints.sdc syn/synth_timing.tcl syn/timing_reports.tcl
key_sources     = $(addprefix $(RTL_DIR)/,$(SHARED_SOURCES) \
                    $(call unit_sources,$(if $(filter glue,$1),$(TOP),$1)))
synth_key       = $(shell { echo $1 $(UNITS_SET); cat $(call key_sources,$1) $(FLOW_INPUTS); } \
                    | sha256sum | cut -c1-16)

.PHONY: all lint lint-wrappers elab test formal-long test-results test-summary test-one \
        test-list check-flow synth synth-units synth-units-ten synth-glue pnr netlist-sim equiv \
        coverage formal mutants model clean FORCE

all: lint elab test

# ---- Lint --------------------------------------------------------------------
lint:
	@$(MAKE) --no-print-directory -j$(JOBS) \
	  $(foreach build,$(BUILDS),lint-verilator-$(build) lint-slang-$(build)) lint-wrappers
	@echo "lint: $(words $(BUILDS)) builds and the wrappers are clean"

lint-verilator-%: FORCE
	@mkdir -p $(LINT_DIR)/$*
	@if $(call heavy,$*) verilator --lint-only -Wall --quiet --top-module $(TOP) --Mdir $(LINT_DIR)/$*/obj \
	    $(call define_args,+define+,$*) $(LINT_WAIVERS) -F $(RTL_F) -F $(CHK_F) \
	    > $(LINT_DIR)/$*/verilator.log 2>&1; then \
	  echo "lint verilator $*: clean"; \
	else \
	  cat $(LINT_DIR)/$*/verilator.log; \
	  echo "lint verilator $*: FAILED"; \
	  exit 1; \
	fi

lint-slang-%: FORCE
	@mkdir -p $(LINT_DIR)/$*
	@if slang -q -Werror --top $(TOP) $(call define_args,-D,$*) -F $(RTL_F) -F $(CHK_F) \
	    > $(LINT_DIR)/$*/slang.log 2>&1; then \
	  echo "lint slang $*: clean"; \
	else \
	  cat $(LINT_DIR)/$*/slang.log; \
	  echo "lint slang $*: FAILED"; \
	  exit 1; \
	fi

# The macro branch of lx_ram_1r1w is compiled only here and in synthesis.
lint-wrappers:
	@mkdir -p $(LINT_DIR)/wrappers
	@log=$(LINT_DIR)/wrappers/lint.log; \
	: > $$log; \
	fail() { cat $$log; echo "lint wrappers: FAILED"; exit 1; }; \
	for shape in $(WRAPPER_SHAPES); do \
	  depth=$${shape%x*}; \
	  width=$${shape#*x}; \
	  for macro in "" LX_RAM_MACRO; do \
	    sources="$(RTL_DIR)/lx_ram_1r1w.sv $${macro:+$(RTL_DIR)/sim/fakeregfile_128x64.sv}"; \
	    verilator --lint-only -Wall --quiet --top-module lx_ram_1r1w -GDEPTH=$$depth -GWIDTH=$$width \
	      $${macro:++define+$$macro} $$sources >> $$log 2>&1 || fail; \
	    slang -q -Werror --top lx_ram_1r1w -G DEPTH=$$depth -G WIDTH=$$width \
	      $${macro:+-D $$macro} $$sources >> $$log 2>&1 || fail; \
	  done; \
	done; \
	for width in 1 5; do \
	  verilator --lint-only -Wall --quiet --top-module lx_sync -GWIDTH=$$width \
	    $(RTL_DIR)/lx_sync.sv >> $$log 2>&1 || fail; \
	  slang -q -Werror --top lx_sync -G WIDTH=$$width $(RTL_DIR)/lx_sync.sv >> $$log 2>&1 || fail; \
	done; \
	verilator --lint-only -Wall --quiet $(RTL_DIR)/lx_rst_sync.sv >> $$log 2>&1 || fail; \
	slang -q -Werror $(RTL_DIR)/lx_rst_sync.sv >> $$log 2>&1 || fail; \
	echo "lint wrappers: clean"

# ---- Elaboration -------------------------------------------------------------
# Builds outside ELAB_FLAT keep their hierarchy, which halves the memory that
# read_slang takes at 64 ports. Nested port loops run to 4,096 iterations at
# 64 ports, past the default unroll limit of read_slang. Yosys must not run
# abc with a long TMPDIR.
SLANG_UNROLL = --unroll-limit 262144

elab:
	@$(MAKE) --no-print-directory -j$(JOBS) $(addprefix elab-,$(ELAB_BUILDS))

elab-%: FORCE
	@mkdir -p $(ELAB_DIR)/$*
	@export TMPDIR=/tmp ELAB_TOP=$(TOP) ELAB_RTLIL=$(abspath $(ELAB_DIR)/$*/design.il) \
	  ELAB_PORTS=$(call build_field,$*,1) ELAB_CLASSES=$(call build_field,$*,2) \
	  ELAB_SLOT_CYCLES=$(call build_field,$*,3) ELAB_PLANES=$(call build_planes,$*); \
	export ELAB_SLANG_ARGS="--top $(TOP) $(SLANG_UNROLL) $(if $(filter $*,$(ELAB_FLAT)),,--keep-hierarchy) \
	  $(call define_args,-D,$*) -F $(RTL_F)"; \
	start=$$SECONDS; \
	if $(call heavy,$*) yosys -q -l $(ELAB_DIR)/$*/yosys.log -c scripts/elab.tcl > /dev/null 2>&1; then \
	  echo "elab $*: clean in $$((SECONDS - start)) s"; \
	else \
	  tail -n 60 $(ELAB_DIR)/$*/yosys.log; \
	  echo "elab $*: FAILED"; \
	  exit 1; \
	fi

# ---- Tests -------------------------------------------------------------------
# make test runs every unit testbench and the top-level list side by side. The
# parameter sets of the list are built in parallel first, so that the harness
# finds them up to date.
test:
	@rm -rf $(RESULTS)
	@mkdir -p $(RESULTS)
	@$(if $(TOP_BAD),echo "FAIL 0 1 $(TOP_LIST)" > $(RESULTS)/list.result; \
	  echo "test: $(TOP_LIST) lines $(TOP_BAD) do not follow the list format")
	@$(MAKE) --no-print-directory -j$(JOBS) test-results
	@$(MAKE) --no-print-directory test-summary

# Harness builds are named first and largest first, because make -j starts
# prerequisites in order and the 64-port builds are the longest steps.
TOP_SETS_BY_SIZE = $(shell printf '%s\n' $(TOP_SETS) | sort -t_ -k1,1nr -k2,2nr -k3,3nr)

test-results: $(addprefix $(RUN_ROOT)/sets/,$(addsuffix .status,$(TOP_SETS_BY_SIZE))) \
              $(addprefix $(RESULTS)/unit/,$(addsuffix .result,$(UNIT_NAMES))) \
              $(if $(TOP_ENTRIES),$(RESULTS)/top.result)

test-summary:
	@shopt -s globstar nullglob; \
	results=($(RESULTS)/**/*.result); \
	if [ $${#results[@]} -eq 0 ]; then \
	  echo "test: no unit tests and no top-level list found"; \
	  echo "0 passed, 0 failed"; \
	  exit 1; \
	fi; \
	for result in "$${results[@]}"; do \
	  read -r status passed failed log < $$result; \
	  if [ $$status != PASS ] && [ -f "$$log" ] && [ $(LOG_TAIL) -gt 0 ]; then \
	    echo "---- $${result#$(RESULTS)/} ($$status) ----"; \
	    tail -n $(LOG_TAIL) "$$log"; \
	  fi; \
	done; \
	awk '{ name = FILENAME; sub(/.*\/results\//, "", name); sub(/\.result$$/, "", name); \
	       printf "%-12s %-24s %4d passed %4d failed  %s\n", $$1, name, $$2, $$3, \
	         ($$1 == "PASS") ? "" : $$4; \
	       passed += $$2; failed += $$3 } \
	     END { printf "%d passed, %d failed\n", passed, failed; exit (failed > 0) }' \
	  "$${results[@]}"

test-list:
	@printf '%s\n' $(ALL_TESTS)

test-one:
	@$(if $(filter $(TEST),$(ALL_TESTS)),,echo "test-one: TEST must be one of: $(ALL_TESTS)"; exit 2)
	@rm -f $(ONE_ROOT)/results/$(TEST).result
	@$(MAKE) --no-print-directory RUN_ROOT=$(ONE_ROOT) $(ONE_ROOT)/results/$(TEST).result
	@read -r status passed failed log < $(ONE_ROOT)/results/$(TEST).result; \
	echo "$(TEST): $$status ($$log)"; \
	[ "$$status" = PASS ]

# A testbench may have a build target, so that a compile error is told apart
# from a failing test. Its last closing count is taken where it prints one,
# and otherwise its exit status counts as one test.
define count_result
count=$$(grep -E '^([A-Za-z]+: )?[0-9]+ passed, [0-9]+ failed' $$log | tail -n 1 || true); \
passed=$$(echo "$$count" | sed -nE 's/^([A-Za-z]+: )?([0-9]+) passed.*/\2/p'); \
failed=$$(echo "$$count" | sed -nE 's/.* ([0-9]+) failed.*/\1/p'); \
passed=$${passed:-0}; \
failed=$${failed:-0}; \
if [ $$status = PASS ] && [ $$failed -gt 0 ]; then status=FAIL; fi; \
if [ $$status = PASS ] && [ $$passed -eq 0 ]; then passed=1; fi; \
if [ $$status != PASS ] && [ $$failed -eq 0 ]; then failed=1; fi; \
echo "$$status $$passed $$failed $$log" > $@
endef

$(RESULTS)/unit/%.result: FORCE
	@mkdir -p $(@D) $(RUN_ROOT)/unit/$*
	@log=$(abspath $(RUN_ROOT)/unit/$*/test.log); \
	vars="BUILD_DIR=$(abspath $(RUN_ROOT)/unit/$*) RTL_DIR=$(abspath $(RTL_DIR)) JOBS=$(COMPILE_JOBS)"; \
	: > $$log; \
	status=PASS; \
	if grep -qE '^build[[:space:]]*:' dv/unit/$*/Makefile \
	    && ! $(MAKE) --no-print-directory -C dv/unit/$* build $$vars >> $$log 2>&1 < /dev/null; then \
	  status=BUILD-ERROR; \
	elif ! $(MAKE) --no-print-directory -C dv/unit/$* test $$vars >> $$log 2>&1 < /dev/null; then \
	  status=FAIL; \
	fi; \
	$(count_result)

$(RESULTS)/top.result: $(addprefix $(RUN_ROOT)/sets/,$(addsuffix .status,$(TOP_SETS)))
	@mkdir -p $(@D)
	@log=$(abspath $(RUN_ROOT)/top.log); \
	status=PASS; \
	$(MAKE) --no-print-directory -C dv test $(DV_VARS) > $$log 2>&1 < /dev/null || status=FAIL; \
	$(count_result)

$(RUN_ROOT)/sets/%.status: FORCE
	@mkdir -p $(@D) $(RUN_ROOT)/dv/$*
	@if $(call heavy,$*) $(MAKE) --no-print-directory -C dv build $(DV_VARS) $(call dv_set_vars,$*) \
	    JOBS=$(call heavy_jobs,$*) > $(RUN_ROOT)/dv/$*/build.log 2>&1 < /dev/null; then \
	  echo PASS > $@; \
	else \
	  echo BUILD-ERROR > $@; \
	fi

# One test of the list, as run by the mutant script. The WBA study is made
# first where the test reads it.
.SECONDEXPANSION:
$(RESULTS)/top/%.result: $(RUN_ROOT)/sets/$$(call top_set,$$*).status FORCE
	@mkdir -p $(@D)
	@set_dir=$(abspath $(RUN_ROOT)/dv/$(call top_set,$*)); \
	log=$$set_dir/results/$*.log; \
	if [ "$$(cat $<)" != PASS ]; then \
	  echo "BUILD-ERROR 0 1 $$set_dir/build.log" > $@; \
	  exit 0; \
	fi; \
	if awk -v name=$* '$$1 == name' $(TOP_LIST) | grep -q STUDY; then \
	  $(MAKE) --no-print-directory -C dv study $(DV_VARS) > $$set_dir/study.log 2>&1 < /dev/null; \
	fi; \
	if $(MAKE) --no-print-directory -C dv run TEST=$* $(DV_VARS) $(call dv_set_vars,$(call top_set,$*)) \
	    > $$set_dir/run-$*.log 2>&1 < /dev/null; then \
	  echo "PASS 1 0 $$log" > $@; \
	else \
	  echo "FAIL 0 1 $$log" > $@; \
	fi

# ---- Implementation (outside CI) ---------------------------------------------
# FLOW_HOME is the flow directory of the OpenROAD flow scripts. Its make is
# always run serially. The flow's rule for 1_2_yosys.v and 1_2_yosys.sdc lists
# both targets without grouping them, so under the jobserver of make -j it
# starts the whole Yosys run once for each target.
FLOW_MAKE = $(MAKE) -j1 -C $(FLOW_HOME)

check-flow:
	@test -n "$(FLOW_HOME)" && test -f "$(FLOW_HOME)/Makefile" \
	  || { echo "FLOW_HOME must name the OpenROAD flow directory"; exit 2; }

# Synthesis of the full design, then timing of its netlist before placement
synth: check-flow
	TMPDIR=/tmp $(FLOW_MAKE) $(SYNTH_VARS) synth-report < /dev/null
	$(FLOW_MAKE) $(SYNTH_VARS) run RUN_SCRIPT=$(abspath syn/synth_timing.tcl) \
	  RUN_LOG_NAME_STEM=1_3_timing < /dev/null

# Where a flat run does not fit, every unit is synthesized alone at the build
# named by SYNTH_PORTS, SYNTH_CLASSES, SYNTH_SLOT_CYCLES and SYNTH_PLANES, from the same
# config and SDC, then buffered and sized alone, and lx_top's own logic is
# synthesized with the units as black boxes. The netlists are then linked
# under lx_top and timed as one in OpenSTA, so that every path between units
# is timed with its real drivers and loads. Units are listed largest first for
# make -j2. syn/units_report.py then tabulates every unit and fails on a
# missing or unparsed report.
synth-units: $(addprefix size-unit-,$(SYNTH_UNIT_LIST)) synth-glue
	@mkdir -p $(UNITS_TOP)
	python3 syn/link_units.py $(UNITS_TOP)/1_2_yosys.v $(UNITS_GLUE)/1_2_yosys.v \
	  $(foreach unit,$(SYNTH_UNIT_LIST),$(UNITS_RESULTS)/$(unit)_$(UNITS_SET)/base/1_3_sized.v)
	cp syn/constraints.sdc $(UNITS_TOP)/1_synth.sdc
	$(FLOW_MAKE) $(UNITS_VARS) DESIGN_NAME=$(TOP) \
	  DESIGN_NICKNAME=$(SYNTH_LINK_NAME)_$(UNITS_SET) OPENROAD_EXE=sta run \
	  RUN_SCRIPT=$(abspath syn/link_timing.tcl) RUN_LOG_NAME_STEM=1_4_link_timing < /dev/null
	python3 syn/units_report.py $(UNITS_REPORTS) \
	  $(foreach unit,$(SYNTH_UNIT_LIST),$(unit)=$(UNITS_REPORT_ROOT)/$(unit)_$(UNITS_SET)/base) \
	  | tee $(UNITS_REPORTS)/units.txt

# The ten-cycle link at the ports and classes given
synth-units-ten:
	$(MAKE) --no-print-directory synth-units SYNTH_SLOT_CYCLES=10 \
	  SYNTH_UNIT_LIST="$(SYNTH_PATH_UNITS)" SYNTH_LINK_NAME=$(TOP)_path

synth-unit-%: check-flow
	TMPDIR=/tmp $(FLOW_MAKE) $(UNITS_VARS) DESIGN_NAME=$* synth < /dev/null

# One unit alone, buffered, sized, and timed with the port budgets of the SDC
timing-unit-%: synth-unit-%
	$(FLOW_MAKE) $(UNITS_VARS) DESIGN_NAME=$* run \
	  RUN_SCRIPT=$(abspath syn/synth_timing.tcl) RUN_LOG_NAME_STEM=1_3_timing < /dev/null

# A unit whose key matches the key stored with its sized netlist is reused.
# Otherwise its old results are cleaned first, because the flow's own file
# dependencies do not follow the config or the SDC. Either way the unit fails
# when its worst setup slack alone is negative.
size-unit-%: check-flow
	@key=$(call synth_key,$*); dir=$(UNITS_RESULTS)/$*_$(UNITS_SET)/base; \
	if [ -f $$dir/1_3_sized.v ] && [ "$$(cat $$dir/1_3_sized.key 2>/dev/null)" = "$$key" ]; then \
	  echo "size-unit-$*: reusing the netlists of key $$key"; \
	else \
	  $(FLOW_MAKE) $(UNITS_VARS) DESIGN_NAME=$* clean_synth < /dev/null; \
	  TMPDIR=/tmp $(FLOW_MAKE) $(UNITS_VARS) DESIGN_NAME=$* synth < /dev/null; \
	  $(FLOW_MAKE) $(UNITS_VARS) DESIGN_NAME=$* SYNTH_SIZE_ONLY=1 run \
	    RUN_SCRIPT=$(abspath syn/synth_timing.tcl) RUN_LOG_NAME_STEM=1_3_size < /dev/null; \
	  echo $$key > $$dir/1_3_sized.key; \
	fi
	python3 syn/units_report.py --alone $*=$(UNITS_REPORT_ROOT)/$*_$(UNITS_SET)/base

# lx_top's own logic is the reset synchronizer, whose output is the ideal
# reset net, so it is linked as synthesized. It is keyed like a unit.
synth-glue: check-flow
	@key=$(call synth_key,glue); dir=$(UNITS_GLUE); \
	if [ -f $$dir/1_2_yosys.v ] && [ "$$(cat $$dir/1_2_yosys.key 2>/dev/null)" = "$$key" ]; then \
	  echo "synth-glue: reusing the netlist of key $$key"; \
	else \
	  rm -f $$dir/1_2_yosys.key; \
	  TMPDIR=/tmp $(FLOW_MAKE) $(UNITS_VARS) DESIGN_NAME=$(TOP) SYNTH_HIERARCHICAL=0 \
	    DESIGN_NICKNAME=$(TOP)_glue_$(UNITS_SET) SYNTH_BLACKBOXES="$(LX_UNITS)" \
	    do-yosys-canonicalize do-yosys < /dev/null; \
	  echo $$key > $$dir/1_2_yosys.key; \
	fi

# Past 40,000 cells the design is placed and routed unit by unit at 16 ports,
# each unit (or sub-module of lx_voq) from the same config and SDC, and then
# the units of PNR_REDUCED_UNITS whole at their reduced build.
PNR_RUNS = $(foreach unit,$(PNR_UNITS),$(unit):$(PNR_PORTS):$(PNR_CLASSES)) \
           $(foreach unit,$(PNR_REDUCED_UNITS),$(unit):$(PNR_REDUCED_PORTS):$(PNR_REDUCED_CLASSES))

pnr: check-flow
	@failed=""; \
	for run in $(PNR_RUNS); do \
	  IFS=: read -r unit ports classes <<< "$$run"; \
	  name=$${unit}_$${ports}_$${classes}_$(PNR_SLOT_CYCLES)$(call plane_suffix,$(PNR_PLANES)); \
	  echo "pnr $$name"; \
	  if TMPDIR=/tmp $(FLOW_MAKE) $(ORFS_VARS) DESIGN_NAME=$$unit NUM_CORES=$(PNR_CORES) \
	      LX_PORTS=$$ports LX_CLASSES=$$classes LX_SLOT_CYCLES=$(PNR_SLOT_CYCLES) \
	      LX_PLANES=$(PNR_PLANES) \
	      WORK_HOME=$(abspath $(BUILD_ROOT)/pnr) finish < /dev/null \
	    && python3 scripts/pnr_check.py $(BUILD_ROOT)/pnr/logs/asap7/$$name/base; then \
	    echo "pnr $$name: clean"; \
	  else \
	    failed="$$failed $$name"; \
	  fi; \
	done; \
	if [ -n "$$failed" ]; then echo "pnr failed:$$failed"; exit 1; fi

# Reset from X in Icarus and top-level tests on the netlist of make synth, one
# in normal mode and, at SLOT_CYCLES of 12 or more, one in speedup mode. Both
# run at the netlist's set. Left empty, NETLIST_TEST and NETLIST_SPEEDUP_TEST
# are taken from the list among tests with unicast and multicast traffic.
NETLIST_SET          = $(SYNTH_PORTS)_$(SYNTH_CLASSES)_$(SYNTH_SLOT_CYCLES)$(call plane_suffix,$(SYNTH_PLANES))
NETLIST_DIR          = $(BUILD_ROOT)/syn/results/asap7/$(TOP)_$(NETLIST_SET)/base
NETLIST              = $(firstword $(wildcard $(NETLIST_DIR)/1_synth.v) $(NETLIST_DIR)/1_2_yosys.v)
NETLIST_TEST         ?=
NETLIST_SPEEDUP_TEST ?=

netlist-sim: check-flow
	@dv/gate/netlist_checks.sh $(NETLIST) $(NETLIST_SET) $(BUILD_ROOT)/netlist-sim/$(NETLIST_SET) \
	  "$(NETLIST_TEST)" $(COMPILE_JOBS) "$(NETLIST_SPEEDUP_TEST)"

# ---- Equivalence (outside CI) ------------------------------------------------
# make equiv EQUIV_REF=COMMIT proves each unit of EQUIV_UNITS unchanged between
# the RTL of COMMIT and the working tree, at the layout build and with the
# defines, slang options and macro black boxes of the flow. A unit that is not
# proved equivalent fails in the summary, whether a counterexample was found or
# not, so that every unit is reported.
# EQUIV_MAP may name a file of renamed wires, one "unit gold_name gate_name" a
# line, for renames that the _q suffix rule of scripts/equiv.tcl does not pair.
EQUIV_REF            ?=
EQUIV_UNITS          ?= $(PNR_UNITS)
EQUIV_PORTS          ?= $(PNR_PORTS)
EQUIV_CLASSES        ?= $(PNR_CLASSES)
EQUIV_SLOT_CYCLES    ?= $(PNR_SLOT_CYCLES)
EQUIV_PLANES         ?= $(PNR_PLANES)
EQUIV_MAP            ?=
EQUIV_SEQ            ?= 2
EQUIV_DEPTH          ?= 40
EQUIV_TIMEOUT        ?= 1800
EQUIV_SEARCH_TIMEOUT ?= 300
EQUIV_DIR            ?= $(BUILD_ROOT)/equiv
EQUIV_ABS             = $(abspath $(EQUIV_DIR))

# PNR_UNITS lists the smallest unit first, so make -j takes the list reversed.
reverse = $(if $1,$(call reverse,$(wordlist 2,$(words $1),$1)) $(firstword $1))

# A value of syn/config.mk at the equivalence build
equiv_flow_value = env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL $(MAKE) -s -f syn/config.mk \
                     LX_PORTS=$(EQUIV_PORTS) LX_CLASSES=$(EQUIV_CLASSES) \
                     LX_SLOT_CYCLES=$(EQUIV_SLOT_CYCLES) LX_PLANES=$(EQUIV_PLANES) \
                     --eval='equiv-value: ; @echo $$($1)' equiv-value

# The flow's synthesis script adds SYNTHESIS, the VCS compatibility mode and
# --ignore-assertions to the options of config.mk.
equiv:
	@$(if $(EQUIV_REF),,echo "equiv: EQUIV_REF must name the reference commit"; exit 2)
	@commit=$$(git rev-parse --verify --quiet '$(EQUIV_REF)^{commit}') \
	  || { echo "equiv: $(EQUIV_REF) is not a commit"; exit 2; }; \
	rm -rf $(EQUIV_DIR); \
	mkdir -p $(EQUIV_DIR)/gold; \
	git archive $$commit rtl | tar -x -C $(EQUIV_DIR)/gold; \
	echo "-D SYNTHESIS --compat=vcs --ignore-assertions $$($(call equiv_flow_value,VERILOG_DEFINES)) \
	  $$($(call equiv_flow_value,SYNTH_SLANG_ARGS))" > $(EQUIV_DIR)/slang_args; \
	basename -s .lib $$($(call equiv_flow_value,ADDITIONAL_LIBS)) > $(EQUIV_DIR)/macros; \
	echo "equiv: $(words $(EQUIV_UNITS)) units at $(EQUIV_PORTS)/$(EQUIV_CLASSES)/$(EQUIV_SLOT_CYCLES)/$(EQUIV_PLANES)" \
	  "against $$(git rev-parse --short $$commit)"
	@$(MAKE) --no-print-directory -j$(JOBS) $(addprefix equiv-unit-,$(call reverse,$(EQUIV_UNITS)))
	@failed=0; \
	for unit in $(EQUIV_UNITS); do \
	  read -r seconds status < $(EQUIV_DIR)/$$unit/summary; \
	  printf '%-12s %6s s  %s\n' $$unit $$seconds "$$status"; \
	  [ "$${status%%,*}" = equivalent ] || failed=$$((failed + 1)); \
	done; \
	echo "equiv: $$(( $(words $(EQUIV_UNITS)) - failed )) equivalent, $$failed not proved"; \
	[ $$failed -eq 0 ]

equiv-unit-%: FORCE
	@mkdir -p $(EQUIV_DIR)/$*
	@rm -f $(EQUIV_DIR)/$*/result $(EQUIV_DIR)/$*/summary
	@export TMPDIR=/tmp EQUIV_UNIT=$* EQUIV_WORK=$(EQUIV_ABS)/$* EQUIV_RESULT=$(EQUIV_ABS)/$*/result \
	  EQUIV_GOLD_RTL=$(EQUIV_ABS)/gold/rtl EQUIV_GATE_RTL=$(abspath $(RTL_DIR)) \
	  EQUIV_SLANG_ARGS="$$(cat $(EQUIV_DIR)/slang_args)" EQUIV_MACROS="$$(cat $(EQUIV_DIR)/macros)" \
	  EQUIV_MAP=$(if $(EQUIV_MAP),$(abspath $(EQUIV_MAP))) EQUIV_SEQ=$(EQUIV_SEQ) \
	  EQUIV_DEPTH=$(EQUIV_DEPTH) EQUIV_SEARCH_TIMEOUT=$(EQUIV_SEARCH_TIMEOUT); \
	start=$$SECONDS; \
	code=0; \
	timeout -k 10 $(EQUIV_TIMEOUT) yosys -q -l $(EQUIV_DIR)/$*/yosys.log -c scripts/equiv.tcl \
	  > /dev/null 2>&1 < /dev/null || code=$$?; \
	seconds=$$((SECONDS - start)); \
	if [ -s $(EQUIV_DIR)/$*/result ]; then \
	  status=$$(cat $(EQUIV_DIR)/$*/result); \
	elif [ $$code -eq 124 ]; then \
	  status="undecided, timed out after $(EQUIV_TIMEOUT) s"; \
	else \
	  status="undecided, Yosys stopped with code $$code (see $(EQUIV_DIR)/$*/yosys.log)"; \
	fi; \
	echo "$$seconds $$status" > $(EQUIV_DIR)/$*/summary; \
	echo "equiv $*: $$status in $$seconds s"

# ---- Mutants -----------------------------------------------------------------
# Every row of the mutant table is applied to its own copy of rtl/ and run
# against its test, one mutant per core, each compiling on one job.
MUTANT_DIR  ?= $(BUILD_ROOT)/mutants
MUTANT_JOBS ?= $(shell nproc)

mutants:
	@TMPDIR=/tmp python3 scripts/mutants.py --work $(MUTANT_DIR) run --jobs $(MUTANT_JOBS) \
	  --rtl $(RTL_DIR) < /dev/null

# ---- Coverage ----------------------------------------------------------------
# The harness is built with line, branch and cover-point coverage at two sets,
# because a 64-port build with coverage takes too long to make twice. The flags
# are those of the harness build plus coverage and -fno-split: Verilator splits
# an always_comb block that holds only loops away from its counter, which then
# counts the first evaluation alone. Only passing tests are merged.
COV_DIR          ?= $(BUILD_ROOT)/cov
COV_SETS         ?= 8_1_10 24_4_16
COV_COMPILE_JOBS ?= 2
COV_JOBS         ?= 4
COV_MINIMUM      ?= 90
COV_WAIVERS       = dv/coverage_waivers.txt
COV_COVERS        = $(RTL_DIR)/chk/lx_cover.sv
COV_FLAGS         = --cc --exe -O3 -fno-split --assert --x-assign unique --x-initial unique \
                    --output-split-cfuncs 2000 -Wno-fatal -Wno-lint -Wno-style --top-module lx_top \
                    --coverage-line --coverage-user +define+LX_COVERAGE
COV_TESTS         = $(foreach entry,$(TOP_ENTRIES),$(if $(filter $(COV_SETS),$(word 2,$(subst @, ,$(entry)))),$(entry)))
COV_ABS           = $(abspath $(COV_DIR))

coverage:
	@$(if $(TOP_BAD),echo "coverage: $(TOP_LIST) lines $(TOP_BAD) do not follow the list format"; exit 1)
	@$(if $(COV_TESTS),,echo "coverage: no test of $(TOP_LIST) runs at $(COV_SETS)"; exit 1)
	@rm -rf $(COV_DIR)/results $(COV_DIR)/data $(COV_DIR)/merged.dat
	@mkdir -p $(COV_DIR)/results $(COV_DIR)/data
	@$(MAKE) --no-print-directory -j$(words $(COV_SETS)) $(addprefix coverage-build-,$(COV_SETS))
	@printf '%s\n' $(subst @, ,$(COV_TESTS)) | xargs -n 2 -P $(COV_JOBS) sh -c \
	  'dv/tb/run_test.sh $(TOP_LIST) "$$0" $(COV_ABS)/"$$1"/lx_tb $(COV_ABS)/results \
	     +verilator+coverage+file+$(COV_ABS)/data/"$$0".dat'
	@results=$$(ls $(COV_DIR)/results/*.result 2> /dev/null | wc -l); \
	if [ $$results -ne $(words $(COV_TESTS)) ]; then \
	  echo "coverage: $$results results for $(words $(COV_TESTS)) tests"; \
	  exit 1; \
	fi; \
	data=""; \
	while read -r status name log; do \
	  if [ "$$status" != PASS ]; then \
	    echo "coverage: $$name failed and is not merged ($$log)"; \
	  elif [ -s $(COV_DIR)/data/$$name.dat ]; then \
	    data="$$data $(COV_DIR)/data/$$name.dat"; \
	  else \
	    echo "coverage: $$name passed but wrote no coverage"; \
	    exit 1; \
	  fi; \
	done < <(cat $(COV_DIR)/results/*.result); \
	if [ -z "$$data" ]; then echo "coverage: no test passed"; exit 1; fi; \
	verilator_coverage --write $(COV_DIR)/merged.dat $$data > $(COV_DIR)/merge.log 2>&1 \
	  || { cat $(COV_DIR)/merge.log; echo "coverage: merge FAILED"; exit 1; }
	@python3 scripts/coverage.py $(COV_DIR)/merged.dat --waivers $(COV_WAIVERS) \
	  --covers $(COV_COVERS) --minimum $(COV_MINIMUM) | tee $(COV_DIR)/report.txt

# The harness build does not follow its flags, so a change of them starts over.
coverage-build-%: FORCE
	@mkdir -p $(COV_DIR)/$*
	@echo "$(COV_FLAGS)" | cmp -s - $(COV_DIR)/$*/flags \
	  || { rm -rf $(COV_DIR)/$*/obj; echo "$(COV_FLAGS)" > $(COV_DIR)/$*/flags; }
	@start=$$SECONDS; \
	if $(MAKE) --no-print-directory -f dv/Makefile build $(call define_args,,$*) \
	    BUILD_DIR=$(COV_ABS)/$* RTL_DIR=$(abspath $(RTL_DIR)) JOBS=$(COV_COMPILE_JOBS) \
	    VERILATOR_FLAGS="$(COV_FLAGS)" > $(COV_DIR)/$*/build.log 2>&1 < /dev/null; then \
	  echo "coverage build $*: done in $$((SECONDS - start)) s"; \
	else \
	  tail -n 40 $(COV_DIR)/$*/build.log; \
	  echo "coverage build $*: FAILED"; \
	  exit 1; \
	fi

# ---- Formal ------------------------------------------------------------------
# Every SymbiYosys file under formal/ has a prove task and a cover task that
# shows the properties are not vacuous. The tasks run side by side, a prove
# task on two solver processes. A task that ends in anything but PASS, or runs
# past FORMAL_TIMEOUT seconds, fails. FORMAL_LONG names further tasks, as
# file.task, that run in make formal-long with FORMAL_LONG_TIMEOUT, outside CI.
# The base case of the eight-port lx_mcsel proof runs past 25 minutes on one
# core, so that task is one of them.
FORMAL_DIR          ?= $(BUILD_ROOT)/formal
FORMAL_TIMEOUT      ?= 600
FORMAL_LONG         ?= lx_mcsel.prove8
FORMAL_LONG_TIMEOUT ?= 3600
FORMAL_JOBS    ?= $(shell cores=$$(nproc); echo $$(( cores > 1 ? cores / 2 : 1 )))
FORMAL_FILES    = $(wildcard formal/*.sby)
FORMAL_NAMES    = $(basename $(notdir $(FORMAL_FILES)))
FORMAL_RESULTS  = $(patsubst %,$(FORMAL_DIR)/%.cover.result,$(FORMAL_NAMES)) \
                  $(patsubst %,$(FORMAL_DIR)/%.prove.result,$(FORMAL_NAMES))
FORMAL_LONG_RESULTS = $(patsubst %,$(FORMAL_DIR)/%.result,$(FORMAL_LONG))

formal:
	@$(if $(FORMAL_FILES),,echo "formal: no SymbiYosys files under formal/"; exit 2)
	@command -v sby > /dev/null || { echo "formal: sby is not on PATH"; exit 2; }
	@mkdir -p $(FORMAL_DIR)
	@rm -f $(FORMAL_RESULTS)
	@$(MAKE) --no-print-directory --output-sync=target -j$(FORMAL_JOBS) $(FORMAL_RESULTS)
	@passed=0; \
	failed=0; \
	for result in $(FORMAL_RESULTS); do \
	  if [ -f $$result ] && grep -q '^PASS' $$result; then \
	    passed=$$((passed + 1)); \
	  else \
	    failed=$$((failed + 1)); \
	  fi; \
	done; \
	echo "formal: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

formal-long:
	@mkdir -p $(FORMAL_DIR)
	@rm -f $(FORMAL_LONG_RESULTS)
	@$(MAKE) --no-print-directory --output-sync=target -j$(FORMAL_JOBS) \
	  FORMAL_TIMEOUT=$(FORMAL_LONG_TIMEOUT) $(FORMAL_LONG_RESULTS)
	@failed=0; \
	for result in $(FORMAL_LONG_RESULTS); do \
	  grep -q '^PASS' $$result 2> /dev/null || failed=$$((failed + 1)); \
	done; \
	echo "formal-long: $$(( $(words $(FORMAL_LONG_RESULTS)) - failed )) passed, $$failed failed"; \
	[ $$failed -eq 0 ]

# The stem is file.task. A result file holds the outcome and the seconds taken.
# sby is kept off the job slots of make, because it stalled there without
# starting its solvers.
$(FORMAL_DIR)/%.result: FORCE
	@export TMPDIR=/tmp; \
	name=$(basename $*); \
	task=$(subst .,,$(suffix $*)); \
	log=$(FORMAL_DIR)/$*.log; \
	start=$$SECONDS; \
	status=0; \
	(cd formal && env -u MAKEFLAGS -u MFLAGS timeout -k 10 $(FORMAL_TIMEOUT) \
	  sby -f -d $(abspath $(FORMAL_DIR))/$${name}_$$task $$name.sby $$task) \
	  > $$log 2>&1 < /dev/null || status=$$?; \
	seconds=$$((SECONDS - start)); \
	if [ $$status -eq 0 ] && grep -q 'DONE (PASS' $$log; then \
	  echo "PASS $$seconds" > $@; \
	  echo "formal $$name $$task: PASS in $$seconds s"; \
	else \
	  echo "FAILED $$seconds" > $@; \
	  tail -n 20 $$log; \
	  if [ $$status -eq 124 ]; then \
	    echo "formal $$name $$task: FAILED, timed out after $$seconds s"; \
	  else \
	    echo "formal $$name $$task: FAILED in $$seconds s"; \
	  fi; \
	fi

# ---- Protocol models (outside CI) --------------------------------------------
MODELS         = $(wildcard model/*.m)
MODEL_DIR      = $(BUILD_ROOT)/murphi
MODEL_THREADS ?= 2
MODEL_TIMEOUT ?= 1200

model:
	@$(if $(MODELS),,echo "model: no Murphi models under model/"; exit 2)
	@command -v rumur > /dev/null || { echo "model: rumur is not installed"; exit 2; }
	@mkdir -p $(MODEL_DIR)
	@failed=0; \
	for source in $(MODELS); do \
	  name=$$(basename $$source .m); \
	  out=$(MODEL_DIR)/$$name; \
	  rumur --quiet --threads $(MODEL_THREADS) --output $$out.c $$source; \
	  cc -O2 -mcx16 -pthread -o $$out $$out.c; \
	  if timeout $(MODEL_TIMEOUT) $$out > $$out.log 2>&1 && grep -q "No error found" $$out.log; then \
	    echo "model $$name: $$(grep -Eo '[0-9]+ states' $$out.log | tail -n 1), no error"; \
	  else \
	    tail -n 40 $$out.log; \
	    echo "model $$name: FAILED (error, deadlock or over $(MODEL_TIMEOUT) s), see $$out.log"; \
	    failed=1; \
	  fi; \
	done; \
	exit $$failed

clean:
	rm -rf $(BUILD_ROOT)

FORCE:
