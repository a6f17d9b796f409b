# =============================================================================
# Makefile : lx_ucm unit testbench
# =============================================================================

ROOT      ?= $(abspath ../../..)
RTL_DIR   ?= $(ROOT)/rtl
BUILD_DIR ?= $(ROOT)/build/unit/lx_ucm
JOBS      ?= 2
SEED      ?= 1
SLOTS     ?= 2000

# PORTS CLASSES SLOT_CYCLES [PLANES], with the 64-port build in make -C dv test-long
CONFIGS ?= 8_1_10 8_4_16 16_4_12 24_1_13 24_4_11 8_1_10_2 16_4_12_2 24_4_16_4

SOURCES := $(RTL_DIR)/lx_pkg.sv \
	       $(RTL_DIR)/lx_stage_strobe.sv \
	       $(RTL_DIR)/lx_ucm_ppe.sv \
	       $(RTL_DIR)/lx_ucm_arbiter.sv \
	       $(RTL_DIR)/lx_ucm.sv \
	       $(RTL_DIR)/chk/lx_chk_timebase.sv \
	       $(RTL_DIR)/chk/lx_ucm_chk.sv

BENCH   := $(ROOT)/dv/unit/lx_ucm/tb_lx_ucm.cpp
HEADERS := $(wildcard $(ROOT)/dv/unit/*.h)

include $(ROOT)/dv/unit/rtl_names.mk

# Verilator's dataflow peephole pass and an optimizing C++ compile take
# minutes on the 64-port arbiters and gain little run time, so both are reduced.
VERILATOR_FLAGS := --cc --exe --build --assert -j $(JOBS) -Wno-fatal -Wno-lint -Wno-style \
	               -fno-dfg-peephole -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0" \
	               --top-module lx_ucm

word_at = $(word $(2),$(subst _, ,$(1)))
defines = -DLX_PORTS=$(call word_at,$(1),1) -DLX_CLASSES=$(call word_at,$(1),2) \
	      -DLX_SLOT_CYCLES=$(call word_at,$(1),3) -DLX_PLANES=$(or $(call word_at,$(1),4),1)

.PHONY: test clean

test: $(foreach config,$(CONFIGS),$(BUILD_DIR)/$(config)/result.txt)
	@cat $^ | awk '/passed,/ {pass += $$1; fail += $$3} END {printf "%d passed, %d failed\n", pass, fail; exit (fail > 0 || NR == 0)}'

$(BUILD_DIR)/%/result.txt: $(SOURCES) $(BENCH) $(HEADERS)
	@mkdir -p $(BUILD_DIR)/$*
	(cd $(dir $(RTL_ABS)) && verilator $(VERILATOR_FLAGS) -Mdir $(abspath $(BUILD_DIR))/$* $(call defines,$*) \
	    -CFLAGS "$(call defines,$*)" $(call rtl_names,$(SOURCES)) $(BENCH)) > $(abspath $(BUILD_DIR))/$*/build.log 2>&1 \
	    || (echo "0 passed, 1 failed (build $*)" > $@; tail -20 $(BUILD_DIR)/$*/build.log; exit 0)
	@if [ -x $(BUILD_DIR)/$*/Vlx_ucm ]; then \
	    $(BUILD_DIR)/$*/Vlx_ucm +seed=$(SEED) +slots=$(SLOTS) > $(BUILD_DIR)/$*/run.log 2>&1; \
	    if grep -q "passed," $(BUILD_DIR)/$*/run.log; then \
	        grep "passed," $(BUILD_DIR)/$*/run.log > $@; \
	    else \
	        echo "0 passed, 1 failed (run $*)" > $@; \
	    fi; \
	    grep -h "lx_ucm PORTS\|ERROR\|Assertion" $(BUILD_DIR)/$*/run.log | head -20; \
	fi

clean:
	rm -rf $(BUILD_DIR)
