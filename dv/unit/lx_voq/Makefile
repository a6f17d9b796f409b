# =============================================================================
# Makefile : lx_voq unit testbench
# =============================================================================

ROOT      ?= $(abspath ../../..)
RTL_DIR   ?= $(ROOT)/rtl
BUILD_DIR ?= $(ROOT)/build/unit/lx_voq
JOBS      ?= 2
SEED      ?= 1

# PORTS CLASSES SLOT_CYCLES
CONFIGS ?= 8_4_10 8_1_10 25_3_13 8_4_12

SOURCES := $(RTL_DIR)/lx_pkg.sv \
           $(RTL_DIR)/lx_ram_1r1w.sv \
           $(RTL_DIR)/lx_stage_strobe.sv \
           $(RTL_DIR)/lx_voq_hist.sv \
           $(RTL_DIR)/lx_voq_bank.sv \
           $(RTL_DIR)/lx_voq.sv \
           $(RTL_DIR)/chk/lx_voq_chk.sv \
           $(RTL_DIR)/chk/lx_chk_timebase.sv \
           $(RTL_DIR)/chk/lx_voq_bank_chk.sv \
           $(ROOT)/dv/unit/lx_voq/tb_lx_voq.sv

include $(ROOT)/dv/unit/rtl_names.mk

VERILATOR_FLAGS := --binary --timing --assert -j $(JOBS) -Wno-fatal -Wno-lint -Wno-style \
                   --top-module tb_lx_voq

word_at = $(word $(2),$(subst _, ,$(1)))

.PHONY: test clean

test: $(foreach config,$(CONFIGS),$(BUILD_DIR)/$(config)/result.txt)
	@cat $^ | awk '/passed,/ {pass += $$1; fail += $$3} END {printf "%d passed, %d failed\n", pass, fail; exit (fail > 0 || NR == 0)}'

$(BUILD_DIR)/%/result.txt: $(SOURCES)
	@mkdir -p $(BUILD_DIR)/$*
	(cd $(dir $(RTL_ABS)) && verilator $(VERILATOR_FLAGS) -Mdir $(abspath $(BUILD_DIR))/$* \
	    -DLX_PORTS=$(call word_at,$*,1) -DLX_CLASSES=$(call word_at,$*,2) \
	    -DLX_SLOT_CYCLES=$(call word_at,$*,3) $(call rtl_names,$(SOURCES))) > $(abspath $(BUILD_DIR))/$*/build.log 2>&1 \
	    || (echo "0 passed, 1 failed (build $*)" > $@; tail -20 $(BUILD_DIR)/$*/build.log; exit 0)
	@if [ -x $(BUILD_DIR)/$*/Vtb_lx_voq ]; then \
	    $(BUILD_DIR)/$*/Vtb_lx_voq +verilator+seed+$(SEED) +verilator+rand+reset+2 \
	        > $(BUILD_DIR)/$*/run.log 2>&1; \
	    if grep -q "passed," $(BUILD_DIR)/$*/run.log; then \
	        grep "passed," $(BUILD_DIR)/$*/run.log > $@; \
	    else \
	        echo "0 passed, 1 failed (run $*)" > $@; \
	    fi; \
	    grep -h "lx_voq PORTS\|ERROR\|Assertion" $(BUILD_DIR)/$*/run.log | head -20; \
	fi

clean:
	rm -rf $(BUILD_DIR)
