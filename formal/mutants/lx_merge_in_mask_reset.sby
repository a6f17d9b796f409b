# =============================================================================
# lx_merge_in_mask_reset.sby : lx_merge equivalence with its mutant
# =============================================================================

# lx_merge_mutant.sv is the mutated copy with its module renamed, which the
# mutant script places next to this file before it runs the prove task. The
# lx_merge harness drives both copies with its timebase and input rules. Its
# own assertions are proved by lx_merge.sby and are removed here, selected by
# source file because read_slang flattens the miter. The state of the two
# copies is compared register by register, so a k-induction proof of depth 4
# is complete. PDR on a miter that compared only the outputs was still
# undecided after 20 minutes.

[tasks]
prove

[options]
prove: mode prove
prove: depth 4

[engines]
smtbmc yices

[script]
read_slang -D LX_PORTS=8 -D LX_CLASSES=1 -D LX_SLOT_CYCLES=12 --top lx_merge_in_mask_reset_miter lx_pkg.sv lx_stage_strobe.sv lx_merge_place.sv lx_merge.sv lx_merge_mutant.sv lx_formal_timebase.sv lx_merge_formal.sv lx_merge_in_mask_reset_miter.sv
prep -top lx_merge_in_mask_reset_miter
chformal -assert -cover -remove a:src=lx_merge_formal.sv:*

[files]
lx_pkg.sv
lx_stage_strobe.sv
lx_merge_place.sv
lx_merge.sv
lx_merge_mutant.sv
lx_formal_timebase.sv
lx_merge_formal.sv
lx_merge_in_mask_reset_miter.sv
