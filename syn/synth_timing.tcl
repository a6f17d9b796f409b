# =============================================================================
# synth_timing.tcl : setup timing of the netlist before placement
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
set sized_file   $::env(RESULTS_DIR)/1_3_sized.v

set reset_pins [all_registers -async_pins]
ideal_reset_net $reset_pins 20.0 [env_var_or_empty CORNERS]

# make synth-units takes only the sized netlist of each unit. The port delays
# are dropped for it, because they do not change slew or capacitance, and with
# one input delay per port bit the timing search takes many minutes at 64
# ports.
set size_only [expr {[info exists ::env(SYNTH_SIZE_ONLY)] && $::env(SYNTH_SIZE_ONLY)}]
if {$size_only} {
  unset_input_delay -clock clk [all_inputs -no_clocks]
  unset_output_delay -clock clk [all_outputs]
}

# ---- Sizing ------------------------------------------------------------------
# Nets that cross kept modules leave synthesis with their drivers unsized, so
# one small inverter can drive hundreds of pins. Gates are sized for slew and
# capacitance first, as placement would. Without placement no buffers are
# added, so a high-fanout net stays slower than it will be once placed. The
# sized netlist is kept for make synth-units, which links the units in OpenSTA.
repair_design
write_verilog $sized_file
if {$size_only} {
  exit
}

# ---- Reports -----------------------------------------------------------------
write_timing_reports $corner_name $path_count $report_file $summary_file $reset_pins
