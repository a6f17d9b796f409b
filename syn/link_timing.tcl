# =============================================================================
# link_timing.tcl : setup timing of the units linked under lx_top
# =============================================================================

source [file join [file dirname [info script]] timing_reports.tcl]

# ---- Settings ----------------------------------------------------------------
# The units arrive buffered and sized by synth_timing.tcl, each in its own
# run, and are timed here in OpenSTA, whose netlist takes far less memory than
# OpenROAD's at this size. Wires carry no parasitics, as in synth_timing.tcl.
set corner_name  $::env(CORNER)
set path_count   20
set report_file  $::env(REPORTS_DIR)/link_timing.rpt
set summary_file $::env(REPORTS_DIR)/link_timing_paths.txt
set check_file   $::env(REPORTS_DIR)/link_checks.txt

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

# ---- Checks ------------------------------------------------------------------
# Units left out of the link stay black boxes, and paths to and from them are
# not timed. Every net over the SDC's fanout limit is listed, and only the
# ideal reset nets may be among them.
set checks [open $check_file w]
set black_boxes {}
foreach cell [get_cells *] {
  if {![get_property $cell is_hierarchical] && [get_property $cell liberty_cell] in {"" NULL}} {
    lappend black_boxes "[get_full_name $cell] ([get_property $cell ref_name])"
  }
}
puts $checks "black boxes: [llength $black_boxes]"
# The allowance is read back from the timer as the setup uncertainty of the
# worst path, so the report states what was applied, not what was asked for.
# The timer prints no uncertainty line when none is set, so a missing line
# counts as zero only where the SDC sets none. Otherwise the line is left out,
# and units_report.py fails.
with_output_to_variable worst_report {
  report_checks -path_delay max -group_path_count 1 -format full_clock
}
if {[regexp {(-?[0-9.]+)\s+-?[0-9.]+\s+clock uncertainty} $worst_report -> allowance]} {
  puts $checks [format "setup allowance: %.1f" [expr {abs($allowance)}]]
} elseif {[regexp {slack} $worst_report] && !$::before_placement} {
  puts $checks "setup allowance: 0.0"
}
foreach name [lsort $black_boxes] {
  puts $checks "black box: $name"
}

set reset_names {}
foreach pin $reset_drivers {
  lappend reset_names [get_full_name $pin]
}
report_check_types -max_fanout -violators > $::env(REPORTS_DIR)/link_fanout.rpt
set fanout_report [open $::env(REPORTS_DIR)/link_fanout.rpt]
set over_limit 0
foreach line [split [read $fanout_report] "\n"] {
  if {[regexp {^(\S+)\s+\d+\s+(\d+)\s+(?:-?\d+\s+)?\(VIOLATED\)} $line match pin_name fanout]} {
    set kind [expr {$pin_name in $reset_names || $pin_name eq "rst_n" ? "reset" : "data"}]
    puts $checks "over fanout limit: $kind $pin_name $fanout"
    if {$kind eq "data"} {
      incr over_limit
    }
  }
}
close $fanout_report
puts $checks "data nets over fanout limit: $over_limit"
close $checks

# ---- Reports -----------------------------------------------------------------
write_timing_reports $corner_name $path_count $report_file $summary_file $reset_pins
