# =============================================================================
# lx_mcsel.sby : lx_mcsel grant properties at four and eight ports
# =============================================================================

# Both prove tasks are k-induction proofs of depth 14, which spans a whole
# request window from c2 to the merge in the longest slot. The four-port task
# runs in CI, and the eight-port task, whose base case runs for most of half an
# hour, runs in make formal-long. The cover task shows that a merge with grants
# is reached at eight ports, so the proof is not vacuous. Bitwuzla is the
# solver, because Yices stalls on the base case of the root and threshold
# stages.

[tasks]
prove  ports4
prove8 ports8
cover  ports8

[options]
prove: mode prove
prove: depth 14
prove8: mode prove
prove8: depth 14
cover: mode cover
cover: depth 24

[engines]
smtbmc bitwuzla

[script]
ports4: read_slang -D LX_PORTS=4 -D LX_CLASSES=1 -D LX_SLOT_CYCLES=10 --top lx_mcsel_formal lx_pkg.sv lx_mc_popcount.sv lx_mcsel_rank.sv lx_mcsel_pick.sv lx_mcsel_pick_pair.sv lx_mcsel_threshold.sv lx_stage_strobe.sv lx_mcsel.sv lx_formal_timebase.sv lx_mcsel_formal.sv
ports8: read_slang -D LX_PORTS=8 -D LX_CLASSES=1 -D LX_SLOT_CYCLES=10 --top lx_mcsel_formal lx_pkg.sv lx_mc_popcount.sv lx_mcsel_rank.sv lx_mcsel_pick.sv lx_mcsel_pick_pair.sv lx_mcsel_threshold.sv lx_stage_strobe.sv lx_mcsel.sv lx_formal_timebase.sv lx_mcsel_formal.sv
prep -top lx_mcsel_formal

[files]
../rtl/lx_pkg.sv
../rtl/lx_mc_popcount.sv
../rtl/lx_mcsel_rank.sv
../rtl/lx_mcsel_pick.sv
../rtl/lx_mcsel_pick_pair.sv
../rtl/lx_mcsel_threshold.sv
../rtl/lx_stage_strobe.sv
../rtl/lx_mcsel.sv
lx_formal_timebase.sv
lx_mcsel_formal.sv
