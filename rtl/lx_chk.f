// Bound checkers for simulation, paths relative to this file
chk/lx_chk_timebase.sv
chk/lx_slot_chk.sv
chk/lx_crx_lane_chk.sv
chk/lx_crx_chk.sv
chk/lx_voq_bank_chk.sv
chk/lx_voq_chk.sv
chk/lx_cred_chk.sv
chk/lx_mcib_input_chk.sv
chk/lx_mcib_chk.sv
chk/lx_mcsel_chk.sv
chk/lx_ucm_chk.sv
chk/lx_merge_ref.sv
chk/lx_merge_view.sv
chk/lx_merge_chk.sv
chk/lx_xcfg_plane_chk.sv
chk/lx_xcfg_chk.sv
chk/lx_ctx_port_chk.sv
chk/lx_ctx_chk.sv
chk/lx_csr_chk.sv
chk/lx_cover.sv
