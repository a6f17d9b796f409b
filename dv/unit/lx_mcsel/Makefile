# =============================================================================
# Makefile : lx_mcsel unit testbench
# =============================================================================

SHELL       := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c

ROOT      ?= $(abspath ../../..)
RTL_DIR   ?= $(ROOT)/rtl
BUILD_DIR ?= $(ROOT)/build/mcsel
JOBS      ?= 2
SEEDS     ?= 1 2 3
SLOTS     ?= 2000

# ---- Builds ------------------------------------------------------------------
# Each build is named ports_classes_slotcycles. The 64-port build runs in
# make -C dv test-long. Builds of 12 cycles and more have speedup mode.
CONFIGS ?= 8_1_10 16_1_12 24_2_16

# Builds listed here leave out the bound checker, for quick local runs. The
# default keeps it in every build, although at 64 ports it lengthens the
# build from about three minutes to five.
NO_CHECKER ?=

# The lx_mcsel files are taken from the design file list, in its order
DESIGN  := $(addprefix $(RTL_DIR)/,lx_pkg.sv lx_mc_popcount.sv lx_stage_strobe.sv \
             $(filter lx_mcsel%,$(shell sed -e 's://.*::' $(RTL_DIR)/lx.f)))
CHECKER := $(RTL_DIR)/chk/lx_chk_timebase.sv $(RTL_DIR)/chk/lx_mcsel_chk.sv
BENCH   := $(ROOT)/dv/unit/lx_mcsel/tb_lx_mcsel.cpp
HEADERS := $(wildcard $(ROOT)/dv/unit/*.h)

include $(ROOT)/dv/unit/rtl_names.mk

# At 64 ports the generated C++ is large, so it is split finely and
# compiled at -O1.
VERILATOR_FLAGS := --cc --exe --build --assert -j $(JOBS) -Wno-fatal -Wno-lint -Wno-style \
                   --output-split 20000 --output-split-cfuncs 2000 --top-module lx_mcsel

field   = $(word $(2),$(subst _, ,$(1)))
defines = -DLX_PORTS=$(call field,$(1),1) -DLX_CLASSES=$(call field,$(1),2) \
          -DLX_SLOT_CYCLES=$(call field,$(1),3)
sources = $(DESIGN) $(if $(filter $(1),$(NO_CHECKER)),,$(CHECKER))

.PHONY: build test clean
.SECONDARY:

build: $(foreach config,$(CONFIGS),$(BUILD_DIR)/$(config)/Vlx_mcsel)

test: $(foreach config,$(CONFIGS),$(BUILD_DIR)/$(config)/run.log)
	@for config in $(CONFIGS); do \
	  echo "== $$config"; \
	  grep -hE '^(PASS|FAIL|ERROR)|Assertion|%Error' $(BUILD_DIR)/$$config/run.log | head -n 40 || true; \
	done
	@for config in $(CONFIGS); do \
	  grep -hE '^[0-9]+ passed, [0-9]+ failed' $(BUILD_DIR)/$$config/run.log \
	    || echo "0 passed, 1 failed"; \
	done | awk '{ passed += $$1; failed += $$3 } \
	  END { printf "%d passed, %d failed\n", passed, failed; exit (failed > 0 || passed == 0) }'

# ---- Build and run each configuration ---------------------------------------
$(BUILD_DIR)/%/Vlx_mcsel: $(DESIGN) $(CHECKER) $(BENCH) $(HEADERS)
	@mkdir -p $(BUILD_DIR)/$*
	@start=$$SECONDS; \
	if (cd $(dir $(RTL_ABS)) && verilator $(VERILATOR_FLAGS) -Mdir $(abspath $(BUILD_DIR))/$* $(call defines,$*) \
	    -CFLAGS "-O1 $(call defines,$*)" $(call rtl_names,$(call sources,$*)) $(BENCH)) \
	    > $(abspath $(BUILD_DIR))/$*/build.log 2>&1; then \
	  echo "build $*: $$((SECONDS - start)) s$(if $(filter $*,$(NO_CHECKER)), without the checker)"; \
	else \
	  tail -n 30 $(BUILD_DIR)/$*/build.log; \
	  echo "build $*: FAILED"; \
	  exit 1; \
	fi

# Each seed runs on its own. A run that crashes or stops early leaves no
# closing count, which is then counted as a failure.
$(BUILD_DIR)/%/run.log: $(BUILD_DIR)/%/Vlx_mcsel FORCE
	@: > $@; \
	for seed in $(SEEDS); do \
	  log=$(BUILD_DIR)/$*/run_$$seed.log; \
	  $(BUILD_DIR)/$*/Vlx_mcsel +seed=$$seed +slots=$(SLOTS) > $$log 2>&1 || true; \
	  cat $$log >> $@; \
	  grep -qE '^[0-9]+ passed, [0-9]+ failed' $$log || echo "0 passed, 1 failed" >> $@; \
	done

clean:
	rm -rf $(BUILD_DIR)

.PHONY: FORCE
FORCE:
