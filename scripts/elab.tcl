# =============================================================================
# elab.tcl : Yosys check for latches, loops and bad drivers
# =============================================================================

yosys -import

read_slang {*}$::env(ELAB_SLANG_ARGS)
hierarchy -check -top $::env(ELAB_TOP)
yosys proc
opt_clean

# Combinational loops, undriven and multiply driven nets
check -assert

# Latches
set latch_cells {t:$dlatch t:$adlatch t:$dlatchsr t:$sr}
set latch_count [lindex [tee -q -s result.string select -count {*}$latch_cells] 0]
yosys log "latch count: $latch_count"
select -assert-none {*}$latch_cells

# Variables without a driver
# slang ties a variable that nothing drives to X, which check does not report,
# so every module-level signal with a bit tied to X is counted instead. An
# explicit 'x assignment is caught the same way. Cell ports are skipped,
# because unused memory clocks are tied to X.
set rtlil_file $::env(ELAB_RTLIL)
write_rtlil $rtlil_file
set channel [open $rtlil_file r]
set module_name ""
set x_drivers {}
while {[gets $channel line] >= 0} {
  if {[regexp {^module (\S+)} $line -> name]} {
    set module_name $name
  } elseif {[regexp {^  connect (\S+) .*[0-9]+'[01xz]*x} $line -> signal]} {
    lappend x_drivers "$module_name $signal"
  }
}
close $channel
yosys log "X driver count: [llength $x_drivers]"
if {[llength $x_drivers] > 0} {
  foreach driver $x_drivers {
    yosys log "X driver: $driver"
  }
  error "signals tied to X, most likely variables without a driver"
}
