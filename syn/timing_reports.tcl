# =============================================================================
# timing_reports.tcl : setup, reset and per-unit timing reports
# =============================================================================

# ---- Helpers -----------------------------------------------------------------
proc path_line {rank path} {
  set slack [get_property $path slack]
  set start [get_full_name [get_property $path startpoint]]
  set end   [get_full_name [get_property $path endpoint]]
  return [format "%-5d %9.1f  %-12s %-12s %-70s %s" $rank $slack [unit_of $start] [unit_of $end] \
    $start $end]
}

proc worst_paths {corner_name count args} {
  return [find_timing_paths -path_delay max -corner $corner_name -group_path_count $count \
    -endpoint_path_count 1 -sort_by_slack {*}$args]
}

proc unit_of {name} {
  if {[regexp {^(u_[A-Za-z0-9_]+)[./]} $name match unit]} {
    return $unit
  }
  return top
}

# Units that a path passes through, in order
proc path_units {path} {
  set units {}
  foreach point [get_property $path points] {
    set unit [unit_of [get_full_name [get_property $point pin]]]
    if {[lindex $units end] ne $unit} {
      lappend units $unit
    }
  }
  return [join $units " > "]
}

# Leaf cells, flops and macros among the given cells, black boxes left out
proc leaf_counts {cells} {
  set counts {0 0 0}
  foreach cell $cells {
    if {[get_property $cell is_hierarchical] || [get_property $cell liberty_cell] in {"" NULL}} {
      continue
    }
    set master [get_property $cell ref_name]
    lassign $counts total flops macros
    incr total
    if {[regexp {DFF|DHL|DLL} $master]} {
      incr flops
    } elseif {[string match fake* $master]} {
      incr macros
    }
    set counts [list $total $flops $macros]
  }
  return $counts
}

# A top-level port has no hierarchy divider in its name
proc starts_at_port {path} {
  return [expr {[string first / [get_full_name [get_property $path startpoint]]] < 0}]
}

# ---- Reset net ---------------------------------------------------------------
# The reset is one unbuffered net to every flop until placement builds its
# tree, so its source is made ideal (no delay, a 20 ps slew). A unit alone
# takes the reset at its rst_n port, which the SDC leaves undriven, and lx_top
# at its synchronizer. The recovery slack is then what the placed reset tree
# may take. The synchronizer's own clock-to-output delay stays, because
# removal is timed from it.
proc ideal_reset_net {reset_pins ideal_slew scenes} {
  if {[llength $reset_pins] == 0} {
    return {}
  }

  # With several corners every assignment names its scene
  set scene_args {{}}
  if {[llength $scenes] > 1} {
    set scene_args {}
    foreach scene $scenes {
      lappend scene_args [list -scene $scene]
    }
  }

  # The trace stops four cells back, because an unbounded one takes minutes
  # and gigabytes at 64 ports
  set reset_fanin   [get_fanin -to $reset_pins -flat -trace_arcs all -levels 4]
  set reset_drivers [get_pins -quiet $reset_fanin -filter "direction == output"]
  set reset_cells   [get_cells -quiet -of_objects $reset_drivers -filter "ref_name !~ DFF*"]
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
  return $reset_drivers
}

