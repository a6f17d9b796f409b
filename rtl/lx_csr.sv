// =============================================================================
// lx_csr.sv : APB4 registers, commit staging, counters and interrupt
// =============================================================================

module lx_csr
  import lx_pkg::*;
(
    input  logic                                          clk,
    input  logic                                          rst_n,
    // Only last, running and slot are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  lx_timebase_t                                  slot_all_timebase,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                          slot_csr_wait_sync,
    input  logic                                          slot_csr_sync_lost,
    input  logic                                          slot_csr_slewing,
    input  slot_t                                         merge_csr_reserved,
    input  logic                                          voq_csr_init_busy,
    input  logic                                          apb_psel_i,
    input  logic                                          apb_penable_i,
    input  logic                                          apb_pwrite_i,
    // PADDR 1:0 is ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic           [   APB_ADDR_W-1:0]            apb_paddr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  word_t                                         apb_pwdata_i,
    input  logic           [ APB_STROBE_W-1:0]            apb_pstrb_i,
    input  logic           [   APB_PROT_W-1:0]            apb_pprot_i,
    input  logic           [  LANE_EVENTS-1:0][PORTS-1:0] crx_csr_event,
    input  logic           [   VOQ_EVENTS-1:0][PORTS-1:0] voq_csr_event,
    input  logic           [CREDIT_EVENTS-1:0][PORTS-1:0] cred_csr_event,
    input  port_vec_t                                     mcib_csr_event,
    input  logic                                          slot_csr_resync_event,
    input  logic                                          slot_csr_sync_loss_event,
    input  port_vec_t                                     ctx_csr_event,
    input  cycle_t         [        PORTS-1:0]            crx_csr_phase,
    input  port_vec_t                                     crx_csr_phase_valid,
    // Read only with PLANES > 1
    /* verilator lint_off UNUSEDSIGNAL */
    input  lx_match_info_t                                merge_all_info,
    input  lx_out_grant_t  [     SUBSLOTS-1:0][PORTS-1:0] merge_all_out_grant,
    /* verilator lint_on UNUSEDSIGNAL */
    output lx_cfg_t                                       csr_all_cfg_ahead,
    output logic                                          csr_merge_rise_ahead,
    output word_t                                         apb_prdata_o,
    output logic                                          apb_pready_o,
    output logic                                          apb_pslverr_o,
    output logic                                          irq_o
);

  // ---------------------------------------------------------------------------
  // Local constants
  // ---------------------------------------------------------------------------
  localparam int unsigned BYTE_OFFSET_W = $clog2(APB_STROBE_W);
  localparam int unsigned WORD_INDEX_W = APB_ADDR_W - BYTE_OFFSET_W;
  localparam int unsigned COUNTER_INDEX_W = $clog2(EVENTS);
  localparam int unsigned COUNTER_BLOCK_LSB = BYTE_OFFSET_W + COUNTER_INDEX_W;
  localparam int unsigned PORT_BLOCK_LSB = BYTE_OFFSET_W + WIRE_PORT_W;
  localparam int unsigned ENABLE_W = 2 * WORD_W;

  // Event order of lx_voq and lx_cred
  localparam int unsigned VOQ_REFRESH_DROP = 0;
  localparam int unsigned VOQ_CLAMP = 1;
  localparam int unsigned CREDIT_DROP = 0;
  localparam int unsigned CREDIT_CLIP = 1;

  // ---------------------------------------------------------------------------
  // Address decode
  // ---------------------------------------------------------------------------
  logic [   WORD_INDEX_W-1:0] word_index;
  logic                       is_ctrl;
  logic                       is_commit;
  logic                       is_sync_ctrl;
  logic                       is_timing;
  logic                       is_mc_ctrl;
  logic                       is_restart_ctrl;
  logic                       is_mode;
  logic                       is_in_enable_lo;
  logic                       is_in_enable_hi;
  logic                       is_out_enable_lo;
  logic                       is_out_enable_hi;
  logic                       is_int_status;
  logic                       is_int_enable;
  logic [COUNTER_INDEX_W-1:0] counter_index;
  logic [    WIRE_PORT_W-1:0] port_index;

  assign word_index       = apb_paddr_i[APB_ADDR_W-1:BYTE_OFFSET_W];
  assign is_ctrl          = (word_index == REG_CTRL[APB_ADDR_W-1:BYTE_OFFSET_W]);
  assign is_commit        = (word_index == REG_COMMIT[APB_ADDR_W-1:BYTE_OFFSET_W]);
  assign is_sync_ctrl     = (word_index == REG_SYNC_CTRL[APB_ADDR_W-1:BYTE_OFFSET_W]);
  assign is_timing        = (word_index == REG_TIMING[APB_ADDR_W-1:BYTE_OFFSET_W]);
  assign is_mc_ctrl       = (word_index == REG_MC_CTRL[APB_ADDR_W-1:BYTE_OFFSET_W]);
  assign is_restart_ctrl  = (word_index == REG_RESTART_CTRL[APB_ADDR_W-1:BYTE_OFFSET_W]);
  assign is_mode          = (word_index == REG_MODE[APB_ADDR_W-1:BYTE_OFFSET_W]);
  assign is_in_enable_lo  = (word_index == REG_IN_ENABLE_LO[APB_ADDR_W-1:BYTE_OFFSET_W]);
  assign is_in_enable_hi  = (word_index == REG_IN_ENABLE_HI[APB_ADDR_W-1:BYTE_OFFSET_W]);
  assign is_out_enable_lo = (word_index == REG_OUT_ENABLE_LO[APB_ADDR_W-1:BYTE_OFFSET_W]);
  assign is_out_enable_hi = (word_index == REG_OUT_ENABLE_HI[APB_ADDR_W-1:BYTE_OFFSET_W]);
  assign is_int_status    = (word_index == REG_INT_STATUS[APB_ADDR_W-1:BYTE_OFFSET_W]);
  assign is_int_enable    = (word_index == REG_INT_ENABLE[APB_ADDR_W-1:BYTE_OFFSET_W]);
  assign counter_index    = apb_paddr_i[BYTE_OFFSET_W+:COUNTER_INDEX_W];
  assign port_index       = apb_paddr_i[BYTE_OFFSET_W+:WIRE_PORT_W];

  // Arrays and register groups
  logic is_counter;
  logic plane_staged;
  logic plane_mapped;
  logic is_offset;
  logic is_phase;
  logic is_fixed;
  logic is_staged;
  logic is_mapped;

  assign is_counter = (apb_paddr_i[APB_ADDR_W-1:COUNTER_BLOCK_LSB]
                       == REG_COUNTER_BASE[APB_ADDR_W-1:COUNTER_BLOCK_LSB])
                    && (counter_index < COUNTER_INDEX_W'(EVENTS));
  assign is_offset  = (apb_paddr_i[APB_ADDR_W-1:PORT_BLOCK_LSB]
                       == REG_OFFSET_BASE[APB_ADDR_W-1:PORT_BLOCK_LSB])
                    && (int'(port_index) < PORTS);
  assign is_phase   = (apb_paddr_i[APB_ADDR_W-1:PORT_BLOCK_LSB]
                       == REG_PHASE_BASE[APB_ADDR_W-1:PORT_BLOCK_LSB])
                    && (int'(port_index) < PORTS);
  assign is_fixed   = (word_index == REG_ID[APB_ADDR_W-1:BYTE_OFFSET_W])
                    || (word_index == REG_BUILD[APB_ADDR_W-1:BYTE_OFFSET_W])
                    || (word_index == REG_STATUS[APB_ADDR_W-1:BYTE_OFFSET_W])
                    || (word_index == REG_SLOT[APB_ADDR_W-1:BYTE_OFFSET_W]);
  assign is_staged  = is_ctrl || is_sync_ctrl || is_timing || is_mc_ctrl || is_restart_ctrl
                    || is_in_enable_lo || is_in_enable_hi || is_out_enable_lo
                    || is_out_enable_hi || is_offset || plane_staged;
  assign is_mapped  = is_staged || is_commit || is_fixed || is_mode || is_int_status
                    || is_int_enable || is_counter || is_phase || plane_mapped;

  // ---------------------------------------------------------------------------
  // Handshake
  // ---------------------------------------------------------------------------
  logic  ready_q;
  logic  ready_d;
  logic  error_q;
  word_t read_data_q;
  word_t read_value;
  logic  commit_pending_q;
  logic  commit_pending_d;
  logic  complete;
  logic  write_done;

  assign complete   = apb_psel_i && apb_penable_i && ready_q;
  assign write_done = complete && apb_pwrite_i;

  // PREADY is decided one cycle ahead. A write that would join a commit still pending in the
  // next cycle is held until the boundary, and a read takes one wait state to sample its data.
  logic hold;

  assign hold = commit_pending_d && apb_pwrite_i && (is_staged || is_commit);
  assign ready_d = apb_psel_i && !complete && !voq_csr_init_busy && !hold
                 && (apb_pwrite_i || apb_penable_i);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q     <= 1'b0;
      error_q     <= 1'b0;
      read_data_q <= '0;
    end else begin
      ready_q     <= ready_d;
      error_q     <= ready_d && !is_mapped;
      read_data_q <= (ready_d && !apb_pwrite_i) ? read_value : '0;
    end
  end

  assign apb_pready_o  = ready_q;
  assign apb_pslverr_o = error_q;
  assign apb_prdata_o  = read_data_q;

  // ---------------------------------------------------------------------------
  // Byte-strobe merge
  // ---------------------------------------------------------------------------
  word_t strobe_mask;

  always_comb begin
    for (int lane = 0; lane < APB_STROBE_W; lane++) begin
      strobe_mask[lane*BYTE_W+:BYTE_W] = {BYTE_W{apb_pstrb_i[lane]}};
    end
  end

  function automatic word_t merge_write(input word_t old_value);
    return (old_value & ~strobe_mask) | (apb_pwdata_i & strobe_mask);
  endfunction

  // ---------------------------------------------------------------------------
  // Staged registers
  // ---------------------------------------------------------------------------
  logic                               stage_enable_q;
  logic    [    SYNC_TOLERANCE_W-1:0] stage_tolerance_q;
  logic    [      SYNC_CONFIRM_W-1:0] stage_confirm_q;
  logic    [         SYNC_LOSS_W-1:0] stage_loss_q;
  logic    [             DELAY_W-1:0] stage_delay_q;
  logic    [              LEAD_W-1:0] stage_lead_q;
  logic    [              MC_J_W-1:0] stage_mc_j_q;
  logic    [WEIGHT_COEFFICIENT_W-1:0] stage_weight_a_q;
  logic    [WEIGHT_COEFFICIENT_W-1:0] stage_weight_f_q;
  logic    [          MC_SLOTS_W-1:0] stage_mc_slots_q;
  logic    [       QUIET_SLOTS_W-1:0] stage_quiet_slots_q;
  logic    [            ENABLE_W-1:0] stage_in_enable_q;
  logic    [            ENABLE_W-1:0] stage_out_enable_q;
  offset_t [               PORTS-1:0] stage_offset_q;
  logic    [            ENABLE_W-1:0] port_exists;

  // Enable bits of existing ports
  always_comb begin
    port_exists = '0;
    port_exists[PORTS-1:0] = '1;
  end

  word_t sync_ctrl_value;
  word_t timing_value;
  word_t mc_ctrl_value;

  // Register words
  always_comb begin
    sync_ctrl_value                                            = '0;
    sync_ctrl_value[SYNC_CTRL_TOLERANCE_LSB+:SYNC_TOLERANCE_W] = stage_tolerance_q;
    sync_ctrl_value[SYNC_CTRL_CONFIRM_LSB+:SYNC_CONFIRM_W]     = stage_confirm_q;
    sync_ctrl_value[SYNC_CTRL_LOSS_LSB+:SYNC_LOSS_W]           = stage_loss_q;

    timing_value                                               = '0;
    timing_value[TIMING_CFG_DELAY_LSB+:DELAY_W]                = stage_delay_q;
    timing_value[TIMING_CFG_LEAD_LSB+:LEAD_W]                  = stage_lead_q;

    mc_ctrl_value                                              = '0;
    mc_ctrl_value[MC_CTRL_MC_J_LSB+:MC_J_W]                    = stage_mc_j_q;
    mc_ctrl_value[MC_CTRL_WEIGHT_A_LSB+:WEIGHT_COEFFICIENT_W]  = stage_weight_a_q;
    mc_ctrl_value[MC_CTRL_WEIGHT_F_LSB+:WEIGHT_COEFFICIENT_W]  = stage_weight_f_q;
    mc_ctrl_value[MC_CTRL_MC_SLOTS_LSB+:MC_SLOTS_W]            = stage_mc_slots_q;
  end

  // Only the field bits of the merged words are stored
  /* verilator lint_off UNUSEDSIGNAL */
  word_t sync_ctrl_next;
  word_t timing_next;
  word_t mc_ctrl_next;
  /* verilator lint_on UNUSEDSIGNAL */

  assign sync_ctrl_next = merge_write(sync_ctrl_value);
  assign timing_next    = merge_write(timing_value);
  assign mc_ctrl_next   = merge_write(mc_ctrl_value);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_enable_q      <= 1'b0;
      stage_tolerance_q   <= RESET_SYNC_TOLERANCE;
      stage_confirm_q     <= RESET_SYNC_CONFIRM;
      stage_loss_q        <= RESET_SYNC_LOSS;
      stage_delay_q       <= RESET_CFG_DELAY;
      stage_lead_q        <= RESET_CFG_LEAD;
      stage_mc_j_q        <= RESET_MC_J;
      stage_weight_a_q    <= RESET_WEIGHT_A;
      stage_weight_f_q    <= RESET_WEIGHT_F;
      stage_mc_slots_q    <= RESET_MC_SLOTS;
      stage_quiet_slots_q <= RESET_QUIET_SLOTS;
      stage_in_enable_q   <= port_exists;
      stage_out_enable_q  <= port_exists;
    end else if (write_done) begin
      if (is_ctrl && apb_pstrb_i[CTRL_ENABLE_BIT/BYTE_W]) begin
        stage_enable_q <= apb_pwdata_i[CTRL_ENABLE_BIT];
      end
      if (is_sync_ctrl) begin
        stage_tolerance_q <= sync_ctrl_next[SYNC_CTRL_TOLERANCE_LSB+:SYNC_TOLERANCE_W];
        stage_confirm_q   <= sync_ctrl_next[SYNC_CTRL_CONFIRM_LSB+:SYNC_CONFIRM_W];
        stage_loss_q      <= sync_ctrl_next[SYNC_CTRL_LOSS_LSB+:SYNC_LOSS_W];
      end
      if (is_timing) begin
        stage_delay_q <= timing_next[TIMING_CFG_DELAY_LSB+:DELAY_W];
        stage_lead_q  <= timing_next[TIMING_CFG_LEAD_LSB+:LEAD_W];
      end
      if (is_mc_ctrl) begin
        stage_mc_j_q     <= mc_ctrl_next[MC_CTRL_MC_J_LSB+:MC_J_W];
        stage_weight_a_q <= mc_ctrl_next[MC_CTRL_WEIGHT_A_LSB+:WEIGHT_COEFFICIENT_W];
        stage_weight_f_q <= mc_ctrl_next[MC_CTRL_WEIGHT_F_LSB+:WEIGHT_COEFFICIENT_W];
        stage_mc_slots_q <= mc_ctrl_next[MC_CTRL_MC_SLOTS_LSB+:MC_SLOTS_W];
      end
      if (is_restart_ctrl && apb_pstrb_i[RESTART_CTRL_QUIET_LSB/BYTE_W]) begin
        stage_quiet_slots_q <= apb_pwdata_i[RESTART_CTRL_QUIET_LSB+:QUIET_SLOTS_W];
      end
      if (is_in_enable_lo) begin
        stage_in_enable_q[WORD_W-1:0] <= merge_write(stage_in_enable_q[WORD_W-1:0]) &
            port_exists[WORD_W-1:0];
      end
      if (is_in_enable_hi) begin
        stage_in_enable_q[ENABLE_W-1:WORD_W] <= merge_write(stage_in_enable_q[ENABLE_W-1:WORD_W]) &
            port_exists[ENABLE_W-1:WORD_W];
      end
      if (is_out_enable_lo) begin
        stage_out_enable_q[WORD_W-1:0] <= merge_write(stage_out_enable_q[WORD_W-1:0]) &
            port_exists[WORD_W-1:0];
      end
      if (is_out_enable_hi) begin
        stage_out_enable_q[ENABLE_W-1:WORD_W] <=
            merge_write(stage_out_enable_q[ENABLE_W-1:WORD_W]) & port_exists[ENABLE_W-1:WORD_W];
      end
    end
  end

  for (genvar port = 0; port < PORTS; port++) begin : g_offset
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stage_offset_q[port] <= '0;
      end else if (write_done && is_offset && (port_index == WIRE_PORT_W'(port))
                   && apb_pstrb_i[LAUNCH_OFFSET_LSB/BYTE_W]) begin
        stage_offset_q[port] <= apb_pwdata_i[LAUNCH_OFFSET_LSB+:OFFSET_W];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Plane registers
  // ---------------------------------------------------------------------------
  plane_vec_t                stage_plane_enable;
  lane_enable_t              stage_tx_lane;
  lane_enable_t              stage_rx_lane;
  word_t                     plane_read_value;
  port_vec_t    [PLANES-1:0] plane_event;
  // Read only with PLANES > 1
  /* verilator lint_off UNUSEDSIGNAL */
  logic                      speedup_acting;
  /* verilator lint_on UNUSEDSIGNAL */

  if (PLANES > 1) begin : g_planes
    lx_csr_plane u_plane (
        .clk                (clk),
        .rst_n              (rst_n),
        .slot_all_timebase  (slot_all_timebase),
        .apb_paddr_i        (apb_paddr_i),
        .apb_pwdata_i       (apb_pwdata_i),
        .apb_pstrb_i        (apb_pstrb_i),
        .write_done         (write_done),
        .speedup            (speedup_acting),
        .merge_all_info     (merge_all_info),
        .merge_all_out_grant(merge_all_out_grant),
        .plane_staged       (plane_staged),
        .plane_mapped       (plane_mapped),
        .plane_read_value   (plane_read_value),
        .stage_plane_enable (stage_plane_enable),
        .stage_tx_lane      (stage_tx_lane),
        .stage_rx_lane      (stage_rx_lane),
        .plane_event        (plane_event)
    );
  end else begin : g_no_planes
    assign plane_staged       = 1'b0;
    assign plane_mapped       = 1'b0;
    assign plane_read_value   = '0;
    assign stage_plane_enable = CFG_RESET.plane_enable;
    assign stage_tx_lane      = CFG_RESET.tx_lane_enable;
    assign stage_rx_lane      = CFG_RESET.rx_lane_enable;
    assign plane_event        = '0;
  end

  // ---------------------------------------------------------------------------
  // Commit and mode
  // ---------------------------------------------------------------------------
  logic                 commit_write;
  logic                 commit_apply;
  logic    [LEAD_W-1:0] lead_staged;
  logic    [LEAD_W-1:0] lead_acting;
  logic    [LEAD_W-1:0] lead_staged_acting;
  logic                 lead_rise;
  logic                 lead_apply;
  logic                 lead_pending_q;
  logic    [LEAD_W-1:0] lead_target_q;
  logic                 mode_write_q;
  logic                 mode_data_q;
  logic                 mode_write;
  logic                 speedup_d;
  lx_cfg_t              active_d;
  lx_cfg_t              active_next;
  lx_cfg_t              active_q;
  lx_cfg_t              acting_next;

  // Sub-slots of speedup mode limit the lead to SPEEDUP_LEAD_MAX. A planes
  // build has no sub-slots, so its lead keeps the full range in both modes.
  function automatic logic [LEAD_W-1:0] lead_limit(input logic [LEAD_W-1:0] lead,
                                                   input logic speedup);
    return ((PLANES == 1) && speedup && (lead > LEAD_W'(SPEEDUP_LEAD_MAX))) ?
        LEAD_W'(SPEEDUP_LEAD_MAX) : lead;
  endfunction

  // A MODE write is decoded in the cycle before it completes, which keeps the
  // APB inputs off csr_all_cfg_ahead and its copies in every unit. Such a
  // write is never held, so it completes in the cycle after ready_d.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_write_q <= 1'b0;
    end else begin
      mode_write_q <= ready_d && apb_pwrite_i && is_mode && apb_pstrb_i[MODE_SPEEDUP_BIT/BYTE_W];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_data_q <= 1'b0;
    end else if (ready_d && apb_pwrite_i && is_mode) begin
      mode_data_q <= apb_pwdata_i[MODE_SPEEDUP_BIT];
    end
  end

  // The mode is fixed for a run, so a write while running is dropped and
  // MODE reads back the acting mode.
  assign mode_write = mode_write_q && !slot_all_timebase.running;
  assign speedup_d = SPEEDUP_AVAILABLE && (mode_write ? mode_data_q : active_q.speedup);

  assign commit_write = write_done && is_commit && apb_pstrb_i[COMMIT_COMMIT_BIT/BYTE_W]
                      && apb_pwdata_i[COMMIT_COMMIT_BIT];

  // A commit waits while a CFG_LEAD rise is pending, which is from the boundary
  // after the rise up to b(x0), the boundary that opens the reserved data slot.
  assign commit_apply = commit_pending_q && slot_all_timebase.last && !lead_pending_q;
  assign lead_apply   = lead_pending_q && slot_all_timebase.last
                      && (slot_all_timebase.slot + SLOT_W'(1) == merge_csr_reserved);

  always_comb begin
    commit_pending_d = commit_pending_q;
    if (commit_write) begin
      commit_pending_d = 1'b1;
    end else if (commit_apply) begin
      commit_pending_d = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_pending_q <= 1'b0;
    end else if (commit_write || commit_apply) begin
      commit_pending_q <= commit_pending_d;
    end
  end

  // A rise of a running scheduler keeps the old lead until b(x0). The mode
  // does not change while running, so a rise is judged on acting values.
  assign lead_staged        = (stage_lead_q > LEAD_W'(LEAD_MAX)) ? LEAD_W'(LEAD_MAX) : stage_lead_q;
  assign lead_staged_acting = lead_limit(lead_staged, active_q.speedup);
  assign lead_acting        = lead_limit(active_q.cfg_lead, active_q.speedup);
  assign lead_rise          = slot_all_timebase.running && (lead_staged_acting > lead_acting);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lead_pending_q <= 1'b0;
      lead_target_q  <= RESET_CFG_LEAD;
    end else if (commit_apply && lead_rise) begin
      lead_pending_q <= 1'b1;
      lead_target_q  <= lead_staged_acting;
    end else if (lead_apply) begin
      lead_pending_q <= 1'b0;
    end
  end

  // Acting values of out-of-range fields
  always_comb begin
    active_d = active_q;
    active_d.enable = stage_enable_q;
    active_d.sync_tolerance = stage_tolerance_q;
    active_d.sync_confirm = (stage_confirm_q == '0) ? SYNC_CONFIRM_W'(1) : stage_confirm_q;
    active_d.sync_loss = (stage_loss_q == '0) ? SYNC_LOSS_W'(1) : stage_loss_q;
    active_d.cfg_delay = (stage_delay_q == '0) ? DELAY_W'(DELAY_MIN) : stage_delay_q;
    active_d.cfg_lead = lead_rise ? active_q.cfg_lead : lead_staged;
    active_d.mc_j = (stage_mc_j_q > MC_J_W'(MC_J_MAX)) ? MC_J_W'(MC_J_MAX) : stage_mc_j_q;
    active_d.weight_a = stage_weight_a_q;
    active_d.weight_f = stage_weight_f_q;
    active_d.mc_slots       = (stage_mc_slots_q > MC_SLOTS_W'(MC_SLOTS_PERIOD))
                            ? MC_SLOTS_W'(MC_SLOTS_PERIOD) : stage_mc_slots_q;
    active_d.quiet_slots = stage_quiet_slots_q;
    active_d.in_enable = stage_in_enable_q[PORTS-1:0];
    active_d.out_enable = stage_out_enable_q[PORTS-1:0];
    active_d.plane_enable = stage_plane_enable;
    active_d.tx_lane_enable = stage_tx_lane;
    active_d.rx_lane_enable = stage_rx_lane;
    for (int port = 0; port < PORTS; port++) begin
      active_d.launch_offset[port] = (stage_offset_q[port] > OFFSET_W'(OFFSET_MAX))
                                   ? OFFSET_W'(OFFSET_MAX) : stage_offset_q[port];
    end
  end

  always_comb begin
    active_next = active_q;
    if (commit_apply) begin
      active_next = active_d;
    end else if (lead_apply) begin
      active_next.cfg_lead = lead_target_q;
    end
    active_next.speedup = speedup_d;
  end

  // Kept, because the copies in the units load the same next value and
  // synthesis would otherwise merge them into this register.
  (* keep *)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= CFG_RESET;
    end else if (commit_apply || lead_apply || mode_write) begin
      active_q <= active_next;
    end
  end

  // The active register keeps the committed lead and the units see it
  // limited by the mode, because MODE can still be set after that commit.
  always_comb begin
    acting_next          = active_next;
    acting_next.cfg_lead = lead_limit(active_next.cfg_lead, active_next.speedup);
  end

  assign speedup_acting = active_q.speedup;

  // Units load their own copies from the value of the next cycle
  assign csr_all_cfg_ahead    = acting_next;
  assign csr_merge_rise_ahead = commit_apply && lead_rise;

  // ---------------------------------------------------------------------------
  // Counters and interrupt status
  // ---------------------------------------------------------------------------
  logic  [EVENTS-1:0][PORTS-1:0] event_vec;
  word_t [EVENTS-1:0]            counter_value;
  logic  [EVENTS-1:0]            counter_seen;
  logic  [EVENTS-1:0]            counter_clear;
  logic  [EVENTS-1:0]            int_status_q;
  logic  [EVENTS-1:0]            int_enable_q;

  always_comb begin
    event_vec                      = '0;
    event_vec[CRC_ERROR_EVENT]     = crx_csr_event[CRC_ERROR_EVENT];
    event_vec[SEQ_GAP_EVENT]       = crx_csr_event[SEQ_GAP_EVENT];
    event_vec[LANE_DROP_EVENT]     = crx_csr_event[LANE_DROP_EVENT];
    event_vec[LANE_SLIP_EVENT]     = crx_csr_event[LANE_SLIP_EVENT];
    event_vec[FIELD_ERROR_EVENT]   = crx_csr_event[FIELD_ERROR_EVENT];
    event_vec[REFRESH_DROP_EVENT]  = voq_csr_event[VOQ_REFRESH_DROP];
    event_vec[VOQ_CLAMP_EVENT]     = voq_csr_event[VOQ_CLAMP];
    event_vec[CREDIT_DROP_EVENT]   = cred_csr_event[CREDIT_DROP];
    event_vec[CREDIT_CLIP_EVENT]   = cred_csr_event[CREDIT_CLIP];
    event_vec[ANNOUNCE_DROP_EVENT] = mcib_csr_event;
    event_vec[RESYNC_EVENT][0]     = slot_csr_resync_event;
    event_vec[SYNC_LOSS_EVENT][0]  = slot_csr_sync_loss_event;
    event_vec[LAUNCH_LATE_EVENT]   = ctx_csr_event;
  end

  for (genvar index = 0; index < EVENTS; index++) begin : g_counter
    assign counter_clear[index] = write_done && is_counter
                                && (counter_index == COUNTER_INDEX_W'(index))
                                && (apb_pstrb_i != '0);

    lx_csr_counter #(
        .EVENT_W(PORTS)
    ) u_counter (
        .clk      (clk),
        .rst_n    (rst_n),
        .event_vec(event_vec[index]),
        .clear    (counter_clear[index]),
        .count    (counter_value[index]),
        .seen     (counter_seen[index])
    );
  end

  // Only the event bits of these words are stored
  /* verilator lint_off UNUSEDSIGNAL */
  word_t              status_written;
  word_t              enable_written;
  /* verilator lint_on UNUSEDSIGNAL */
  logic  [EVENTS-1:0] status_clear;

  assign status_written = apb_pwdata_i & strobe_mask;
  assign enable_written = merge_write(WORD_W'(int_enable_q));
  assign status_clear   = (write_done && is_int_status) ? status_written[EVENTS-1:0] : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      int_status_q <= '0;
      int_enable_q <= '0;
      irq_o        <= 1'b0;
    end else begin
      int_status_q <= (int_status_q & ~status_clear) | counter_seen;
      if (write_done && is_int_enable) begin
        int_enable_q <= enable_written[EVENTS-1:0];
      end
      irq_o <= |(int_status_q & int_enable_q);
    end
  end

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------
  word_t ctrl_value;
  word_t status_value;
  word_t build_value;
  word_t phase_value;
  port_t indexed_port;

  assign indexed_port = port_index[PORT_W-1:0];

  // Register words
  always_comb begin
    ctrl_value                                              = '0;
    ctrl_value[CTRL_ENABLE_BIT]                             = stage_enable_q;

    status_value                                            = '0;
    status_value[STATUS_COMMIT_PENDING_BIT]                 = commit_pending_q;
    status_value[STATUS_RUNNING_BIT]                        = slot_all_timebase.running;
    status_value[STATUS_WAIT_SYNC_BIT]                      = slot_csr_wait_sync;
    status_value[STATUS_SYNC_LOST_BIT]                      = slot_csr_sync_lost;
    status_value[STATUS_SLEWING_BIT]                        = slot_csr_slewing;
    status_value[STATUS_INIT_BUSY_BIT]                      = voq_csr_init_busy;

    build_value                                             = '0;
    build_value[BUILD_PORTS_LSB+:BUILD_PORTS_W]             = BUILD_PORTS_W'(PORTS);
    build_value[BUILD_CLASSES_LSB+:BUILD_CLASSES_W]         = BUILD_CLASSES_W'(CLASSES);
    build_value[BUILD_SLOT_CYCLES_LSB+:BUILD_SLOT_CYCLES_W] = BUILD_SLOT_CYCLES_W'(SLOT_CYCLES);
    build_value[BUILD_SPEEDUP_BIT]                          = SPEEDUP_AVAILABLE;
    build_value[BUILD_PLANES_LSB+:BUILD_PLANES_W]           = BUILD_PLANES_W'(PLANE_SHIFT);

    phase_value                                             = '0;
    phase_value[LANE_PHASE_PHASE_LSB+:CYCLE_W]              = crx_csr_phase[indexed_port];
    phase_value[LANE_PHASE_VALID_BIT]                       = crx_csr_phase_valid[indexed_port];
  end

  always_comb begin
    read_value = '0;
    unique case (1'b1)
      (word_index == REG_ID[APB_ADDR_W-1:BYTE_OFFSET_W]): read_value = ID_VALUE;
      (word_index == REG_BUILD[APB_ADDR_W-1:BYTE_OFFSET_W]): read_value = build_value;
      (word_index == REG_STATUS[APB_ADDR_W-1:BYTE_OFFSET_W]): read_value = status_value;
      (word_index == REG_SLOT[APB_ADDR_W-1:BYTE_OFFSET_W]):
      read_value = WORD_W'(slot_all_timebase.slot);
      is_ctrl: read_value = ctrl_value;
      is_sync_ctrl: read_value = sync_ctrl_value;
      is_timing: read_value = timing_value;
      is_mc_ctrl: read_value = mc_ctrl_value;
      is_restart_ctrl: read_value = WORD_W'(stage_quiet_slots_q) << RESTART_CTRL_QUIET_LSB;
      is_mode: read_value = WORD_W'(active_q.speedup) << MODE_SPEEDUP_BIT;
      is_in_enable_lo: read_value = stage_in_enable_q[WORD_W-1:0];
      is_in_enable_hi: read_value = stage_in_enable_q[ENABLE_W-1:WORD_W];
      is_out_enable_lo: read_value = stage_out_enable_q[WORD_W-1:0];
      is_out_enable_hi: read_value = stage_out_enable_q[ENABLE_W-1:WORD_W];
      is_int_status: read_value = WORD_W'(int_status_q);
      is_int_enable: read_value = WORD_W'(int_enable_q);
      is_counter: read_value = counter_value[counter_index];
      is_offset: read_value = WORD_W'(stage_offset_q[indexed_port]) << LAUNCH_OFFSET_LSB;
      is_phase: read_value = phase_value;
      plane_mapped: read_value = plane_read_value;
      default: read_value = '0;
    endcase
  end

  // PPROT is ignored
  logic unused_pprot;
  assign unused_pprot = ^apb_pprot_i;

endmodule
