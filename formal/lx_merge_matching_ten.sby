# =============================================================================
# lx_merge_matching_ten.sby : lx_merge final matching in ten-cycle slots
# =============================================================================

# The properties of lx_merge_matching.sby at eight ports and S = 10, where the
# mode does not exist, SPEEDUP is tied low and the merge keeps one sub-slot.
# The cover task reaches a mixed matching.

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
read_slang -D LX_PORTS=8 -D LX_CLASSES=4 -D LX_SLOT_CYCLES=10 -D LX_MERGE_MATCHING --top lx_merge_formal lx_pkg.sv lx_stage_strobe.sv lx_merge_place.sv lx_merge.sv lx_merge_ref.sv lx_merge_view.sv lx_formal_timebase.sv lx_merge_formal.sv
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
