# =============================================================================
# lx_xcfg_lowest_idle.sby : lx_xcfg equivalence with its mutant
# =============================================================================

# lx_xcfg_mutant.sv is the mutated copy with its module renamed, which the
# mutant script places next to this file before it runs the prove task.

[tasks]
prove

[options]
prove: mode prove
prove: depth 12

[engines]
smtbmc yices

[script]
read_slang -D LX_PORTS=8 -D LX_CLASSES=1 -D LX_SLOT_CYCLES=10 --top lx_xcfg_lowest_idle_miter lx_pkg.sv lx_xcfg.sv lx_xcfg_mutant.sv lx_xcfg_lowest_idle_miter.sv
prep -top lx_xcfg_lowest_idle_miter

[files]
lx_pkg.sv
lx_xcfg.sv
lx_xcfg_mutant.sv
lx_xcfg_lowest_idle_miter.sv
