# =============================================================================
# lx_ucm_grant_source.sby : lx_ucm equivalence with its mutant
# =============================================================================

# lx_ucm_mutant.sv is the mutated copy with its module renamed, which the
# mutant script places next to this file before it runs the prove task.

[tasks]
prove

[options]
prove: mode prove
prove: depth 12

[engines]
smtbmc yices

[script]
read_slang -D LX_PORTS=8 -D LX_CLASSES=2 -D LX_SLOT_CYCLES=10 --top lx_ucm_grant_source_miter lx_pkg.sv lx_ucm_ppe.sv lx_ucm_arbiter.sv lx_ucm.sv lx_ucm_mutant.sv lx_ucm_grant_source_miter.sv
prep -top lx_ucm_grant_source_miter

[files]
lx_pkg.sv
lx_ucm_ppe.sv
lx_ucm_arbiter.sv
lx_ucm.sv
lx_ucm_mutant.sv
lx_ucm_grant_source_miter.sv
