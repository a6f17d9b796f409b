# =============================================================================
# lx_voq_bank_speedup.sby : VOQ bank proof with two grants per input
# =============================================================================

# The same harness as lx_voq_bank.sby at S = 12, where every input has a
# second grant and the bank a fifth operation. The prove task is a
# k-induction of 15 steps, more than one slot of S + 1 cycles. The cover task
# also reaches two grants to one VOQ, a second grant that shares the refreshed
# entry and a clamp of the fifth operation.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 15
cover: mode cover
cover: depth 40

[engines]
smtbmc yices

[script]
read_slang -D LX_PORTS=4 -D LX_CLASSES=2 -D LX_SLOT_CYCLES=12 --top lx_voq_bank_formal lx_pkg.sv lx_ram_1r1w.sv lx_stage_strobe.sv lx_voq_bank.sv lx_formal_timebase.sv lx_voq_bank_formal.sv
prep -top lx_voq_bank_formal

[files]
../rtl/lx_pkg.sv
../rtl/lx_ram_1r1w.sv
../rtl/lx_stage_strobe.sv
../rtl/lx_voq_bank.sv
lx_formal_timebase.sv
lx_voq_bank_formal.sv
