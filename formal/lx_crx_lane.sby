# =============================================================================
# lx_crx_lane.sby : receive lane buffer proof
# =============================================================================

# The prove task is a k-induction of 24 steps, two slots of S + 1 cycles. The
# cover task reaches a dropped third message, a slip and a drain.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 24
cover: mode cover
cover: depth 48

[engines]
smtbmc yices

[script]
read_slang -D LX_PORTS=8 -D LX_CLASSES=2 -D LX_SLOT_CYCLES=10 --top lx_crx_lane_formal lx_pkg.sv lx_stage_strobe.sv lx_crx_lane.sv lx_formal_timebase.sv lx_crx_lane_formal.sv
prep -top lx_crx_lane_formal

[files]
../rtl/lx_pkg.sv
../rtl/lx_stage_strobe.sv
../rtl/lx_crx_lane.sv
lx_formal_timebase.sv
lx_crx_lane_formal.sv