# ---- Reports -----------------------------------------------------------------
# Paths are sorted across all groups. Register paths are told from port paths
# by their startpoint, not by path groups, because groups over a few hundred
# thousand pins make every timing query slow.
proc write_timing_reports {corner_name path_count report_file summary_file reset_pins} {
  check_setup > $report_file
  report_checks -path_delay max -corner $corner_name -group_path_count $path_count \
    -endpoint_path_count 1 -fields {fanout cap slew} -digits 1 >> $report_file
  report_tns -digits 1 >> $report_file
  report_wns -digits 1 >> $report_file

  set summary [open $summary_file w]
  set header  [format "%-5s %9s  %-12s %-12s %-70s %s" rank slack_ps start_unit end_unit \
    startpoint endpoint]

  # Worst paths of the whole design
  set merged {}
  foreach path [worst_paths $corner_name [expr {50 * $path_count}]] {
    lappend merged [list [get_property $path slack] $path]
  }
  set merged [lsort -real -index 0 $merged]

  puts $summary "worst paths, every group"
  puts $summary $header
  set rank 1
  foreach entry [lrange $merged 0 [expr {$path_count - 1}]] {
    puts $summary [path_line $rank [lindex $entry 1]]
    incr rank
  }

  puts $summary "\nunits on the worst paths"
  set rank 1
  foreach entry [lrange $merged 0 [expr {$path_count - 1}]] {
    puts $summary [format "%-5d %9.1f  %s" $rank [lindex $entry 0] [path_units [lindex $entry 1]]]
    incr rank
  }

  puts $summary "\nworst paths, register to register, among the [llength $merged] worst endpoints"
  puts $summary $header
  set rank 1
  foreach entry $merged {
    if {$rank > $path_count} {
      break
    }
    if {![starts_at_port [lindex $entry 1]]} {
      puts $summary [path_line $rank [lindex $entry 1]]
      incr rank
    }
  }

  # Endpoints of each unit, the register-file macros counted as registers and
  # the output ports as part of the top
  set macro_cells  [get_cells -quiet -hierarchical -filter "ref_name =~ fake*"]
  set macro_inputs [get_pins -quiet -of_objects $macro_cells -filter "direction == input"]
  set macro_data   {}
  foreach pin $macro_inputs {
    if {![regexp {clk$} [get_full_name $pin]]} {
      lappend macro_data $pin
    }
  }

  array set unit_worst {}
  array set unit_failing {}
  foreach pin [concat [all_registers -edge_triggered -data_pins] $macro_data [all_outputs]] {
    set unit  [unit_of [get_full_name $pin]]
    set slack [get_property $pin slack_max]
    if {![info exists unit_failing($unit)]} {
      set unit_failing($unit) 0
    }
    if {$slack eq "INF" || $slack eq ""} {
      continue
    }
    if {$slack < 0.0} {
      incr unit_failing($unit)
    }
    if {![info exists unit_worst($unit)] || $slack < [lindex $unit_worst($unit) 0]} {
      set unit_worst($unit) [list $slack $pin]
    }
  }

  puts $summary "\nworst endpoint per unit, any start"
  foreach unit [lsort [array names unit_failing]] {
    if {![info exists unit_worst($unit)]} {
      puts $summary [format "%-12s %s" $unit "no timed path"]
      continue
    }
    set path [lindex [worst_paths $corner_name 1 -to [lindex $unit_worst($unit) 1]] 0]
    puts $summary [format "%-12s %s" $unit [string range [path_line 0 $path] 6 end]]
    puts $summary [format "%-12s %d failing endpoints, through %s" "" $unit_failing($unit) \
      [path_units $path]]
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
        puts $summary [format "%-12s %s" $check "no timed path"]
      } else {
        puts $summary [format "%-12s %s" $check [string range [path_line 0 [lindex $paths 0]] 6 end]]
      }
    }
  }

  # Cells per unit
  array set unit_members {}
  foreach cell [get_cells -hierarchical *] {
    lappend unit_members([unit_of [get_full_name $cell]]) $cell
  }
  array set unit_cells {}
  foreach unit [array names unit_members] {
    set unit_cells($unit) [leaf_counts $unit_members($unit)]
  }
  puts $summary "\ncells per unit"
  puts $summary [format "%-12s %9s %8s %7s" unit cells flops macros]
  set totals {0 0 0}
  foreach unit [lsort [array names unit_cells]] {
    puts $summary [format "%-12s %9d %8d %7d" $unit {*}$unit_cells($unit)]
    set totals [lmap total $totals count $unit_cells($unit) {expr {$total + $count}}]
  }
  puts $summary [format "%-12s %9d %8d %7d" total {*}$totals]

  # Failing endpoints
  set failing 0
  foreach unit [array names unit_failing] {
    incr failing $unit_failing($unit)
  }
  puts $summary "\nfailing endpoints: $failing"
  close $summary

  puts "timing: $failing failing endpoints, see $summary_file"
}
