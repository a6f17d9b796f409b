# =============================================================================
# synth_timing.tcl : setup timing of the netlist before placement
# =============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_2_yosys.v 1_synth.sdc

# ---- Settings ----------------------------------------------------------------
# Wires carry no parasitics before placement, so only cell delays are timed.
set corner_name  $::env(CORNER)
set path_count   20
set unit_paths   20000
set report_file  $::env(REPORTS_DIR)/synth_timing.rpt
set summary_file $::env(REPORTS_DIR)/synth_timing_paths.txt

# ---- Reset net ---------------------------------------------------------------
# The reset is one unbuffered net to every flop until placement builds its
# tree, so its source is made ideal here (no delay, a 20 ps slew). A unit
# alone takes the reset at its rst_n port, which the SDC leaves undriven, and
# lx_top at its synchronizer. The recovery slack is then what the placed
# reset tree may take.
set ideal_slew 20.0
set reset_pins [all_registers -async_pins]

# get_fanin crashes on an empty pin list, so a design without flops skips it
set reset_drivers {}
if {[llength $reset_pins] > 0} {
  set reset_drivers [get_pins -quiet [get_fanin -to $reset_pins -flat] -filter "direction == output"]
}
# With several corners every assignment names its scene
set scene_args {{}}
if {[info exists ::env(CORNERS)] && [llength $::env(CORNERS)] > 1} {
  set scene_args {}
  foreach scene $::env(CORNERS) {
    lappend scene_args [list -scene $scene]
  }
}

# The synchronizer's own clock-to-output delay stays, because removal is
# timed from it
set reset_cells [get_cells -quiet -of_objects $reset_drivers -filter "ref_name !~ DFF*"]
foreach cell $reset_cells {
  set cell_inputs  [get_pins -quiet -of_objects $cell -filter "direction == input"]
  set cell_outputs [get_pins -quiet -of_objects $cell -filter "direction == output"]
  if {[llength $cell_inputs] > 0 && [llength $cell_outputs] > 0} {
    foreach scene $scene_args {
      set_assigned_delay -cell {*}$scene -from $cell_inputs -to $cell_outputs 0.0
      set_assigned_transition {*}$scene $ideal_slew $cell_outputs
    }
  }
}

# ---- Sizing ------------------------------------------------------------------
# Nets that cross kept modules leave synthesis with their drivers unsized, so
# one small inverter can drive hundreds of pins. Gates are sized for slew and
# capacitance first, as placement would. Without placement no buffers are
# added, so a high-fanout net stays slower than it will be once placed.
repair_design

# ---- Path groups -------------------------------------------------------------
# Port paths depend on the port budgets, so internal paths get a group of
# their own. The register-file macros count as registers.
set macro_cells   [get_cells -quiet -hierarchical -filter "ref_name =~ fake*"]
set macro_inputs  [get_pins -quiet -of_objects $macro_cells -filter "direction == input"]
set path_starts   [concat [all_registers -edge_triggered] $macro_cells]
set path_ends     [concat [all_registers -edge_triggered -data_pins] $macro_inputs]

set has_internal [expr {[llength $path_starts] > 0 && [llength $path_ends] > 0}]
if {$has_internal} {
  group_path -name internal -from $path_starts -to $path_ends
}
group_path -name ports -from [all_inputs] -to [all_outputs]
if {[llength $reset_pins] > 0} {
  group_path -name reset -to $reset_pins
}

# ---- Helpers -----------------------------------------------------------------
proc path_line {rank path} {
  set slack [get_property $path slack]
  set start [get_full_name [get_property $path startpoint]]
  set end   [get_full_name [get_property $path endpoint]]
  return [format "%-5d %9.1f  %-70s %s" $rank $slack $start $end]
}

proc worst_paths {corner_name count args} {
  return [find_timing_paths -path_delay max -corner $corner_name -group_path_count $count \
    -endpoint_path_count 1 -sort_by_slack {*}$args]
}

proc unit_of {pin_name} {
  if {[regexp {^(u_[A-Za-z0-9_]+)[./]} $pin_name match unit]} {
    return $unit
  }
  return top
}

# ---- Full reports ------------------------------------------------------------
check_setup -verbose > $report_file
report_checks -path_delay max -corner $corner_name -group_path_count $path_count \
  -endpoint_path_count 1 -fields {fanout cap slew} -digits 1 >> $report_file
if {$has_internal} {
  report_checks -path_delay max -corner $corner_name -path_group internal \
    -group_path_count $path_count -endpoint_path_count 1 -fields {fanout cap slew} \
    -digits 1 >> $report_file
}
report_tns -digits 1 >> $report_file
report_wns -digits 1 >> $report_file

# ---- Summary -----------------------------------------------------------------
set summary [open $summary_file w]
set header [format "%-5s %9s  %-70s %s" rank slack_ps startpoint endpoint]

# Every group reports its own worst paths, so they are merged by slack
set merged {}
foreach path [worst_paths $corner_name $path_count] {
  lappend merged [list [get_property $path slack] $path]
}
puts $summary "worst paths, every group"
puts $summary $header
set rank 1
foreach entry [lrange [lsort -real -index 0 $merged] 0 [expr {$path_count - 1}]] {
  puts $summary [path_line $rank [lindex $entry 1]]
  incr rank
}

set internal_paths {}
if {$has_internal} {
  set internal_paths [worst_paths $corner_name $unit_paths -path_group internal]
}
puts $summary "\nworst paths, register to register"
puts $summary $header
set rank 1
foreach path [lrange $internal_paths 0 [expr {$path_count - 1}]] {
  puts $summary [path_line $rank $path]
  incr rank
}

# Worst endpoint of each unit
array set unit_slack {}
array set unit_line {}
foreach path $internal_paths {
  set end  [get_full_name [get_property $path endpoint]]
  set unit [unit_of $end]
  if {![info exists unit_slack($unit)]} {
    set unit_slack($unit) [get_property $path slack]
    set unit_line($unit) [string range [path_line 0 $path] 6 end]
  }
}
puts $summary "\nworst register-to-register endpoint per unit"
foreach unit [lsort [array names unit_slack]] {
  puts $summary [format "%-8s %s" $unit $unit_line($unit)]
}

# Recovery and removal at the asynchronous pins
puts $summary "\nreset recovery and removal, ideal reset net"
if {[llength $reset_pins] == 0} {
  puts $summary "no asynchronous pins"
} else {
  foreach delay_type {max min} check {recovery removal} {
    set paths [find_timing_paths -path_delay $delay_type -corner $corner_name \
      -to $reset_pins -group_path_count 1 -endpoint_path_count 1]
    if {[llength $paths] == 0} {
      puts $summary [format "%-8s %s" $check "no timed path"]
    } else {
      puts $summary [format "%-8s %s" $check [string range [path_line 0 [lindex $paths 0]] 6 end]]
    }
  }
}

# Failing endpoints
set failing [worst_paths $corner_name 1000000 -slack_max 0.0]
puts $summary "\nfailing endpoints: [llength $failing]"
close $summary

puts "synth timing: [llength $failing] failing endpoints, see $summary_file"
