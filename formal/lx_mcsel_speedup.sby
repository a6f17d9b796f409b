# =============================================================================
# lx_mcsel_speedup.sby : lx_mcsel two-place grants at four ports
# =============================================================================

# Twelve-cycle slots have speedup mode, so each output has up to two places
# and the grant is registered at the end of c9. The prove task is a
# k-induction proof of depth 16, which spans a request window from c2 to the
# merge in the longest slot with room to spare.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 16
cover: mode cover
cover: depth 30

[engines]
smtbmc bitwuzla

[script]
read_slang -D LX_PORTS=4 -D LX_CLASSES=1 -D LX_SLOT_CYCLES=12 --top lx_mcsel_formal lx_pkg.sv lx_mc_popcount.sv lx_mcsel_rank.sv lx_mcsel_pick.sv lx_mcsel_pick_pair.sv lx_mcsel_threshold.sv lx_stage_strobe.sv lx_mcsel.sv lx_formal_timebase.sv lx_mcsel_formal.sv
prep -top lx_mcsel_formal

[files]
../rtl/lx_pkg.sv
../rtl/lx_mc_popcount.sv
../rtl/lx_mcsel_rank.sv
../rtl/lx_mcsel_pick.sv
../rtl/lx_mcsel_pick_pair.sv
../rtl/lx_mcsel_threshold.sv
../rtl/lx_stage_strobe.sv
../rtl/lx_mcsel.sv
lx_formal_timebase.sv
lx_mcsel_formal.sv
