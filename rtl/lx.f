// Synthesizable sources, package first, paths relative to this file
lx_pkg.sv
lx_sync.sv
lx_rst_sync.sv
lx_ram_1r1w.sv
lx_stage_strobe.sv
lx_slot.sv
lx_crx_lane.sv
lx_crx.sv
lx_voq_hist.sv
lx_voq_bank.sv
lx_voq.sv
lx_cred.sv
lx_mc_popcount.sv
lx_mcib_input.sv
lx_mcib.sv
lx_mcsel_rank.sv
lx_mcsel_pick.sv
lx_mcsel_pick_pair.sv
lx_mcsel_threshold.sv
lx_mcsel.sv
lx_ucm_ppe.sv
lx_ucm_arbiter.sv
lx_ucm.sv
lx_merge_place.sv
lx_merge.sv
lx_xcfg.sv
lx_ctx_port.sv
lx_ctx.sv
lx_csr_counter.sv
lx_csr_plane.sv
lx_csr.sv
lx_top.sv
