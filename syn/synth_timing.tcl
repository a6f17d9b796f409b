# =============================================================================
# synth_timing.tcl : buffering and setup timing before placement
# =============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
source [file join [file dirname [info script]] timing_reports.tcl]
load_design 1_2_yosys.v 1_synth.sdc

# ---- Settings ----------------------------------------------------------------
# Wires carry no parasitics before placement, so only cell delays are timed.
set corner_name  $::env(CORNER)
set path_count   20
set report_file  $::env(REPORTS_DIR)/synth_timing.rpt
set summary_file $::env(REPORTS_DIR)/synth_timing_paths.txt
set size_file    $::env(REPORTS_DIR)/synth_size.txt
set sized_file   $::env(RESULTS_DIR)/1_3_sized.v

set reset_pins [all_registers -async_pins]
set reset_drivers [ideal_reset_net $reset_pins 20.0 [env_var_or_empty CORNERS]]

# make synth-units takes only the sized netlist of each unit. The port delays
# are dropped for it, because they do not change slew, capacitance or fanout,
# and with one input delay per port bit the timing search takes many minutes
# at 64 ports.
set size_only [expr {[info exists ::env(SYNTH_SIZE_ONLY)] && $::env(SYNTH_SIZE_ONLY)}]
if {$size_only} {
  unset_input_delay -clock clk [all_inputs -no_clocks]
  unset_output_delay -clock clk [all_outputs]
}

# ---- Buffering ---------------------------------------------------------------
# The nets to the asynchronous set and reset pins keep their one driver and
# stay ideal, because their tree is built at placement.
set reset_nets [get_nets -quiet -of_objects $reset_drivers]
foreach port [get_ports -quiet rst_n] {
  lappend reset_nets [get_nets [get_full_name $port]]
}
if {[llength $reset_nets] > 0} {
  set_dont_touch $reset_nets
}

# Every port gets a buffer, as in global placement, so that a net between
# units in the linked netlist drives one buffer in each unit. The cell is the
# one that the SDC takes as every input's driver.
set synth_cells [sta::network_leaf_instance_count]
buffer_ports -inputs -outputs -buffer_cell BUFx2_ASAP7_75t_R
set port_cells [sta::network_leaf_instance_count]

# The units are not placed first. Global placement of the largest unit at
# 64 ports (about 380,000 cells) would add to synthesis runs of up to an hour
# per unit, and the link in OpenSTA reads netlists without parasitics, so
# placed wire estimates would not reach the linked timing. repair_design
# therefore buffers by fanout, pin capacitance and slew only, and its
# pre-placement pass is what inserts buffers on an unplaced netlist.
repair_design -pre_placement
set sized_cells [sta::network_leaf_instance_count]
write_verilog $sized_file

# ---- Size report -------------------------------------------------------------
lassign [leaf_counts [get_cells -hierarchical *]] cells flops macros
set size_report [open $size_file w]
puts $size_report [format "%-18s %s" design $::env(DESIGN_NAME)]
puts $size_report [format "%-18s %d" cells_synthesized $synth_cells]
puts $size_report [format "%-18s %d" buffers_ports [expr {$port_cells - $synth_cells}]]
puts $size_report [format "%-18s %d" buffers_repair [expr {$sized_cells - $port_cells}]]
puts $size_report [format "%-18s %d" cells $cells]
puts $size_report [format "%-18s %d" flops $flops]
puts $size_report [format "%-18s %d" macros $macros]
puts $size_report [format "%-18s %d" ideal_reset_nets [llength $reset_nets]]
set worst [lindex [worst_paths $corner_name 1] 0]
if {$worst eq ""} {
  puts $size_report [format "%-18s %s" worst_setup none]
} else {
  puts $size_report [format "%-18s %.1f %s %s" worst_setup [get_property $worst slack] \
    [get_full_name [get_property $worst startpoint]] [get_full_name [get_property $worst endpoint]]]
}
close $size_report
puts "sizing: [expr {$sized_cells - $synth_cells}] buffers added, see $size_file"
if {$size_only} {
  exit
}

# ---- Reports -----------------------------------------------------------------
write_timing_reports $corner_name $path_count $report_file $summary_file $reset_pins
