# =============================================================================
# lx_ucm_grant_source.eqy : lx_ucm equivalence with its mutant
# =============================================================================

[gold]
read_slang -D LX_PORTS=8 -D LX_CLASSES=2 -D LX_SLOT_CYCLES=10 --top lx_ucm_env lx_pkg.sv lx_ucm_ppe.sv lx_ucm_arbiter.sv lx_ucm.sv lx_ucm_env.sv
prep -top lx_ucm_env
flatten
chformal -remove

# The mutant script places the mutated copy of the unit in mutant/
[gate]
read_slang -D LX_PORTS=8 -D LX_CLASSES=2 -D LX_SLOT_CYCLES=10 --top lx_ucm_env lx_pkg.sv lx_ucm_ppe.sv lx_ucm_arbiter.sv mutant/lx_ucm.sv lx_ucm_env.sv
prep -top lx_ucm_env
flatten
chformal -remove

# The mutated logic and the registers that decide whether it can be seen
# stay unmatched, so each output partition holds both copies from reset.
[match *]
nodefault
gold-nomatch reset_done_q,rst_n,u_unit.rst_n,u_unit.grant_valid_q,u_unit.grant_source_q
gold-match /.*_q/
gold-match match

[collect *]
join *

# PDR finds the invariant that k-induction would need written by hand
[strategy prove]
use sby
depth 12
engine abc pdr
