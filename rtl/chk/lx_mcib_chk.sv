// =============================================================================
// lx_mcib_chk.sv : multicast input block port assertions and HOL bound
// =============================================================================

module lx_mcib_chk
  import lx_pkg::*;
(
    input logic                                                         clk,
    input logic                                                         rst_n,
    // Only running, start, last, cycle, the copied fields, the planes and the
    // lanes are needed
    /* verilator lint_off UNUSEDSIGNAL */
    input lx_timebase_t                                                 slot_all_ahead,
    input lx_cfg_t                                                      csr_all_cfg_ahead,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                                         merge_all_info_valid,
    input port_vec_t                                                    cred_all_in_mask,
    input port_vec_t                                                    cred_all_out_mask,
    input lx_mc_request_t [        PORTS-1:0]                           mcib_mcsel_request,
    input lx_mc_status_t  [        PORTS-1:0]                           mcib_ctx_status,
    input port_vec_t                                                    mcib_csr_event,
    input port_vec_t                                                    restart_q,
    input logic           [STROBE_COPIES-1:0]                           boundary_stage_q,
    input logic           [STROBE_COPIES-1:0]                           weight_stage_q,
    input logic           [STROBE_COPIES-1:0][WEIGHT_COEFFICIENT_W-1:0] weight_a_copy_q,
    input logic           [STROBE_COPIES-1:0][WEIGHT_COEFFICIENT_W-1:0] weight_f_copy_q,
    input port_vec_t      [STROBE_COPIES-1:0]                           out_enable_copy_q
);

  // ---------------------------------------------------------------------------
  // Timebase seen by the unit
  // ---------------------------------------------------------------------------
  // The slot number is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  lx_timebase_t timebase_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         armed_q;

  lx_chk_timebase u_timebase (
      .clk           (clk),
      .rst_n         (rst_n),
      .slot_all_ahead(slot_all_ahead),
      .timebase_q    (timebase_q),
      .armed_q       (armed_q)
  );

  // ---------------------------------------------------------------------------
  // Stage strobes and configuration copies
  // ---------------------------------------------------------------------------
  logic boundary_expected;
  logic weight_expected;

  assign boundary_expected = timebase_q.running && timebase_q.start;
  assign weight_expected   = timebase_q.running && (timebase_q.cycle == CYCLE_W'(1));

  for (genvar copy = 0; copy < STROBE_COPIES; copy++) begin : g_copy
    boundary_strobe_matches :
    assert property (@(posedge clk) disable iff (!rst_n)
        boundary_stage_q[copy] == boundary_expected);

    weight_strobe_matches :
    assert property (@(posedge clk) disable iff (!rst_n) weight_stage_q[copy] == weight_expected);

    // The first cycle after reset holds the reset configuration
    cfg_copies_reset :
    assert property (@(posedge clk) disable iff (!rst_n)
        !armed_q |-> (weight_a_copy_q[copy] == CFG_RESET.weight_a) &&
        (weight_f_copy_q[copy] == CFG_RESET.weight_f) &&
        (out_enable_copy_q[copy] == CFG_RESET.out_enable));

    cfg_copies_follow_ahead :
    assert property (@(posedge clk) disable iff (!rst_n)
        armed_q |-> (weight_a_copy_q[copy] == $past(
        csr_all_cfg_ahead.weight_a
    )) && (weight_f_copy_q[copy] == $past(
        csr_all_cfg_ahead.weight_f
    )) && (out_enable_copy_q[copy] == $past(
        csr_all_cfg_ahead.out_enable
    )));
  end

  // The HOL bound holds only for multicast-only traffic at j = PORTS with
  // credits to spare, so tests that meet that premise turn it on with
  // +lx_hol_bound.
  logic hol_bound_enable;

  initial begin
    hol_bound_enable = $test$plusargs("lx_hol_bound") != 0;
  end

  logic                            commit_stage;
  logic                            request_window;
  logic [WEIGHT_COEFFICIENT_W-1:0] weight_a_q;
  logic [WEIGHT_COEFFICIENT_W-1:0] weight_f_q;

  assign commit_stage   = timebase_q.running && timebase_q.start && merge_all_info_valid;
  assign request_window = timebase_q.running && (timebase_q.cycle >= CYCLE_W'(2));

  // Coefficients of the matching
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      weight_a_q <= '0;
      weight_f_q <= '0;
    end else if (timebase_q.running && timebase_q.start) begin
      weight_a_q <= weight_a_copy_q[0];
      weight_f_q <= weight_f_copy_q[0];
    end
  end

  // ---------------------------------------------------------------------------
  // Reach of the matching
  // ---------------------------------------------------------------------------
  // Both are taken from the active registers at b(m) and still hold M(m) when
  // it commits at b(m + 1).
  plane_vec_t               plane_enable_q;
  lane_enable_t             tx_lane_q;
  lane_enable_t             rx_lane_q;
  port_vec_t    [PORTS-1:0] reach;
  port_vec_t    [PORTS-1:0] reach_q;
  logic                     every_lane_up_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plane_enable_q <= CFG_RESET.plane_enable;
      tx_lane_q      <= CFG_RESET.tx_lane_enable;
      rx_lane_q      <= CFG_RESET.rx_lane_enable;
    end else begin
      plane_enable_q <= csr_all_cfg_ahead.plane_enable;
      tx_lane_q      <= csr_all_cfg_ahead.tx_lane_enable;
      rx_lane_q      <= csr_all_cfg_ahead.rx_lane_enable;
    end
  end

  always_comb begin
    for (int source = 0; source < PORTS; source++) begin
      for (int target = 0; target < PORTS; target++) begin
        reach[source][target] = 1'b0;
        for (int plane = 0; plane < PLANES; plane++) begin
          reach[source][target] = reach[source][target]
                                || (plane_enable_q[plane] && tx_lane_q[plane][source]
                                    && rx_lane_q[plane][target]);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reach_q         <= '1;
      every_lane_up_q <= 1'b1;
    end else if (timebase_q.running && timebase_q.start) begin
      reach_q         <= reach;
      every_lane_up_q <= (plane_enable_q == '1) && (tx_lane_q == '1) && (rx_lane_q == '1);
    end
  end

  for (genvar port = 0; port < PORTS; port++) begin : g_port

    // -------------------------------------------------------------------------
    // Status of the merged matching
    // -------------------------------------------------------------------------
    status_empty_without_hol :
    assert property (@(posedge clk) disable iff (!rst_n)
        commit_stage && !mcib_ctx_status[port].hol_valid |->
        (mcib_ctx_status[port].cls == '0) && (mcib_ctx_status[port].hol_seq == '0) &&
        (mcib_ctx_status[port].residue_left == '0) && !mcib_ctx_status[port].retire);

    retire_exactly_when_residue_empty :
    assert property (@(posedge clk) disable iff (!rst_n)
        commit_stage |-> mcib_ctx_status[port].retire ==
        (mcib_ctx_status[port].hol_valid && (mcib_ctx_status[port].residue_left == '0)));

    // -------------------------------------------------------------------------
    // Request to the selector
    // -------------------------------------------------------------------------
    request_valid_is_eligible :
    assert property (@(posedge clk) disable iff (!rst_n)
        request_window && mcib_mcsel_request[port].valid |->
        cred_all_in_mask[port] && ((mcib_mcsel_request[port].request & ~cred_all_out_mask) == '0) &&
        (mcib_mcsel_request[port].request != '0));

    request_stable_in_slot :
    assert property (@(posedge clk) disable iff (!rst_n)
        request_window && !timebase_q.last |=> $stable(
        mcib_mcsel_request[port]
    ));

    event_follows_commit :
    assert property (@(posedge clk) disable iff (!rst_n) mcib_csr_event[port] |-> $past(
        commit_stage
    ));

    // -------------------------------------------------------------------------
    // Residue seen across matchings
    // -------------------------------------------------------------------------
    logic                     previous_hol_q;
    logic      [MC_SEQ_W-1:0] previous_seq_q;
    port_vec_t                previous_residue_q;
    logic      [     AGE_W:0] held_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        previous_hol_q     <= 1'b0;
        previous_seq_q     <= '0;
        previous_residue_q <= '0;
        held_q             <= '0;
      end else if (commit_stage) begin
        previous_hol_q     <= mcib_ctx_status[port].hol_valid && !mcib_ctx_status[port].retire &&
            !restart_q[port];
        previous_seq_q <= mcib_ctx_status[port].hol_seq;
        previous_residue_q <= mcib_ctx_status[port].residue_left;
        if (mcib_ctx_status[port].hol_valid && !mcib_ctx_status[port].retire && !restart_q[port]) begin
          if (every_lane_up_q) begin
            held_q <= held_q + 1'b1;
          end
        end else begin
          held_q <= '0;
        end
      end
    end

    // An unreached output leaves the residue at the first commit after the
    // register commit that takes it away
    residue_within_reach :
    assert property (@(posedge clk) disable iff (!rst_n)
        commit_stage && mcib_ctx_status[port].hol_valid |->
        (mcib_ctx_status[port].residue_left & ~reach_q[port]) == '0);

    residue_shrinks_across_matchings :
    assert property (@(posedge clk) disable iff (!rst_n)
        commit_stage && previous_hol_q |->
        mcib_ctx_status[port].hol_valid && (mcib_ctx_status[port].hol_seq == previous_seq_q) &&
        ((mcib_ctx_status[port].residue_left & ~previous_residue_q) == '0));

    // -------------------------------------------------------------------------
    // HOL bound M + f*N/a - 1, with M = N = PORTS, kept free of a divide
    // -------------------------------------------------------------------------
    // The bound is stated with every plane and lane up, so a matching with a
    // plane or lane down does not count as a wait.
    hol_wait_within_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        hol_bound_enable && commit_stage && (weight_a_q != '0) && mcib_ctx_status[port].hol_valid |->
        (32'(weight_a_q) * 32'(held_q)) <= (32'(weight_a_q) * (PORTS - 1) + 32'(weight_f_q) * PORTS));

  end

endmodule

bind lx_mcib lx_mcib_chk u_lx_mcib_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .slot_all_ahead      (slot_all_ahead),
    .csr_all_cfg_ahead   (csr_all_cfg_ahead),
    .merge_all_info_valid(merge_all_info.valid),
    .cred_all_in_mask    (cred_all_in_mask),
    .cred_all_out_mask   (cred_all_out_mask),
    .mcib_mcsel_request  (mcib_mcsel_request),
    .mcib_ctx_status     (mcib_ctx_status),
    .mcib_csr_event      (mcib_csr_event),
    .restart_q           (restart_q),
    .boundary_stage_q    (boundary_stage_q),
    .weight_stage_q      (weight_stage_q),
    .weight_a_copy_q     (weight_a_copy_q),
    .weight_f_copy_q     (weight_f_copy_q),
    .out_enable_copy_q   (out_enable_copy_q)
);
