# =============================================================================
# elab.tcl : Yosys check for latches, loops and bad drivers
# =============================================================================

yosys -import

# The plane count of the build set must reach slang as LX_PLANES
set planes $::env(ELAB_PLANES)
if {$planes ni {1 2 4}} {
  error "ELAB_PLANES is $planes, a build has 1, 2 or 4 planes"
}
set slang_args $::env(ELAB_SLANG_ARGS)
set plane_defines [regexp -all -inline {LX_PLANES=\S+} $slang_args]
if {[llength $plane_defines] == 0} {
  lappend slang_args -D LX_PLANES=$planes
} elseif {[lsort -unique $plane_defines] ne [list LX_PLANES=$planes]} {
  error "slang options define [join $plane_defines {, }], the build has $planes planes"
}
yosys log "planes: $planes"

read_slang {*}$slang_args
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

# ---- Kept copies --------------------------------------------------------------
# Equal flops are merged first, as synthesis would, so that a copy that lost its
# keep attribute is gone. The flop bits that still carry the attribute are then
# counted per unit instance and compared with the count of the build.
set copy_start [clock milliseconds]
opt_merge
set kept_file [file rootname $rtlil_file]_kept.il
select t:*dff* a:keep %i $::env(ELAB_TOP)/w:csr_all_cfg_ahead %u
write_rtlil -selected $kept_file
select -clear

# A flat build names the unit instance in the cell, a hierarchical one in the
# module (lx_stage_strobe$lx_top.u_cred.u_capture, for example).
set channel [open $kept_file r]
set module_name ""
set kept_cell ""
set cfg_bits 0
set kept_bits [dict create]
while {[gets $channel line] >= 0} {
  if {[regexp {^module (\S+)} $line -> name]} {
    set module_name $name
  } elseif {[regexp {^  cell \S+ (\S+)} $line -> name]} {
    if {$kept_cell ne ""} {
      error "kept flop $kept_cell has no width"
    }
    set kept_cell "$module_name $name"
  } elseif {$kept_cell ne "" && [regexp {^    parameter \\WIDTH (\d+)} $line -> width]} {
    lassign $kept_cell module cell
    if {![regexp "^\\\\?\\S*\\\$$::env(ELAB_TOP)\\.(\[^.\]+)" $module -> instance]
        && ![regexp {^\\?(?:\$driver\$)?([^.$]+)\.} $cell -> instance]} {
      error "kept flop $cell of $module names no unit instance"
    }
    dict incr kept_bits $instance $width
    set kept_cell ""
  } elseif {$module_name eq "\\$::env(ELAB_TOP)"
            && [regexp {^  wire width (\d+) \\csr_all_cfg_ahead$} $line -> width]} {
    set cfg_bits $width
  }
}
close $channel
if {$kept_cell ne ""} {
  error "kept flop $kept_cell has no width"
}
if {$cfg_bits == 0} {
  error "no csr_all_cfg_ahead in $::env(ELAB_TOP), so the configuration width is unknown"
}

# Kept flop bits of each unit instance at this build. Fixed field widths are
# those of lx_pkg. lx_slot keeps ENABLE, TOLERANCE, CONFIRM, CFG_DELAY, CFG_LEAD
# and the launch offsets (14 bits and OFFSET_W per port). A strobe
# with a single copy counts one bit: three in lx_voq and lx_cred, two in
# lx_merge and six in lx_mcsel. lx_mcsel keeps its compare, tree and pick
# strobes and a PORTS-bit copy of its threshold for every group of eight
# ports, or one copy with ten-cycle slots. Where speedup mode is built
# (twelve cycles or more) lx_mcsel adds an effective-rank strobe and a
# weighted-place strobe per group of outputs, lx_cred keeps a copy of the mode
# per port group and lx_merge one copy. lx_ucm keeps its pointer strobe,
# capture strobe, match valid bits, input mask and one-hot grant classes once
# per port group, and with speedup mode the one-hot classes of its M(m,0)
# accepts as well. lx_merge keeps the multicast-first bit of the slot ratio
# once per port group beside its merge strobe, and with speedup mode a copy of
# the mode per port group. With planes, lx_mcib keeps a copy of the plane and
# lane enables, and lx_merge two working bits of the turn per port group.
set ports       $::env(ELAB_PORTS)
set classes     $::env(ELAB_CLASSES)
set slot_cycles $::env(ELAB_SLOT_CYCLES)
set copies      [expr {($ports + 7) / 8}]
set banks       [expr {($ports + 1) / 2}]
set mode_copies [expr {$slot_cycles >= 12 ? $copies : 0}]
set mode_bits   [expr {$slot_cycles >= 12 ? 1 : 0}]
set plane_bits  [expr {$planes > 1 ? $planes * (1 + 2 * $ports) : 0}]
set turn_bits   [expr {$planes > 1 ? 2 * $copies : 0}]
set pair_strobes [expr {$slot_cycles >= 12 ? 1 + $copies : 0}]
set threshold_copies [expr {$slot_cycles > 10 ? $copies : 1}]
set expected_bits [dict create \
  u_slot  [expr {14 + 6 * $ports}] \
  u_crx   [expr {4 * $copies + 8}] \
  u_voq   [expr {$copies + 3 + $banks}] \
  u_cred  [expr {2 * $copies + $mode_copies + 3 + 2 * $ports}] \
  u_mcib  [expr {2 * $copies + $copies * (4 + 4 + $ports) + $plane_bits}] \
  u_mcsel [expr {6 + 3 * $copies + $pair_strobes + 7 + $threshold_copies * $ports}] \
  u_ucm   [expr {2 * $copies * (1 + $ports) + ($copies + $mode_copies) * $ports * $classes}] \
  u_merge [expr {2 * $copies + 2 + 5 + $mode_bits + $mode_copies + $turn_bits}] \
  u_xcfg  $copies \
  u_ctx   $copies \
  u_csr   $cfg_bits]

set copy_errors {}
dict for {instance expected} $expected_bits {
  set found [expr {[dict exists $kept_bits $instance] ? [dict get $kept_bits $instance] : 0}]
  yosys log "kept flop bits of $instance: $found, expected $expected"
  if {$found != $expected} {
    lappend copy_errors "$instance holds $found kept flop bits, the build gives $expected"
  }
}
dict for {instance found} $kept_bits {
  if {![dict exists $expected_bits $instance]} {
    lappend copy_errors "$instance holds $found kept flop bits and has no expected count"
  }
}
if {[dict size $kept_bits] == 0} {
  lappend copy_errors "no flop carries the keep attribute"
}
if {[llength $copy_errors] > 0} {
  foreach message $copy_errors {
    yosys log "kept copies: $message"
  }
  error "kept copies differ from the build: [join $copy_errors {; }]"
}
yosys log "kept copies checked in [expr {[clock milliseconds] - $copy_start}] ms"
