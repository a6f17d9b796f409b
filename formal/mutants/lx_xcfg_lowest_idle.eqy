# =============================================================================
# lx_xcfg_lowest_idle.eqy : lx_xcfg equivalence with its mutant
# =============================================================================

[gold]
read_slang -D LX_PORTS=8 -D LX_CLASSES=1 -D LX_SLOT_CYCLES=10 --top lx_xcfg_env lx_pkg.sv lx_xcfg.sv lx_xcfg_env.sv
prep -top lx_xcfg_env
flatten
chformal -remove

# The mutant script places the mutated copy of the unit in mutant/
[gate]
read_slang -D LX_PORTS=8 -D LX_CLASSES=1 -D LX_SLOT_CYCLES=10 --top lx_xcfg_env lx_pkg.sv mutant/lx_xcfg.sv lx_xcfg_env.sv
prep -top lx_xcfg_env
flatten
chformal -remove

# The mutated logic and the registers that decide whether it can be seen
# stay unmatched, so each output partition holds both copies from reset.
[match *]
nodefault
gold-nomatch reset_done_q,rst_n,u_unit.rst_n,/u_unit\.history_(valid|idle|link)_q/
gold-match /.*_q/
gold-match select,parity,valid

[collect *]
join *

# PDR finds the invariant that k-induction would need written by hand
[strategy prove]
use sby
depth 12
engine abc pdr
