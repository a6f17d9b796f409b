# =============================================================================
# constraints.sdc : clock and port timing for every block
# =============================================================================

# ---- Clock -------------------------------------------------------------------
# The flow reads the period from a variable of exactly this name. ASAP7 times
# are in picoseconds, and 1706.67 ps is 585.9375 MHz. The flow's ABC mapping
# takes the first literal period below, so it aims at 1706.67 ps in every
# build.
set clk_period 1706.67

# A ten-cycle slot keeps the 20.48 ns slot on a clock of its own, 488.28 MHz.
set slot_cycles 12
if {[info exists ::env(LX_SLOT_CYCLES)]} {
  set slot_cycles $::env(LX_SLOT_CYCLES)
}
if {$slot_cycles == 10} {
  set clk_period 2048.0
}

create_clock -name clk -period $clk_period [get_ports clk]

# ---- Wire allowance ----------------------------------------------------------
# Timing before placement sees cell delays only. make synth and make
# synth-units set LX_WIRE_ALLOWANCE, which holds back 15 % of the period
# (256 ps at 585.9375 MHz, 307.2 ps at 488.28 MHz) as setup uncertainty for
# wires and clock skew. Layout runs time real wires and a real tree, so they
# leave it out.
set before_placement [expr {[info exists ::env(LX_WIRE_ALLOWANCE)]
                            && $::env(LX_WIRE_ALLOWANCE)}]
if {$before_placement} {
  set_clock_uncertainty -setup [expr {0.15 * $clk_period}] [get_clocks clk]
}

# ---- Port budgets ------------------------------------------------------------
# Neighbouring logic gets 30 % of the cycle on either side. Every output is
# held to change no earlier than port_hold after the clock, a 20 ps hold time
# at the receiving flop, and every input is timed for hold as if it changed
# that early. The minimum budgets of two units that face each other then meet.
set port_hold        20.0
set input_delay_max  [expr {0.30 * $clk_period}]
set input_delay_min  $port_hold
set output_delay_max [expr {0.30 * $clk_period}]
set output_delay_min [expr {-$port_hold}]

# Each output drives the wire to its neighbour, taken as 20 um of signal wire
# (0.173 fF/um in the platform's RC set) and one BUFx2 input (0.51 fF).
set output_load 4.0

set data_inputs [all_inputs -no_clocks]
set data_outputs [all_outputs]

# In the block the flops of the neighbouring units sit on the same tree as
# the unit's own, so layout runs time the ports from the clock as it arrives
# at one register of the unit. That arrival follows the tree at each corner
# and with each parasitic estimate, and is zero while the clock is ideal.
# Runs before placement keep every clock ideal and need no reference.
set reference_args {}
if {!$before_placement} {
  set clock_pins {}
  foreach pin [all_registers -clock_pins] {
    lappend clock_pins [get_full_name $pin]
  }
  set clock_pins [lsort $clock_pins]
  set reference_pin [lindex $clock_pins [expr {[llength $clock_pins] / 2}]]
  set reference_args [list -reference_pin [get_pins $reference_pin]]
}

set_input_delay -max $input_delay_max -clock clk {*}$reference_args $data_inputs
set_input_delay -min $input_delay_min -clock clk {*}$reference_args $data_inputs
set_output_delay -max $output_delay_max -clock clk {*}$reference_args $data_outputs
set_output_delay -min $output_delay_min -clock clk {*}$reference_args $data_outputs
set_load $output_load $data_outputs

set driven_inputs {}
foreach port $data_inputs {
  if {[get_full_name $port] ne "rst_n"} {
    lappend driven_inputs $port
  }
}
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $driven_inputs

# ---- Design rules ------------------------------------------------------------
# The slot timebase and the configuration leave synthesis with one driver for
# thousands of pins, so every net is limited to 32 loads and repair_design
# builds their buffer trees before placement as well as at placement.
set_max_fanout 32 [current_design]

# ---- Reset -------------------------------------------------------------------
# In lx_top the rst_n port reaches only the two flops of lx_rst_sync. Its
# assertion is asynchronous by design and its release is resynchronized there,
# so every path from rst_n is false in lx_top. Every other asynchronous reset
# pin is driven by the synchronizer output, or in a unit synthesized alone by
# its rst_n port, which stands for that output and keeps the port budgets
# above. Recovery and removal at those pins are timed like data.
set reset_ports [get_ports -quiet rst_n]
set reset_sync  [get_cells -quiet -hierarchical *rst_sync*]

if {[llength $reset_ports] > 0 && [llength $reset_sync] > 0} {
  set_false_path -from $reset_ports
}

# The reset tree is built at placement, so rst_n has no driving cell and an
# ideal transition.
if {[llength $reset_ports] > 0} {
  set_input_transition 20.0 $reset_ports
}
