# =============================================================================
# lx_cred_report_valid.sby : lx_cred equivalence with its mutant
# =============================================================================

# lx_cred_mutant.sv is the mutated copy with its module renamed, which the
# mutant script places next to this file before it runs the prove task.

[tasks]
prove

[options]
prove: mode prove
prove: depth 12

[engines]
smtbmc yices

[script]
read_slang -D LX_PORTS=8 -D LX_CLASSES=1 -D LX_SLOT_CYCLES=10 --top lx_cred_report_valid_miter lx_pkg.sv lx_stage_strobe.sv lx_cred.sv lx_cred_mutant.sv lx_formal_timebase.sv lx_cred_report_valid_miter.sv
prep -top lx_cred_report_valid_miter

[files]
lx_pkg.sv
lx_stage_strobe.sv
lx_cred.sv
lx_cred_mutant.sv
lx_formal_timebase.sv
lx_cred_report_valid_miter.sv
