# =============================================================================
# equiv.tcl : Yosys equivalence of one unit against a reference
# =============================================================================

yosys -import

set unit        $::env(EQUIV_UNIT)
set work_dir    $::env(EQUIV_WORK)
set result_file $::env(EQUIV_RESULT)
set macros      $::env(EQUIV_MACROS)
set map_file    [expr {[info exists ::env(EQUIV_MAP)] ? $::env(EQUIV_MAP) : ""}]

proc write_result {status detail} {
  set channel [open $::result_file w]
  puts $channel "$status, $detail"
  close $channel
}

# ---- Reading -----------------------------------------------------------------
# The macro tiles are black boxes, as in synthesis, and take their ports from
# the simulation model of each side. Each tile is then turned into unit ports
# named after its instance, so that gold and gate share its outputs and must
# drive its inputs alike. The counterexample search reads the model itself,
# because a black box gives the two sides unrelated outputs.
proc read_side {side rtl_dir with_models} {
  design -reset
  set sources {}
  set blackboxes {}
  foreach macro $::macros {
    lappend sources $rtl_dir/sim/$macro.sv
    if {!$with_models} {
      lappend blackboxes --blackboxed-module $macro
    }
  }
  read_slang --top $::unit {*}$::env(EQUIV_SLANG_ARGS) {*}$blackboxes -F $rtl_dir/lx.f {*}$sources
  setattr -unset init
  hierarchy -check -top $::unit

  yosys proc
  flatten
  memory -nomap
  memory_map
  opt_dff -nodffe -nosdff
  async2sync
  if {!$with_models} {
    foreach macro $::macros {
      expose -evert $::unit/t:$macro
    }
  }
  opt_clean
  yosys rename $::unit $side
}

# Ports are left out, because a renamed unit port changes the layout.
proc internal_wires {side} {
  set names [dict create]
  set file_name $::work_dir/$side.il
  write_rtlil $file_name
  set channel [open $file_name r]
  while {[gets $channel line] >= 0} {
    if {[regexp {^  wire .*\\(\S+)$} $line -> name] && ![regexp { (input|output|inout) } $line]} {
      dict set names $name 1
    }
  }
  close $channel
  return $names
}

# ---- Gold and gate -----------------------------------------------------------
read_side gold $::env(EQUIV_GOLD_RTL) 0
set gold_wires [internal_wires gold]
design -stash gold

read_side gate $::env(EQUIV_GATE_RTL) 0
set gate_wires [internal_wires gate]

# ---- Renamed flops -----------------------------------------------------------
# A gate wire that is missing from gold takes the gold name that differs from
# it by the _q stage suffix alone, or the one that the map file gives. A wrong
# pair cannot pass, because every pair becomes an equivalence to be proved.
set renames [dict create]
if {$map_file ne ""} {
  set channel [open $map_file r]
  while {[gets $channel line] >= 0} {
    if {[llength $line] == 3 && [lindex $line 0] eq $unit} {
      dict set renames [lindex $line 2] [lindex $line 1]
    }
  }
  close $channel
}
dict for {name unused} $gate_wires {
  if {[dict exists $gold_wires $name] || [dict exists $renames $name]} {
    continue
  }
  if {[regexp {^(.+)_q$} $name -> base]} {
    set gold_name $base
  } else {
    set gold_name ${name}_q
  }
  if {[dict exists $gold_wires $gold_name] && ![dict exists $gate_wires $gold_name]} {
    dict set renames $name $gold_name
  }
}
yosys cd gate
dict for {gate_name gold_name} $renames {
  yosys log "rename gate $gate_name to $gold_name"
  yosys rename $gate_name $gold_name
}
yosys cd
design -stash gate

# ---- Proof -------------------------------------------------------------------
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple -seq $::env(EQUIV_SEQ)
equiv_induct -seq $::env(EQUIV_SEQ)

set status_log $work_dir/equiv_status.log
tee -q -o $status_log equiv_status
set channel [open $status_log r]
set status_text [read $channel]
close $channel
if {![regexp {Of those cells (\d+) are proven and (\d+) are unproven} $status_text -> proven open]} {
  if {[regexp {Found 0 \$equiv cells} $status_text]} {
    write_result undecided "no signal of gold matches gate"
  } else {
    write_result undecided "equiv_status gave no count"
  }
  exit
}
set rename_note "[dict size $renames] gate wires renamed"
if {$open == 0} {
  write_result equivalent "$proven of $proven equivalences proved, $rename_note"
  exit
}

# ---- Counterexample search ---------------------------------------------------
# ABC runs a bounded search on the miter from an all-zero power-up state, with
# every input free, reset included. A mismatch shows a real difference, while
# none leaves the check undecided. X values are tied to zero after techmap,
# which adds some of its own.
read_side gold $::env(EQUIV_GOLD_RTL) 1
design -stash gold_model
read_side gate $::env(EQUIV_GATE_RTL) 1
design -stash gate_model
design -copy-from gold_model -as gold gold
design -copy-from gate_model -as gate gate
miter -equiv -flatten gold gate miter
hierarchy -top miter
techmap
opt -fast
setundef -zero
zinit -all
dffunmap
aigmap
opt_clean
write_aiger -zinit $work_dir/miter.aig

set search_text ""
catch {
  set search_text [exec yosys-abc -c "read_aiger $work_dir/miter.aig;\
    bmc3 -F $::env(EQUIV_DEPTH) -T $::env(EQUIV_SEARCH_TIMEOUT)" 2>@1]
}
set open_note "$open of [expr {$proven + $open}] equivalences unproved"
if {[regexp {asserted in frame (\d+)} $search_text -> frame]} {
  write_result "NOT equivalent" "$open_note, outputs differ in cycle $frame"
} elseif {[regexp {No output asserted in (\d+) frames} $search_text -> frames]} {
  write_result undecided "$open_note, outputs equal for $frames cycles"
} else {
  write_result undecided "$open_note, counterexample search failed"
}
