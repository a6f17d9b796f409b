# =============================================================================
# link_timing.tcl : setup timing of the units linked under lx_top
# =============================================================================

source [file join [file dirname [info script]] timing_reports.tcl]

# ---- Settings ----------------------------------------------------------------
# The units arrive sized by synth_timing.tcl, each in its own run, and are
# timed here in OpenSTA, whose netlist takes far less memory than OpenROAD's
# at this size. Wires carry no parasitics, as in synth_timing.tcl.
set corner_name  $::env(CORNER)
set path_count   20
set report_file  $::env(REPORTS_DIR)/link_timing.rpt
set summary_file $::env(REPORTS_DIR)/link_timing_paths.txt

# ---- Design ------------------------------------------------------------------
# Only the slow corner is read, because a second corner doubles the memory of
# the timing graph at this size.
define_corners $corner_name
foreach lib_file $::env([string toupper $corner_name]_LIB_FILES) {
  read_liberty -corner $corner_name $lib_file
}
read_verilog $::env(RESULTS_DIR)/1_2_yosys.v
link_design $::env(DESIGN_NAME)
read_sdc $::env(RESULTS_DIR)/1_synth.sdc

set reset_pins [all_registers -async_pins]
ideal_reset_net $reset_pins 20.0 $corner_name

# ---- Reports -----------------------------------------------------------------
write_timing_reports $corner_name $path_count $report_file $summary_file $reset_pins
