# =============================================================================
# rtl_names.mk : design file names for the unit testbench builds
# =============================================================================

# Verilator runs beside the design folder and names the design files relative
# to it, so that a copy of the folder elsewhere (a mutant) gives the same C++
# wherever its change leaves the design alone.
RTL_ABS   = $(abspath $(RTL_DIR))
rtl_names = $(patsubst $(RTL_ABS)/%,$(notdir $(RTL_ABS))/%,$(abspath $(1)))
