# =============================================================================
# lx_merge.sby : lx_merge data slot ownership at eight ports
# =============================================================================

# The prove task is a k-induction proof whose base case runs 24 steps, more
# than two slots of S + 1 cycles. It covers data slot ownership, the reserved
# slot, the stage strobes and the configuration copies. The final matching is
# proved by lx_merge_matching and lx_merge_matching_ten. The cover task shows
# that a reserved data slot above the meant one is reached, so the proof is
# not vacuous.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 24
cover: mode cover
cover: depth 24

[engines]
smtbmc yices

[script]
read_slang -D LX_PORTS=8 -D LX_CLASSES=4 -D LX_SLOT_CYCLES=10 --top lx_merge_formal lx_pkg.sv lx_stage_strobe.sv lx_merge_place.sv lx_merge.sv lx_formal_timebase.sv lx_merge_formal.sv
prep -top lx_merge_formal

[files]
../rtl/lx_pkg.sv
../rtl/lx_stage_strobe.sv
../rtl/lx_merge_place.sv
../rtl/lx_merge.sv
lx_formal_timebase.sv
lx_merge_formal.sv
