# =============================================================================
# lx_crx_lane.sby : receive lane buffer proof
# =============================================================================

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
read_slang -D LX_PORTS=8 -D LX_CLASSES=2 -D LX_SLOT_CYCLES=10 --top lx_crx_lane_formal lx_pkg.sv lx_crx_lane.sv lx_formal_timebase.sv lx_crx_lane_formal.sv
prep -top lx_crx_lane_formal

[files]
../rtl/lx_pkg.sv
../rtl/lx_crx_lane.sv
lx_formal_timebase.sv
lx_crx_lane_formal.sv
