// =============================================================================
// lx_top.sv : Landler-XBS crossbar scheduler top level
// =============================================================================

module lx_top
  import lx_pkg::*;
(
    input  logic                                                   clk,
    input  logic                                                   rst_n,
    input  logic                                                   slot_sync_i,
    input  word_t     [     PORTS-1:0]                             ctl_word_i,
    output word_t     [     PORTS-1:0]                             gnt_word_o,
    output logic      [    PLANES-1:0][PORTS-1:0][WIRE_PORT_W-1:0] xcfg_select_o,
    output port_vec_t [    PLANES-1:0]                             xcfg_parity_o,
    output logic      [    PLANES-1:0]                             xcfg_valid_o,
    input  logic                                                   apb_psel_i,
    input  logic                                                   apb_penable_i,
    input  logic                                                   apb_pwrite_i,
    input  logic      [APB_ADDR_W-1:0]                             apb_paddr_i,
    input  logic      [          31:0]                             apb_pwdata_i,
    input  logic      [           3:0]                             apb_pstrb_i,
    input  logic      [           2:0]                             apb_pprot_i,
    output logic      [          31:0]                             apb_prdata_o,
    output logic                                                   apb_pready_o,
    output logic                                                   apb_pslverr_o,
    output logic                                                   irq_o
);

  // ---------------------------------------------------------------------------
  // Reset release
  // ---------------------------------------------------------------------------
  logic core_rst_n;

  lx_rst_sync u_rst_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .sync_rst_n(core_rst_n)
  );

  // ---------------------------------------------------------------------------
  // Unit connections
  // ---------------------------------------------------------------------------
  lx_cfg_t                                           csr_all_cfg_ahead;
  logic                                              csr_merge_rise_ahead;

  lx_timebase_t                                      slot_all_timebase;
  lx_timebase_t                                      slot_all_ahead;
  logic           [          DELAY_W-1:0]            slot_all_delay;
  lx_turn_t                                          slot_all_turn_ahead;
  lx_turn_t                                          slot_all_turn;
  offset_t        [            PORTS-1:0]            slot_ctx_offset;
  logic           [DATA_SLOT_DELAY_W-1:0]            slot_ctx_ds_cycles;
  logic                                              slot_xcfg_prelaunch;
  slot_t                                             slot_xcfg_data_slot;
  logic                                              slot_csr_wait_sync;
  logic                                              slot_csr_sync_lost;
  logic                                              slot_csr_slewing;
  logic                                              slot_csr_resync_event;
  logic                                              slot_csr_sync_loss_event;

  lx_update_t     [            PORTS-1:0]            crx_all_update;
  port_vec_t                                         crx_all_live;
  cycle_t         [            PORTS-1:0]            crx_csr_phase;
  port_vec_t                                         crx_csr_phase_valid;
  logic           [      LANE_EVENTS-1:0][PORTS-1:0] crx_csr_event;

  voq_row_t       [            PORTS-1:0]            voq_ucm_request;
  voq_row_t       [            PORTS-1:0]            voq_ucm_request_second;
  logic                                              voq_csr_init_busy;
  logic           [                  1:0][PORTS-1:0] voq_csr_event;

  port_vec_t                                         cred_all_in_mask;
  port_vec_t                                         cred_ucm_in_mask_next;
  port_vec_t                                         cred_all_out_mask;
  port_vec_t                                         cred_all_out_mask_second;
  port_vec_t      [         SUBSLOTS-1:0]            cred_all_in_match;
  port_vec_t      [         SUBSLOTS-1:0]            cred_ucm_in_match_next;
  port_vec_t      [         SUBSLOTS-1:0]            cred_all_out_match;
  logic           [                  1:0][PORTS-1:0] cred_csr_event;

  lx_mc_request_t [            PORTS-1:0]            mcib_mcsel_request;
  lx_mc_status_t  [            PORTS-1:0]            mcib_ctx_status;
  port_vec_t                                         mcib_csr_event;

  port_vec_t      [         SUBSLOTS-1:0][PORTS-1:0] mcsel_merge_grant;
  lx_uc_match_t   [         SUBSLOTS-1:0][PORTS-1:0] ucm_merge_match;
  port_vec_t      [         SUBSLOTS-1:0]            ucm_merge_taken;

  lx_match_info_t                                    merge_all_info;
  lx_in_grant_t   [            PORTS-1:0]            merge_all_in_grant;
  lx_out_grant_t  [         SUBSLOTS-1:0][PORTS-1:0] merge_all_out_grant;
  port_vec_t      [         SUBSLOTS-1:0]            merge_all_idle;
  port_vec_t                                         merge_all_live;
  slot_t                                             merge_csr_reserved;

  port_vec_t                                         ctx_csr_event;

  // ---------------------------------------------------------------------------
  // Slot timebase
  // ---------------------------------------------------------------------------
  lx_slot u_slot (
      .clk                     (clk),
      .rst_n                   (core_rst_n),
      .slot_sync_i             (slot_sync_i),
      .csr_all_cfg_ahead       (csr_all_cfg_ahead),
      .slot_all_timebase       (slot_all_timebase),
      .slot_all_ahead          (slot_all_ahead),
      .slot_all_delay          (slot_all_delay),
      .slot_all_turn_ahead     (slot_all_turn_ahead),
      .slot_all_turn           (slot_all_turn),
      .slot_ctx_offset         (slot_ctx_offset),
      .slot_ctx_ds_cycles      (slot_ctx_ds_cycles),
      .slot_xcfg_prelaunch     (slot_xcfg_prelaunch),
      .slot_xcfg_data_slot     (slot_xcfg_data_slot),
      .slot_csr_wait_sync      (slot_csr_wait_sync),
      .slot_csr_sync_lost      (slot_csr_sync_lost),
      .slot_csr_slewing        (slot_csr_slewing),
      .slot_csr_resync_event   (slot_csr_resync_event),
      .slot_csr_sync_loss_event(slot_csr_sync_loss_event)
  );

  // ---------------------------------------------------------------------------
  // Control receive
  // ---------------------------------------------------------------------------
  lx_crx u_crx (
      .clk                (clk),
      .rst_n              (core_rst_n),
      .slot_all_timebase  (slot_all_timebase),
      .slot_all_ahead     (slot_all_ahead),
      .csr_all_cfg_ahead  (csr_all_cfg_ahead),
      .ctl_word_i         (ctl_word_i),
      .crx_all_update     (crx_all_update),
      .crx_all_live       (crx_all_live),
      .crx_csr_phase      (crx_csr_phase),
      .crx_csr_phase_valid(crx_csr_phase_valid),
      .crx_csr_event      (crx_csr_event)
  );

  // ---------------------------------------------------------------------------
  // Request state and credits
  // ---------------------------------------------------------------------------
  lx_voq u_voq (
      .clk                   (clk),
      .rst_n                 (core_rst_n),
      .slot_all_timebase     (slot_all_timebase),
      .slot_all_ahead        (slot_all_ahead),
      .crx_all_update        (crx_all_update),
      .merge_all_info        (merge_all_info),
      .merge_all_in_grant    (merge_all_in_grant),
      .voq_ucm_request       (voq_ucm_request),
      .voq_ucm_request_second(voq_ucm_request_second),
      .voq_csr_init_busy     (voq_csr_init_busy),
      .voq_csr_event         (voq_csr_event)
  );

  lx_cred u_cred (
      .clk                     (clk),
      .rst_n                   (core_rst_n),
      .slot_all_ahead          (slot_all_ahead),
      .slot_all_turn_ahead     (slot_all_turn_ahead),
      .csr_all_cfg_ahead       (csr_all_cfg_ahead),
      .crx_all_update          (crx_all_update),
      .crx_all_live            (crx_all_live),
      .merge_all_info          (merge_all_info),
      .merge_all_out_grant     (merge_all_out_grant),
      .cred_all_in_mask        (cred_all_in_mask),
      .cred_ucm_in_mask_next   (cred_ucm_in_mask_next),
      .cred_all_out_mask       (cred_all_out_mask),
      .cred_all_out_mask_second(cred_all_out_mask_second),
      .cred_all_in_match       (cred_all_in_match),
      .cred_ucm_in_match_next  (cred_ucm_in_match_next),
      .cred_all_out_match      (cred_all_out_match),
      .cred_csr_event          (cred_csr_event)
  );

  // ---------------------------------------------------------------------------
  // Multicast
  // ---------------------------------------------------------------------------
  lx_mcib u_mcib (
      .clk               (clk),
      .rst_n             (core_rst_n),
      .slot_all_ahead    (slot_all_ahead),
      .csr_all_cfg_ahead (csr_all_cfg_ahead),
      .crx_all_update    (crx_all_update),
      .cred_all_in_mask  (cred_all_in_mask),
      .cred_all_out_mask (cred_all_out_mask),
      .merge_all_info    (merge_all_info),
      .merge_all_in_grant(merge_all_in_grant),
      .mcib_mcsel_request(mcib_mcsel_request),
      .mcib_ctx_status   (mcib_ctx_status),
      .mcib_csr_event    (mcib_csr_event)
  );

  lx_mcsel u_mcsel (
      .clk                     (clk),
      .rst_n                   (core_rst_n),
      .slot_all_ahead          (slot_all_ahead),
      .csr_all_cfg_ahead       (csr_all_cfg_ahead),
      .mcib_mcsel_request      (mcib_mcsel_request),
      .cred_all_out_mask_second(cred_all_out_mask_second),
      .mcsel_merge_grant       (mcsel_merge_grant)
  );

  // ---------------------------------------------------------------------------
  // Unicast matching and merge
  // ---------------------------------------------------------------------------
  lx_ucm u_ucm (
      .clk                     (clk),
      .rst_n                   (core_rst_n),
      .slot_all_ahead          (slot_all_ahead),
      .csr_all_cfg_ahead       (csr_all_cfg_ahead),
      .voq_ucm_request         (voq_ucm_request),
      .voq_ucm_request_second  (voq_ucm_request_second),
      .cred_all_out_mask_second(cred_all_out_mask_second),
      .cred_ucm_in_mask_next   (cred_ucm_in_mask_next),
      .cred_all_out_mask       (cred_all_out_mask),
      .slot_all_turn           (slot_all_turn),
      .cred_ucm_in_match_next  (cred_ucm_in_match_next),
      .cred_all_in_match       (cred_all_in_match),
      .cred_all_out_match      (cred_all_out_match),
      .merge_all_info          (merge_all_info),
      .merge_all_in_grant      (merge_all_in_grant),
      .merge_all_out_grant     (merge_all_out_grant),
      .ucm_merge_match         (ucm_merge_match),
      .ucm_merge_taken         (ucm_merge_taken)
  );

  lx_merge u_merge (
      .clk                     (clk),
      .rst_n                   (core_rst_n),
      .slot_all_timebase       (slot_all_timebase),
      .slot_all_ahead          (slot_all_ahead),
      .csr_all_cfg_ahead       (csr_all_cfg_ahead),
      .slot_all_delay          (slot_all_delay),
      .csr_merge_rise_ahead    (csr_merge_rise_ahead),
      .slot_all_turn_ahead     (slot_all_turn_ahead),
      .cred_all_in_match       (cred_all_in_match),
      .cred_all_out_match      (cred_all_out_match),
      .ucm_merge_match         (ucm_merge_match),
      .ucm_merge_taken         (ucm_merge_taken),
      .mcsel_merge_grant       (mcsel_merge_grant),
      .cred_all_out_mask_second(cred_all_out_mask_second),
      .cred_all_in_mask        (cred_all_in_mask),
      .cred_all_out_mask       (cred_all_out_mask),
      .crx_all_live            (crx_all_live),
      .merge_all_info          (merge_all_info),
      .merge_all_in_grant      (merge_all_in_grant),
      .merge_all_out_grant     (merge_all_out_grant),
      .merge_all_idle          (merge_all_idle),
      .merge_all_live          (merge_all_live),
      .merge_csr_reserved      (merge_csr_reserved)
  );

  // ---------------------------------------------------------------------------
  // Crossbar configuration and grant links
  // ---------------------------------------------------------------------------
  lx_xcfg u_xcfg (
      .clk                (clk),
      .rst_n              (core_rst_n),
      .slot_all_ahead     (slot_all_ahead),
      .slot_xcfg_prelaunch(slot_xcfg_prelaunch),
      .slot_xcfg_data_slot(slot_xcfg_data_slot),
      .csr_all_cfg_ahead  (csr_all_cfg_ahead),
      .merge_all_info     (merge_all_info),
      .merge_all_out_grant(merge_all_out_grant),
      .merge_all_idle     (merge_all_idle),
      .xcfg_select_o      (xcfg_select_o),
      .xcfg_parity_o      (xcfg_parity_o),
      .xcfg_valid_o       (xcfg_valid_o)
  );

  lx_ctx u_ctx (
      .clk               (clk),
      .rst_n             (core_rst_n),
      .slot_all_ahead    (slot_all_ahead),
      .slot_ctx_offset   (slot_ctx_offset),
      .slot_ctx_ds_cycles(slot_ctx_ds_cycles),
      .merge_all_info    (merge_all_info),
      .merge_all_in_grant(merge_all_in_grant),
      .merge_all_live    (merge_all_live),
      .mcib_ctx_status   (mcib_ctx_status),
      .crx_all_update    (crx_all_update),
      .gnt_word_o        (gnt_word_o),
      .ctx_csr_event     (ctx_csr_event)
  );

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  lx_csr u_csr (
      .clk                     (clk),
      .rst_n                   (core_rst_n),
      .slot_all_timebase       (slot_all_timebase),
      .slot_csr_wait_sync      (slot_csr_wait_sync),
      .slot_csr_sync_lost      (slot_csr_sync_lost),
      .slot_csr_slewing        (slot_csr_slewing),
      .merge_csr_reserved      (merge_csr_reserved),
      .voq_csr_init_busy       (voq_csr_init_busy),
      .apb_psel_i              (apb_psel_i),
      .apb_penable_i           (apb_penable_i),
      .apb_pwrite_i            (apb_pwrite_i),
      .apb_paddr_i             (apb_paddr_i),
      .apb_pwdata_i            (apb_pwdata_i),
      .apb_pstrb_i             (apb_pstrb_i),
      .apb_pprot_i             (apb_pprot_i),
      .crx_csr_event           (crx_csr_event),
      .voq_csr_event           (voq_csr_event),
      .cred_csr_event          (cred_csr_event),
      .mcib_csr_event          (mcib_csr_event),
      .slot_csr_resync_event   (slot_csr_resync_event),
      .slot_csr_sync_loss_event(slot_csr_sync_loss_event),
      .ctx_csr_event           (ctx_csr_event),
      .crx_csr_phase           (crx_csr_phase),
      .crx_csr_phase_valid     (crx_csr_phase_valid),
      .merge_all_info          (merge_all_info),
      .merge_all_out_grant     (merge_all_out_grant),
      .csr_all_cfg_ahead       (csr_all_cfg_ahead),
      .csr_merge_rise_ahead    (csr_merge_rise_ahead),
      .apb_prdata_o            (apb_prdata_o),
      .apb_pready_o            (apb_pready_o),
      .apb_pslverr_o           (apb_pslverr_o),
      .irq_o                   (irq_o)
  );

endmodule
