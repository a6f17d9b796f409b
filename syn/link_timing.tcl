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
set reset_drivers [ideal_reset_net $reset_pins 20.0 $corner_name]

# ---- Reports -----------------------------------------------------------------
write_timing_reports $corner_name $path_count $report_file $summary_file $reset_pins

# ---- Broadcast nets ----------------------------------------------------------
# Before placement a net keeps its one driver however many pins it reaches,
# and the slot timebase and the configuration reach tens of thousands. The
# reports above keep those drivers as they are. A second set gives the driver
# of every net over 64 loads the delay of a buffer tree instead: 50 ps for the
# driver and 25 ps per fanout-of-four level, with a 40 ps slew at the loads.
set fanout_limit 64
set fanout_file  $::env(REPORTS_DIR)/link_fanout.rpt
set_max_fanout $fanout_limit [current_design]
report_check_types -max_fanout -violators > $fanout_file

# The reset net stays ideal
set reset_names {}
foreach pin $reset_drivers {
  lappend reset_names [get_full_name $pin]
}

set fanout_report [open $fanout_file]
set broadcast_count 0
foreach line [split [read $fanout_report] "\n"] {
  if {![regexp "^(\\S+/\\S+)\\s+$fanout_limit\\s+(\\d+)" $line match pin_name fanout]} {
    continue
  }
  set driver [get_pins -quiet $pin_name]
  if {[llength $driver] != 1 || $pin_name in $reset_names} {
    continue
  }
  set inputs [get_pins -quiet -of_objects [get_cells -of_objects $driver] -filter "direction == input"]
  if {[llength $inputs] == 0} {
    continue
  }
  set levels [expr {int(ceil(log($fanout) / log(4.0)))}]
  set_assigned_delay -cell -from $inputs -to $driver [expr {50.0 + 25.0 * $levels}]
  set_assigned_transition 40.0 $driver
  incr broadcast_count
}
close $fanout_report
puts "link timing: $broadcast_count drivers over $fanout_limit loads given a buffer tree"

set report_file  $::env(REPORTS_DIR)/link_timing_buffered.rpt
set summary_file $::env(REPORTS_DIR)/link_timing_buffered_paths.txt
write_timing_reports $corner_name $path_count $report_file $summary_file $reset_pins
