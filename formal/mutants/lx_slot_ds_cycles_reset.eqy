# =============================================================================
# lx_slot_ds_cycles_reset.eqy : lx_slot equivalence with its mutant
# =============================================================================

[gold]
read_slang -D LX_PORTS=8 -D LX_CLASSES=1 -D LX_SLOT_CYCLES=10 --top lx_slot_env lx_pkg.sv lx_sync.sv lx_slot.sv lx_slot_env.sv
prep -top lx_slot_env
flatten
chformal -remove

# The mutant script places the mutated copy of the unit in mutant/
[gate]
read_slang -D LX_PORTS=8 -D LX_CLASSES=1 -D LX_SLOT_CYCLES=10 --top lx_slot_env lx_pkg.sv lx_sync.sv mutant/lx_slot.sv lx_slot_env.sv
prep -top lx_slot_env
flatten
chformal -remove

# The mutated logic and the registers that decide whether it can be seen
# stay unmatched, so each output partition holds both copies from reset.
[match *]
nodefault
gold-nomatch reset_done_q,rst_n,loaded_q,/u_unit\..*rst_n/,u_unit.ds_cycles_q
gold-match /.*_q/
gold-match timebase,ahead,delay,offset,ds_cycles_loaded,prelaunch,data_slot,status

[collect *]
join *

# PDR finds the invariant that k-induction would need written by hand
[strategy prove]
use sby
depth 4
engine abc pdr
