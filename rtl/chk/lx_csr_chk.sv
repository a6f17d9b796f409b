// =============================================================================
// lx_csr_chk.sv : register block and APB assertions
// =============================================================================

module lx_csr_chk
  import lx_pkg::*;
(
    input logic                                       clk,
    input logic                                       rst_n,
    // Only last and running are checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input lx_timebase_t                               slot_all_timebase,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                       voq_csr_init_busy,
    input logic                                       apb_psel_i,
    input logic                                       apb_penable_i,
    input logic                                       apb_pwrite_i,
    input logic           [APB_ADDR_W-1:0]            apb_paddr_i,
    input logic           [          31:0]            apb_pwdata_i,
    input logic           [           3:0]            apb_pstrb_i,
    input logic           [          31:0]            apb_prdata_o,
    input logic                                       apb_pready_o,
    input logic                                       apb_pslverr_o,
    input logic                                       irq_o,
    input lx_cfg_t                                    csr_all_cfg,
    input lx_cfg_t                                    csr_all_cfg_ahead,
    input logic           [          31:0]            read_value,
    input logic                                       is_staged,
    input logic                                       is_commit,
    input logic                                       is_mapped,
    input logic                                       write_done,
    input logic                                       commit_write,
    input logic                                       commit_pending_q,
    input logic                                       commit_apply,
    input logic                                       lead_apply,
    input logic                                       lead_pending_q,
    input logic           [    LEAD_W-1:0]            lead_target_q,
    input logic           [    LEAD_W-1:0]            stage_lead_q,
    input logic           [    EVENTS-1:0]            int_status_q,
    input logic           [    EVENTS-1:0]            int_enable_q,
    input logic           [    EVENTS-1:0]            status_clear,
    input logic           [    EVENTS-1:0][PORTS-1:0] event_vec,
    // Only valid and turn are checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input lx_match_info_t                             merge_all_info,
    /* verilator lint_on UNUSEDSIGNAL */
    input port_vec_t      [    PLANES-1:0]            plane_event
);

  // Sub-slots limit the lead in speedup mode, and a planes build has none
  localparam bit SUBSLOT_LEAD = (PLANES == 1);

  // ---------------------------------------------------------------------------
  // Acting configuration and decode
  // ---------------------------------------------------------------------------
  // The units see the committed lead limited by the mode
  lx_cfg_t acting;
  logic    is_mode_address;
  logic    is_build_address;
  logic    mode_written;

  always_comb begin
    acting = csr_all_cfg;
    if (SUBSLOT_LEAD && csr_all_cfg.speedup && (csr_all_cfg.cfg_lead > LEAD_W'(SPEEDUP_LEAD_MAX)))
    begin
      acting.cfg_lead = LEAD_W'(SPEEDUP_LEAD_MAX);
    end
  end

  assign is_mode_address = (apb_paddr_i[APB_ADDR_W-1:2] == REG_MODE[APB_ADDR_W-1:2]);
  assign is_build_address = (apb_paddr_i[APB_ADDR_W-1:2] == REG_BUILD[APB_ADDR_W-1:2]);

  // A MODE write that takes effect
  assign mode_written = write_done && is_mode_address && apb_pstrb_i[MODE_SPEEDUP_BIT/BYTE_W]
                      && !slot_all_timebase.running;

  // ---------------------------------------------------------------------------
  // Previous-cycle values
  // ---------------------------------------------------------------------------
  // Registered with reset rather than $past, so no attempt spans a reset
  logic                     armed_q;
  logic                     last_q;
  logic                     pending_q;
  logic                     commit_write_q;
  logic                     irq_expected_q;
  logic                     wait_q;
  logic                     setup_q;
  logic                     init_busy_q;
  logic    [          31:0] read_value_q;
  logic    [APB_ADDR_W-1:0] paddr_q;
  logic                     pwrite_q;
  logic    [          31:0] pwdata_q;
  logic    [           3:0] pstrb_q;
  lx_cfg_t                  cfg_q;
  logic    [    EVENTS-1:0] int_status_prev_q;
  logic    [    EVENTS-1:0] status_clear_q;
  logic                     mode_written_q;
  logic                     mode_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q           <= 1'b0;
      last_q            <= 1'b0;
      pending_q         <= 1'b0;
      commit_write_q    <= 1'b0;
      irq_expected_q    <= 1'b0;
      wait_q            <= 1'b0;
      setup_q           <= 1'b0;
      init_busy_q       <= 1'b0;
      read_value_q      <= '0;
      paddr_q           <= '0;
      pwrite_q          <= 1'b0;
      pwdata_q          <= '0;
      pstrb_q           <= '0;
      cfg_q             <= '0;
      int_status_prev_q <= '0;
      status_clear_q    <= '0;
      mode_written_q    <= 1'b0;
      mode_data_q       <= 1'b0;
    end else begin
      armed_q           <= 1'b1;
      last_q            <= slot_all_timebase.last;
      pending_q         <= commit_pending_q;
      commit_write_q    <= commit_write;
      irq_expected_q    <= |(int_status_q & int_enable_q);
      wait_q            <= apb_psel_i && apb_penable_i && !apb_pready_o;
      setup_q           <= apb_psel_i && !apb_penable_i;
      init_busy_q       <= voq_csr_init_busy;
      read_value_q      <= read_value;
      paddr_q           <= apb_paddr_i;
      pwrite_q          <= apb_pwrite_i;
      pwdata_q          <= apb_pwdata_i;
      pstrb_q           <= apb_pstrb_i;
      cfg_q             <= acting;
      int_status_prev_q <= int_status_q;
      status_clear_q    <= status_clear;
      mode_written_q    <= mode_written;
      mode_data_q       <= apb_pwdata_i[MODE_SPEEDUP_BIT];
    end
  end

  // ---------------------------------------------------------------------------
  // APB handshake
  // ---------------------------------------------------------------------------
  no_ready_while_init :
  assert property (@(posedge clk) disable iff (!rst_n) voq_csr_init_busy |-> !apb_pready_o);

  no_ready_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) init_busy_q |-> !apb_pready_o);

  no_ready_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n) !armed_q |-> !apb_pready_o);

  ready_only_in_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_pready_o |-> apb_psel_i && apb_penable_i);

  ready_for_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pready_o |=> !apb_pready_o);

  write_without_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      setup_q && apb_psel_i && apb_penable_i && apb_pwrite_i && !init_busy_q
      && !(commit_pending_q && (is_staged || is_commit))
      |-> apb_pready_o);

  read_first_access_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
      setup_q && apb_psel_i && apb_penable_i && !apb_pwrite_i |-> !apb_pready_o);

  read_completes_after_one_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      setup_q && apb_psel_i && apb_penable_i && !apb_pwrite_i && !voq_csr_init_busy
      |=> apb_pready_o);

  read_returns_last_wait_value :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_pready_o && !apb_pwrite_i |-> wait_q && (apb_prdata_o == read_value_q));

  held_write_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_pending_q && apb_psel_i && apb_penable_i && apb_pwrite_i && (is_staged || is_commit)
      |-> !apb_pready_o);

  no_staged_write_while_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_pending_q && write_done |-> !(is_staged || is_commit));

  requester_holds_transfer :
  assert property (@(posedge clk) disable iff (!rst_n)
      wait_q |-> apb_psel_i && apb_penable_i && (apb_paddr_i == paddr_q)
          && (apb_pwrite_i == pwrite_q) && (apb_pwdata_i == pwdata_q)
          && (apb_pstrb_i == pstrb_q));

  error_at_completion :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_pready_o |-> (apb_pslverr_o == !is_mapped));

  error_only_at_completion :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pslverr_o |-> apb_pready_o);

  read_data_only_at_read_completion :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(apb_pready_o && !apb_pwrite_i) |-> (apb_prdata_o == '0));

  // ---------------------------------------------------------------------------
  // Commit
  // ---------------------------------------------------------------------------
  pending_clears_at_last :
  assert property (@(posedge clk) disable iff (!rst_n) pending_q && !commit_pending_q |-> last_q);

  pending_set_by_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
      !pending_q && commit_pending_q |-> commit_write_q);

  // A pending CFG_LEAD rise changes the lead alone, at a boundary without a
  // commit. MODE is not staged and is checked on its own.
  lx_cfg_t lead_masked;
  lx_cfg_t lead_masked_q;

  always_comb begin
    lead_masked            = acting;
    lead_masked.cfg_lead   = '0;
    lead_masked.speedup    = 1'b0;
    lead_masked_q          = cfg_q;
    lead_masked_q.cfg_lead = '0;
    lead_masked_q.speedup  = 1'b0;
  end

  active_changes_at_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
      armed_q && (lead_masked != lead_masked_q) |-> pending_q && last_q);

  logic rise_pending_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rise_pending_q <= 1'b0;
    end else begin
      rise_pending_q <= lead_pending_q;
    end
  end

  // A MODE write while stopped can also move the acting lead
  lead_changes_at_boundary :
  assert property (@(posedge clk) disable iff (!rst_n)
      armed_q && (acting.cfg_lead != cfg_q.cfg_lead) && (acting.speedup == cfg_q.speedup)
      |-> last_q && (pending_q || rise_pending_q));

  // ---------------------------------------------------------------------------
  // CFG_LEAD rise
  // ---------------------------------------------------------------------------
  // A TIMING write after the last commit write leaves the staged lead ahead
  // of the active one until the next commit, so it is tracked here.
  logic              timing_written_q;
  logic [LEAD_W-1:0] lead_clamped;

  always_comb begin
    lead_clamped = (stage_lead_q > LEAD_W'(LEAD_MAX)) ? LEAD_W'(LEAD_MAX) : stage_lead_q;
    if (SUBSLOT_LEAD && acting.speedup && (lead_clamped > LEAD_W'(SPEEDUP_LEAD_MAX))) begin
      lead_clamped = LEAD_W'(SPEEDUP_LEAD_MAX);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timing_written_q <= 1'b0;
    end else if (commit_write) begin
      timing_written_q <= 1'b0;
    end else if (write_done && (apb_paddr_i[APB_ADDR_W-1:2] == REG_TIMING[APB_ADDR_W-1:2])) begin
      timing_written_q <= 1'b1;
    end
  end

  no_commit_while_rise_pending :
  assert property (@(posedge clk) disable iff (!rst_n) commit_apply |-> !lead_pending_q);

  rise_applies_once :
  assert property (@(posedge clk) disable iff (!rst_n) lead_apply |-> !commit_apply);

  pending_lead_is_rise :
  assert property (@(posedge clk) disable iff (!rst_n)
      lead_pending_q |-> lead_target_q > acting.cfg_lead);

  active_lead_is_staged :
  assert property (@(posedge clk) disable iff (!rst_n)
      !lead_pending_q && !commit_pending_q && !timing_written_q
      |-> acting.cfg_lead == lead_clamped);

  // The first cycle after reset holds the reset configuration
  active_follows_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) armed_q |-> acting == $past(
      csr_all_cfg_ahead
  ));

  active_reset_value :
  assert property (@(posedge clk) disable iff (!rst_n) !armed_q |-> acting == CFG_RESET);

  // The units rely on these limits and do not apply them again
  active_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      (acting.sync_confirm != '0) && (acting.sync_loss != '0) &&
      (acting.cfg_delay >= DELAY_W'(DELAY_MIN)) && (acting.cfg_lead <= LEAD_W'(LEAD_MAX)) &&
      (acting.mc_j <= MC_J_W'(MC_J_MAX)) && (acting.mc_slots <= MC_SLOTS_W'(MC_SLOTS_PERIOD)));

  if (SUBSLOT_LEAD) begin : g_subslot_lead
    speedup_lead_in_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        acting.speedup |-> acting.cfg_lead <= LEAD_W'(SPEEDUP_LEAD_MAX));
  end

  for (genvar port = 0; port < PORTS; port++) begin : g_offset
    offset_in_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        acting.launch_offset[port] <= OFFSET_W'(OFFSET_MAX));
  end

  // ---------------------------------------------------------------------------
  // Mode
  // ---------------------------------------------------------------------------
  mode_fixed_while_running :
  assert property (@(posedge clk) disable iff (!rst_n)
      armed_q && (acting.speedup != cfg_q.speedup) |-> mode_written_q);

  mode_takes_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      mode_written_q |-> acting.speedup == (mode_data_q && SPEEDUP_AVAILABLE));

  mode_unavailable :
  assert property (@(posedge clk) disable iff (!rst_n) SPEEDUP_AVAILABLE || !acting.speedup);

  // The units see the mode that MODE reads back
  mode_reads_acting :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_pready_o && !apb_pwrite_i && is_mode_address
      |-> apb_prdata_o == (32'(cfg_q.speedup) << MODE_SPEEDUP_BIT));

  build_reports_speedup :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_pready_o && !apb_pwrite_i && is_build_address
      |-> apb_prdata_o[BUILD_SPEEDUP_BIT] == SPEEDUP_AVAILABLE);

  // ---------------------------------------------------------------------------
  // Interrupt
  // ---------------------------------------------------------------------------
  irq_follows_status :
  assert property (@(posedge clk) disable iff (!rst_n) irq_o == irq_expected_q);

  // Events raised one, two and three cycles before
  logic [2:0][EVENTS-1:0] raised_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      raised_q <= '0;
    end else begin
      for (int index = 0; index < EVENTS; index++) begin
        raised_q[0][index] <= |event_vec[index];
      end
      raised_q[2:1] <= raised_q[1:0];
    end
  end

  for (genvar index = 0; index < EVENTS; index++) begin : g_event
    status_clears_by_write :
    assert property (@(posedge clk) disable iff (!rst_n)
        int_status_prev_q[index] && !int_status_q[index] |-> status_clear_q[index]);

    status_set_three_cycles_after_event :
    assert property (@(posedge clk) disable iff (!rst_n) raised_q[2][index] |-> int_status_q[index]);

    status_set_only_by_event :
    assert property (@(posedge clk) disable iff (!rst_n)
        !int_status_prev_q[index] && int_status_q[index] |-> raised_q[2][index]);
  end

  // ---------------------------------------------------------------------------
  // Plane grant counts
  // ---------------------------------------------------------------------------
  // The plane enables of M(m) are those active in slot m, sampled here in the
  // cycle in which the matching is registered.
  logic       matching_new_q;
  plane_vec_t matching_planes_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      matching_new_q    <= 1'b0;
      matching_planes_q <= '0;
    end else begin
      matching_new_q <= slot_all_timebase.running
                     && (slot_all_timebase.cycle == cycle_t'(MERGE_CYCLE));
      if (slot_all_timebase.running && (slot_all_timebase.cycle == cycle_t'(MERGE_CYCLE))) begin
        matching_planes_q <= csr_all_cfg.plane_enable;
      end
    end
  end

  for (genvar plane = 0; plane < PLANES; plane++) begin : g_plane
    logic turn_has_plane;

    assign turn_has_plane = (merge_all_info.turn.working[0]
                             && (merge_all_info.turn.plane[0] == plane_t'(plane)))
                          || (acting.speedup && merge_all_info.turn.working[1]
                             && (merge_all_info.turn.plane[1] == plane_t'(plane)));

    no_grants_on_disabled_plane :
    assert property (@(posedge clk) disable iff (!rst_n)
        (plane_event[plane] != '0) |-> matching_new_q && matching_planes_q[plane]);

    grants_on_turn_plane :
    assert property (@(posedge clk) disable iff (!rst_n)
        (plane_event[plane] != '0) |-> turn_has_plane);
  end

  if (PLANES == 1) begin : g_single_plane
    no_plane_grants :
    assert property (@(posedge clk) disable iff (!rst_n) plane_event == '0);
  end else begin : g_planes
    // The two matchings of a turn never share a plane
    turn_planes_differ :
    assert property (@(posedge clk) disable iff (!rst_n)
        matching_new_q && merge_all_info.valid && acting.speedup
        && (merge_all_info.turn.working == 2'b11)
        |-> merge_all_info.turn.plane[0] != merge_all_info.turn.plane[1]);
  end

  // The enable is read back from the same flops
  enable_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(int_enable_q));

endmodule

bind lx_csr lx_csr_chk u_lx_csr_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .slot_all_timebase(slot_all_timebase),
    .voq_csr_init_busy(voq_csr_init_busy),
    .apb_psel_i       (apb_psel_i),
    .apb_penable_i    (apb_penable_i),
    .apb_pwrite_i     (apb_pwrite_i),
    .apb_paddr_i      (apb_paddr_i),
    .apb_pwdata_i     (apb_pwdata_i),
    .apb_pstrb_i      (apb_pstrb_i),
    .apb_prdata_o     (apb_prdata_o),
    .apb_pready_o     (apb_pready_o),
    .apb_pslverr_o    (apb_pslverr_o),
    .irq_o            (irq_o),
    .csr_all_cfg      (active_q),
    .csr_all_cfg_ahead(csr_all_cfg_ahead),
    .read_value       (read_value),
    .is_staged        (is_staged),
    .is_commit        (is_commit),
    .is_mapped        (is_mapped),
    .write_done       (write_done),
    .commit_write     (commit_write),
    .commit_pending_q (commit_pending_q),
    .commit_apply     (commit_apply),
    .lead_apply       (lead_apply),
    .lead_pending_q   (lead_pending_q),
    .lead_target_q    (lead_target_q),
    .stage_lead_q     (stage_lead_q),
    .int_status_q     (int_status_q),
    .int_enable_q     (int_enable_q),
    .status_clear     (status_clear),
    .event_vec        (event_vec),
    .merge_all_info   (merge_all_info),
    .plane_event      (plane_event)
);
