# =============================================================================
# cts_repair.tcl : port latency from the built tree, then repair
# =============================================================================

# The flow's own repair after CTS is skipped (SKIP_CTS_REPAIR_TIMING), because
# block_clk must first take the insertion delay of the tree just built. Each
# unit has a tree of its own size, so a latency fixed in the SDC would leave
# the ports of every other unit unbalanced.

# ---- Tree latency ------------------------------------------------------------
# Hold is tightest at BC, so the latency is the BC insertion delay, halfway
# between the earliest and the latest sink.
set latency_corner BC

sta::redirect_string_begin
report_clock_latency -clocks clk -scenes $latency_corner -digits 1
set latency_text [sta::redirect_string_end]
if {![regexp -line {^\s*(\S+)\s+(\S+) latency$} $latency_text -> earliest latest]} {
  error "cts_repair.tcl: no insertion delay of clk at $latency_corner"
}
set tree_latency [format %.1f [expr {($earliest + $latest) / 2.0}]]
puts "cts_repair: block_clk latency $tree_latency ps,\
  insertion at $latency_corner $earliest to $latest ps"
set_clock_latency -source $tree_latency [get_clocks block_clk]

# ---- Repair ------------------------------------------------------------------
log_cmd estimate_parasitics -placement
repair_timing_helper

set result [catch {detailed_placement} message]
if {$result != 0} {
  error "cts_repair.tcl: detailed placement failed after repair: $message"
}
check_placement -verbose
