# =============================================================================
# lx_merge_planes.sby : lx_merge final matching with two planes
# =============================================================================

# Four ports, two planes and S = 12. SPEEDUP is free until the first
# boundary, so K = 1 and K = 2 are both proved, and the turn and the masks of
# each matching are free inputs. Besides the properties of
# lx_merge_matching.sby this proves that a matching without a working plane
# carries no grant. The cover task reaches a pick moved to matching 1 in a
# multicast-first slot.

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
read_slang -D LX_PORTS=4 -D LX_CLASSES=1 -D LX_SLOT_CYCLES=12 -D LX_PLANES=2 -D LX_MERGE_MATCHING --top lx_merge_formal lx_pkg.sv lx_stage_strobe.sv lx_merge_place.sv lx_merge.sv lx_merge_ref.sv lx_merge_view.sv lx_formal_timebase.sv lx_merge_formal.sv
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
