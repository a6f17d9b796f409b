# =============================================================================
# config.mk : OpenROAD flow set-up for ASAP7
# =============================================================================

# ---- Design ------------------------------------------------------------------
# make synth takes lx_top at the build named by SYNTH_PORTS, SYNTH_CLASSES and
# SYNTH_SLOT_CYCLES (64_4_12 by default). make pnr sets DESIGN_NAME to each
# unit in turn and LX_PORTS to 16.
LX_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export PLATFORM         = asap7
export DESIGN_NAME     ?= lx_top
export LX_PORTS        ?= 64
export LX_CLASSES      ?= 4
export LX_SLOT_CYCLES  ?= 12
export LX_PLANES       ?= 1
export RTL_DIR         ?= $(LX_ROOT)/rtl
export DESIGN_NICKNAME ?= $(DESIGN_NAME)_$(LX_PORTS)_$(LX_CLASSES)_$(LX_SLOT_CYCLES)$(if $(filter-out 1,$(LX_PLANES)),_$(LX_PLANES))

export VERILOG_FILES = $(addprefix $(RTL_DIR)/,$(shell sed -e 's://.*$$::' $(RTL_DIR)/lx.f))
export SDC_FILE      = $(LX_ROOT)/syn/constraints.sdc

# make synth and make synth-units set this to 1 for the setup allowance of
# the SDC. Layout runs keep it at 0.
export LX_WIRE_ALLOWANCE ?= 0

# Synthesis and sizing runs take three threads each, because two of them run
# side by side. make pnr passes every core to its one layout at a time.
export NUM_CORES ?= 3

# ---- Synthesis ---------------------------------------------------------------
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export SYNTH_SLANG_ARGS   = --unroll-limit 262144
export VERILOG_DEFINES    = -D LX_PORTS=$(LX_PORTS) \
                            -D LX_CLASSES=$(LX_CLASSES) \
                            -D LX_SLOT_CYCLES=$(LX_SLOT_CYCLES) \
                            -D LX_PLANES=$(LX_PLANES) \
                            -D LX_RAM_MACRO

# Modules above the platform's minimum keep size (1,000 NAND2 equivalents)
# stay whole, so that the area report is given per unit. Smaller modules are
# flattened into their parent.
export SYNTH_HIERARCHICAL ?= 1

# The adder map is left empty on purpose, so that Yosys keeps its own adder
# mapping. Yosys's abc hangs where TMPDIR is long.
export ADDER_MAP_FILE :=
export TMPDIR          = /tmp

# ---- Macros ------------------------------------------------------------------
# lx_ram_1r1w maps every array over 1,024 bits to 128x64 ASAP7 register-file
# tiles. The PDK has no GDS for them, and its Verilog view is a one-port model
# that does not match the liberty pins, so simulation uses rtl/sim instead.
export ADDITIONAL_LEFS  = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS  = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export GDS_ALLOW_EMPTY  = fake.*
export MACRO_PLACE_HALO = 2 2

# ---- Corners -----------------------------------------------------------------
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ---- Floorplan and placement -------------------------------------------------
# Placement is not timing driven. The resizer repairs setup at CTS and after
# global routing, at both corners.
export CORE_UTILIZATION  ?= 55
export CORE_ASPECT_RATIO  = 1
export CORE_MARGIN        = 2
export PLACE_DENSITY     ?= 0.68
export GPL_TIMING_DRIVEN  = 0

# The register-file tile of lx_voq_bank is 33.6 um tall, more than the side of
# a square core at 55 %, so that bank is floorplanned at 40 %.
ifeq ($(DESIGN_NAME),lx_voq_bank)
  export CORE_UTILIZATION = 40
endif

# lx_ucm has more than 3,400 pins at 16 ports, and a square core at 55 %
# leaves too few pin positions on its edges at two tracks a pin, so it is
# floorplanned at 46 %.
ifeq ($(DESIGN_NAME),lx_ucm)
  export CORE_UTILIZATION = 46
endif

# The reset synchronizer of lx_top holds two flops, and a core sized by
# utilization would be narrower than one cell, so it is given a fixed core.
ifeq ($(DESIGN_NAME),lx_rst_sync)
  export CORE_UTILIZATION =
  export DIE_AREA         = 0 0 14 14
  export CORE_AREA        = 2 2 12 12
endif

# ---- Timing repair -----------------------------------------------------------
# Hold is repaired to 40 ps at every corner, because the fast-corner check of
# pnr_check.py asks for 30 ps (see the XOR note there) and routing moves short
# paths by a few picoseconds.
export HOLD_SLACK_MARGIN  = 40

# The deepest path of lx_merge (through the multicast placement and a gather
# over every output) kept 12 ps of setup after global routing, and detailed
# routing can take tens of picoseconds from such a path. Setup is therefore
# repaired to a margin of 100 ps in lx_merge, and in lx_ucm, whose current
# layout was made with it.
ifneq ($(filter $(DESIGN_NAME),lx_merge lx_ucm),)
  export SETUP_SLACK_MARGIN = 100
endif

# repair_design buffers to 20 % under the maximum slew and capacitance. The
# parasitics of the detailed routes run longer than those that global routing
# estimates: lx_merge had no slew violation after global routing (9 % to
# spare) and nine pins up to 6 % over the limit after detailed routing.
export SLEW_MARGIN        = 20
export CAP_MARGIN         = 20
export SKIP_LAST_GASP     = 1
