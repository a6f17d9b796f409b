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

# Port paths depend on the port budgets, so internal paths get a group of
# their own.
set register_pins [all_registers -edge_triggered]
group_path -name internal -from $register_pins -to $register_pins
group_path -name ports -from [all_inputs] -to [all_outputs]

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
report_checks -path_delay max -corner $corner_name -path_group internal \
  -group_path_count $path_count -endpoint_path_count 1 -fields {fanout cap slew} \
  -digits 1 >> $report_file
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

set internal_paths [worst_paths $corner_name $unit_paths -path_group internal]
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

# Failing endpoints
set failing [worst_paths $corner_name 1000000 -slack_max 0.0]
puts $summary "\nfailing endpoints: [llength $failing]"
close $summary

puts "synth timing: [llength $failing] failing endpoints, see $summary_file"
