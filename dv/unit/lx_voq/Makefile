# =============================================================================
# Makefile : lx_voq unit testbench
# =============================================================================

ROOT      ?= $(abspath ../../..)
RTL_DIR   ?= $(ROOT)/rtl
BUILD_DIR ?= $(ROOT)/build/unit/lx_voq
JOBS      ?= 2
SEED      ?= 1
UNIT      := lx_voq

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

include $(ROOT)/dv/unit/sv_testbench.mk
