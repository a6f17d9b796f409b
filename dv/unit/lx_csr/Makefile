# =============================================================================
# Makefile : lx_csr unit testbench
# =============================================================================

ROOT      ?= $(abspath ../../..)
RTL_DIR   ?= $(ROOT)/rtl
BUILD_DIR ?= $(ROOT)/build/unit/lx_csr
JOBS      ?= 2
SEED      ?= 1
UNIT      := lx_csr

# PORTS CLASSES SLOT_CYCLES PLANES
CONFIGS ?= 16_4_12 8_1_10_2 48_2_12_4

SOURCES := $(RTL_DIR)/lx_pkg.sv \
           $(RTL_DIR)/lx_csr_counter.sv \
           $(RTL_DIR)/lx_csr_plane.sv \
           $(RTL_DIR)/lx_csr.sv \
           $(RTL_DIR)/chk/lx_csr_chk.sv \
           $(ROOT)/dv/unit/lx_csr/tb_lx_csr.sv

include $(ROOT)/dv/unit/sv_testbench.mk
