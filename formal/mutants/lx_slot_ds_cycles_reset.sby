# =============================================================================
# lx_slot_ds_cycles_reset.sby : lx_slot equivalence with its mutant
# =============================================================================

# lx_slot_mutant.sv is the mutated copy with its module renamed, which the
# mutant script places next to this file before it runs the prove task.

[tasks]
prove

[options]
prove: mode prove
prove: depth 4

[engines]
smtbmc yices

[script]
read_slang -D LX_PORTS=8 -D LX_CLASSES=1 -D LX_SLOT_CYCLES=10 --top lx_slot_ds_cycles_reset_miter lx_pkg.sv lx_sync.sv lx_slot.sv lx_slot_mutant.sv lx_slot_ds_cycles_reset_miter.sv
prep -top lx_slot_ds_cycles_reset_miter

[files]
lx_pkg.sv
lx_sync.sv
lx_slot.sv
lx_slot_mutant.sv
lx_slot_ds_cycles_reset_miter.sv
