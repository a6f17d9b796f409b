# =============================================================================
# Makefile : lx_ctx_port unit testbench
# =============================================================================

ROOT      ?= $(abspath ../../..)
RTL_DIR   ?= $(ROOT)/rtl
BUILD_DIR ?= $(ROOT)/build/unit/lx_ctx_port
JOBS      ?= 2
SEED      ?= 1
UNIT      := lx_ctx_port

# PORTS CLASSES SLOT_CYCLES
CONFIGS ?= 8_1_10 13_2_16

SOURCES := $(RTL_DIR)/lx_pkg.sv \
           $(RTL_DIR)/lx_ctx_port.sv \
           $(RTL_DIR)/lx_csr_counter.sv \
           $(RTL_DIR)/lx_csr_plane.sv \
           $(RTL_DIR)/lx_csr.sv \
           $(RTL_DIR)/chk/lx_ctx_port_chk.sv \
           $(RTL_DIR)/chk/lx_csr_chk.sv \
           $(ROOT)/dv/unit/lx_ctx_port/tb_lx_ctx_port.sv

include $(ROOT)/dv/unit/sv_testbench.mk
