# =============================================================================
# lx_mcsel_rank_reset.eqy : lx_mcsel equivalence with its mutant
# =============================================================================

[gold]
read_slang -D LX_PORTS=8 -D LX_CLASSES=1 -D LX_SLOT_CYCLES=10 --top lx_mcsel_env lx_pkg.sv lx_mc_popcount.sv lx_mcsel_rank.sv lx_mcsel_pick.sv lx_mcsel_threshold.sv lx_stage_strobe.sv lx_mcsel.sv lx_formal_timebase.sv lx_mcsel_env.sv
prep -top lx_mcsel_env
flatten
chformal -remove

# The mutant script places the mutated copy of the unit in mutant/
[gate]
read_slang -D LX_PORTS=8 -D LX_CLASSES=1 -D LX_SLOT_CYCLES=10 --top lx_mcsel_env lx_pkg.sv lx_mc_popcount.sv mutant/lx_mcsel_rank.sv lx_mcsel_pick.sv lx_mcsel_threshold.sv lx_stage_strobe.sv lx_mcsel.sv lx_formal_timebase.sv lx_mcsel_env.sv
prep -top lx_mcsel_env
flatten
chformal -remove

# The mutated logic and the registers that decide whether it can be seen
# stay unmatched, so each output partition holds both copies from reset.
[match *]
nodefault
gold-nomatch rst_n,/u_timebase\..*/,/u_unit\..*rst_n/,/u_unit\..*stage_q/,/u_unit\.(u_rank\.)?rank_q/
gold-match /.*_q/
gold-match grant

[collect *]
join *

# PDR finds the invariant that k-induction would need written by hand
[strategy prove]
use sby
depth 12
engine abc pdr
