# =============================================================================
# sv_testbench.mk : build and run rules for SystemVerilog unit testbenches
# =============================================================================

# The including Makefile sets ROOT, RTL_DIR, BUILD_DIR, JOBS, SEED, UNIT,
# CONFIGS and SOURCES. The testbench top must be named tb_$(UNIT).
include $(ROOT)/dv/unit/rtl_names.mk

TESTBENCH := tb_$(UNIT)

VERILATOR_FLAGS := --binary --timing --assert -j $(JOBS) -Wno-fatal -Wno-lint -Wno-style \
                   --top-module $(TESTBENCH)

word_at = $(word $(2),$(subst _, ,$(1)))

.PHONY: test clean

test: $(foreach config,$(CONFIGS),$(BUILD_DIR)/$(config)/result.txt)
	@cat $^ | awk '/passed,/ {pass += $$1; fail += $$3} END {printf "%d passed, %d failed\n", pass, fail; exit (fail > 0 || NR == 0)}'

$(BUILD_DIR)/%/result.txt: $(SOURCES)
	@mkdir -p $(BUILD_DIR)/$*
	(cd $(dir $(RTL_ABS)) && verilator $(VERILATOR_FLAGS) -Mdir $(abspath $(BUILD_DIR))/$* \
	    -DLX_PORTS=$(call word_at,$*,1) -DLX_CLASSES=$(call word_at,$*,2) \
	    -DLX_SLOT_CYCLES=$(call word_at,$*,3) -DLX_PLANES=$(or $(call word_at,$*,4),1) \
	    $(call rtl_names,$(SOURCES))) > $(abspath $(BUILD_DIR))/$*/build.log 2>&1 \
	    || (echo "0 passed, 1 failed (build $*)" > $@; tail -20 $(BUILD_DIR)/$*/build.log; exit 0)
	@if [ -x $(BUILD_DIR)/$*/V$(TESTBENCH) ]; then \
	    $(BUILD_DIR)/$*/V$(TESTBENCH) +verilator+seed+$(SEED) +verilator+rand+reset+2 \
	        > $(BUILD_DIR)/$*/run.log 2>&1; \
	    if grep -q "passed," $(BUILD_DIR)/$*/run.log; then \
	        grep "passed," $(BUILD_DIR)/$*/run.log > $@; \
	    else \
	        echo "0 passed, 1 failed (run $*)" > $@; \
	    fi; \
	    grep -h "$(UNIT) PORTS\|ERROR\|Assertion" $(BUILD_DIR)/$*/run.log | head -20; \
	fi

clean:
	rm -rf $(BUILD_DIR)
