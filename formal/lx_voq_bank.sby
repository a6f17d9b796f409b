# =============================================================================
# lx_voq_bank.sby : VOQ bank read-modify-write proof
# =============================================================================

# The prove task is a k-induction of 13 steps, more than one slot of S + 1
# cycles, at four ports and two classes. The cover task reaches a merged entry,
# the same entry in the next slot and a clamp.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 13
cover: mode cover
cover: depth 36

[engines]
smtbmc yices

[script]
read_slang -D LX_PORTS=4 -D LX_CLASSES=2 -D LX_SLOT_CYCLES=10 --top lx_voq_bank_formal lx_pkg.sv lx_ram_1r1w.sv lx_stage_strobe.sv lx_voq_bank.sv lx_formal_timebase.sv lx_voq_bank_formal.sv
prep -top lx_voq_bank_formal

[files]
../rtl/lx_pkg.sv
../rtl/lx_ram_1r1w.sv
../rtl/lx_stage_strobe.sv
../rtl/lx_voq_bank.sv
lx_formal_timebase.sv
lx_voq_bank_formal.sv
