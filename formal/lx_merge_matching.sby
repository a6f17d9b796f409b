# =============================================================================
# lx_merge_matching.sby : lx_merge final matching per sub-slot
# =============================================================================

# Eight ports and S = 12, where the speedup mode exists. SPEEDUP is free until
# the first boundary, so both modes are proved. The final matching is loaded
# in the merge cycle and held, so a k-induction proof of depth 4 is complete.
# Bitwuzla proves it in seconds. Yices took minutes per step after the first
# merge, and PDR left the sub-slot properties open after fifteen minutes. The
# cover task reaches a mixed matching, both sub-slots of one input and a
# heavier pick moved to sub-slot 1.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 28

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -D LX_PORTS=8 -D LX_CLASSES=4 -D LX_SLOT_CYCLES=12 -D LX_MERGE_MATCHING --top lx_merge_formal lx_pkg.sv lx_stage_strobe.sv lx_merge_place.sv lx_merge.sv lx_merge_ref.sv lx_merge_view.sv lx_formal_timebase.sv lx_merge_formal.sv
prep -top lx_merge_formal

[files]
../rtl/lx_pkg.sv
../rtl/lx_stage_strobe.sv
../rtl/lx_merge_place.sv
../rtl/lx_merge.sv
../rtl/chk/lx_merge_ref.sv
../rtl/chk/lx_merge_view.sv
lx_formal_timebase.sv
lx_merge_formal.sv
