# =============================================================================
# Makefile : lx_crx unit testbench
# =============================================================================

ROOT      ?= $(abspath ../../..)
RTL_DIR   ?= $(ROOT)/rtl
BUILD_DIR ?= $(ROOT)/build/unit/lx_crx
BUILD     ?= $(BUILD_DIR)
# The 64-port build runs in make -C dv test-long
CONFIGS   ?= 8_4_12 24_1_10
JOBS      ?= 2

RTL := $(RTL_DIR)/lx_pkg.sv \
       $(RTL_DIR)/lx_stage_strobe.sv \
       $(RTL_DIR)/lx_crx_lane.sv \
       $(RTL_DIR)/lx_crx.sv \
       $(RTL_DIR)/chk/lx_crx_lane_chk.sv \
       $(RTL_DIR)/chk/lx_crx_chk.sv

TB := $(CURDIR)/tb_lx_crx.sv

include $(ROOT)/dv/unit/rtl_names.mk

.PHONY: test clean
.SECONDARY:

# ---- Build and run each parameter set ----------------------------------------
$(BUILD)/%/Vtb_lx_crx: $(RTL) $(TB)
	@mkdir -p $(BUILD)/$*
	$(eval P := $(word 1,$(subst _, ,$*)))
	$(eval C := $(word 2,$(subst _, ,$*)))
	$(eval S := $(word 3,$(subst _, ,$*)))
	(cd $(dir $(RTL_ABS)) && verilator --binary --timing --assert -j $(JOBS) -Wno-fatal -Wno-lint -Wno-style \
	  -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
	  -DLX_PORTS=$(P) -DLX_CLASSES=$(C) -DLX_SLOT_CYCLES=$(S) \
	  --top-module tb_lx_crx --Mdir $(abspath $(BUILD))/$* -o Vtb_lx_crx \
	  $(call rtl_names,$(RTL)) $(TB)) > $(abspath $(BUILD))/$*/build.log 2>&1 || (tail -20 $(BUILD)/$*/build.log; exit 1)

$(BUILD)/%/run.log: $(BUILD)/%/Vtb_lx_crx
	-cd $(BUILD)/$* && ./Vtb_lx_crx +verilator+seed+1 > run.log 2>&1
	@grep -q 'passed,' $@ || echo "FAIL $* did not finish" >> $@

# ---- Summary ----------------------------------------------------------------
test: $(foreach c,$(CONFIGS),$(BUILD)/$(c)/run.log)
	@for c in $(CONFIGS); do echo "== $$c"; grep -E '^(PASS|FAIL|MISMATCH)|Assertion|%Error' $(BUILD)/$$c/run.log; done
	@cat $^ | awk '/^PASS /{p++} /^FAIL /{f++} /Assertion failed/{f++} \
	  END {printf "%d passed, %d failed\n", p, f; exit (f > 0 || p == 0)}'

clean:
	rm -rf $(BUILD)
