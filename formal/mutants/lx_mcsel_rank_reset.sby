# =============================================================================
# lx_mcsel_rank_reset.sby : lx_mcsel equivalence with its mutant
# =============================================================================

# The files named _mutant.sv are the mutated copies of lx_mcsel and
# lx_mcsel_rank with their modules renamed, which the mutant script places
# next to this file before it runs the prove task.

[tasks]
prove

[options]
prove: mode prove
prove: depth 12

[engines]
smtbmc yices

[script]
read_slang -D LX_PORTS=8 -D LX_CLASSES=1 -D LX_SLOT_CYCLES=10 --top lx_mcsel_rank_reset_miter lx_pkg.sv lx_mc_popcount.sv lx_mcsel_rank.sv lx_mcsel_pick.sv lx_mcsel_threshold.sv lx_stage_strobe.sv lx_mcsel.sv lx_mcsel_rank_mutant.sv lx_mcsel_mutant.sv lx_formal_timebase.sv lx_mcsel_rank_reset_miter.sv
prep -top lx_mcsel_rank_reset_miter

[files]
lx_pkg.sv
lx_mc_popcount.sv
lx_mcsel_rank.sv
lx_mcsel_pick.sv
lx_mcsel_threshold.sv
lx_stage_strobe.sv
lx_mcsel.sv
lx_mcsel_rank_mutant.sv
lx_mcsel_mutant.sv
lx_formal_timebase.sv
lx_mcsel_rank_reset_miter.sv
