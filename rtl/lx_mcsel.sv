// =============================================================================
// lx_mcsel.sv : WRRM multicast selector
// =============================================================================

module lx_mcsel
  import lx_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     rst_n,
    // Only running, cycle and MC_J are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  lx_timebase_t                             slot_all_ahead,
    input  lx_cfg_t                                  csr_all_cfg_ahead,
    /* verilator lint_on UNUSEDSIGNAL */
    input  lx_mc_request_t [   PORTS-1:0]            mcib_mcsel_request,
    // Sub-slot 1 eligibility is read only where speedup mode is built
    /* verilator lint_off UNUSEDSIGNAL */
    input  port_vec_t                                cred_all_out_mask_second,
    /* verilator lint_on UNUSEDSIGNAL */
    output port_vec_t      [SUBSLOTS-1:0][PORTS-1:0] mcsel_merge_grant
);

  // ---------------------------------------------------------------------------
  // Stage strobes
  // ---------------------------------------------------------------------------
  // Stages sit at fixed cycles. Where the merge comes after c8 the pick is
  // registered at the end of c8 and held until the merge at c(S - 2). At
  // S = 10 the merge falls in c8, so the round-robin search is registered at
  // the end of c7 and the pick strobe moves there. The compare, tree and pick
  // strobes each enable thousands of flops, so they have one copy per group of
  // inputs (compare) or outputs (tree and pick).
  //
  // Where speedup mode is built (S >= 12) every output has up to two places.
  // The roots are then registered at c5 and the stages after them move one
  // cycle later, into the cycle that these slots leave before the merge. This
  // holds in normal mode as well, so the mode never changes the schedule.
  localparam int unsigned PLACES = MATCHINGS;
  localparam int unsigned ROOTS = PLACES * PORTS;
  localparam int unsigned CYCLE_BOUNDARY = 0;
  localparam int unsigned CYCLE_POINTER = 1;
  localparam int unsigned CYCLE_COMPARE = 2;
  localparam int unsigned CYCLE_RANK = 3;
  localparam int unsigned CYCLE_TREE = 4;
  localparam int unsigned CYCLE_ROOT = 5;
  localparam int unsigned CYCLE_EFFECTIVE = (PLACES > 1) ? CYCLE_ROOT + 1 : CYCLE_ROOT;
  localparam int unsigned CYCLE_COUNT = CYCLE_EFFECTIVE + 1;
  localparam int unsigned CYCLE_WINDOW = CYCLE_EFFECTIVE + 2;
  localparam int unsigned CYCLE_PICK = CYCLE_EFFECTIVE + 3;
  localparam bit GRANT_REGISTERED = MERGE_CYCLE > CYCLE_PICK;

  logic                     boundary_stage_q;
  logic                     pointer_stage_q;
  logic [STROBE_COPIES-1:0] compare_stage_q;
  logic                     rank_stage_q;
  logic [STROBE_COPIES-1:0] tree_stage_q;
  logic                     root_stage_q;
  logic                     effective_stage_q;
  logic                     count_stage_q;
  logic                     window_stage_q;
  logic [STROBE_COPIES-1:0] weighted_stage_q;
  logic [STROBE_COPIES-1:0] pick_stage_q;

  lx_stage_strobe #(
      .CYCLE(CYCLE_BOUNDARY)
  ) u_boundary_strobe (
      .clk           (clk),
      .rst_n         (rst_n),
      .slot_all_ahead(slot_all_ahead),
      .stage_q       (boundary_stage_q)
  );

  lx_stage_strobe #(
      .CYCLE(CYCLE_POINTER)
  ) u_pointer_strobe (
      .clk           (clk),
      .rst_n         (rst_n),
      .slot_all_ahead(slot_all_ahead),
      .stage_q       (pointer_stage_q)
  );

  lx_stage_strobe #(
      .COPIES(STROBE_COPIES),
      .CYCLE (CYCLE_COMPARE)
  ) u_compare_strobe (
      .clk           (clk),
      .rst_n         (rst_n),
      .slot_all_ahead(slot_all_ahead),
      .stage_q       (compare_stage_q)
  );

  lx_stage_strobe #(
      .CYCLE(CYCLE_RANK)
  ) u_rank_strobe (
      .clk           (clk),
      .rst_n         (rst_n),
      .slot_all_ahead(slot_all_ahead),
      .stage_q       (rank_stage_q)
  );

  lx_stage_strobe #(
      .COPIES(STROBE_COPIES),
      .CYCLE (CYCLE_TREE)
  ) u_tree_strobe (
      .clk           (clk),
      .rst_n         (rst_n),
      .slot_all_ahead(slot_all_ahead),
      .stage_q       (tree_stage_q)
  );

  lx_stage_strobe #(
      .CYCLE(CYCLE_ROOT)
  ) u_root_strobe (
      .clk           (clk),
      .rst_n         (rst_n),
      .slot_all_ahead(slot_all_ahead),
      .stage_q       (root_stage_q)
  );

  // The effective ranks share the root strobe unless the roots are registered
  if (PLACES > 1) begin : g_effective_strobe
    lx_stage_strobe #(
        .CYCLE(CYCLE_EFFECTIVE)
    ) u_effective_strobe (
        .clk           (clk),
        .rst_n         (rst_n),
        .slot_all_ahead(slot_all_ahead),
        .stage_q       (effective_stage_q)
    );
  end else begin : g_effective_root
    assign effective_stage_q = root_stage_q;
  end

  lx_stage_strobe #(
      .CYCLE(CYCLE_COUNT)
  ) u_count_strobe (
      .clk           (clk),
      .rst_n         (rst_n),
      .slot_all_ahead(slot_all_ahead),
      .stage_q       (count_stage_q)
  );

  lx_stage_strobe #(
      .CYCLE(CYCLE_WINDOW)
  ) u_window_strobe (
      .clk           (clk),
      .rst_n         (rst_n),
      .slot_all_ahead(slot_all_ahead),
      .stage_q       (window_stage_q)
  );

  // The two-place pick loads thousands of flops in the window cycle
  if (PLACES > 1) begin : g_weighted_strobe
    lx_stage_strobe #(
        .COPIES(STROBE_COPIES),
        .CYCLE (CYCLE_WINDOW)
    ) u_weighted_strobe (
        .clk           (clk),
        .rst_n         (rst_n),
        .slot_all_ahead(slot_all_ahead),
        .stage_q       (weighted_stage_q)
    );
  end else begin : g_weighted_window
    assign weighted_stage_q = {STROBE_COPIES{window_stage_q}};
  end

  lx_stage_strobe #(
      .COPIES(STROBE_COPIES),
      .CYCLE (GRANT_REGISTERED ? CYCLE_PICK : CYCLE_WINDOW)
  ) u_pick_strobe (
      .clk           (clk),
      .rst_n         (rst_n),
      .slot_all_ahead(slot_all_ahead),
      .stage_q       (pick_stage_q)
  );

  // ---------------------------------------------------------------------------
  // MC_J copy
  // ---------------------------------------------------------------------------
  logic [MC_J_W-1:0] mc_j_q;

  // Kept apart from the active register of lx_csr, which has the same next
  // value. lx_csr has already limited MC_J to 64.
  (* keep *)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mc_j_q <= CFG_RESET.mc_j;
    end else begin
      mc_j_q <= csr_all_cfg_ahead.mc_j;
    end
  end

  // ---------------------------------------------------------------------------
  // Rotating pointer and j, set at b(m)
  // ---------------------------------------------------------------------------
  logic                   started_q;
  port_t                  rotate_q;
  logic      [MC_J_W-1:0] iterations_q;
  port_vec_t              rotate_above_q;
  port_vec_t              rotate_after_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q    <= 1'b0;
      rotate_q     <= '0;
      iterations_q <= '0;
    end else if (boundary_stage_q) begin
      started_q <= 1'b1;
      if (started_q) begin
        rotate_q <= (rotate_q == port_t'(PORTS - 1)) ? '0 : rotate_q + 1'b1;
      end
      iterations_q <= mc_j_q;
    end
  end

  // Thermometers of the pointer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rotate_above_q <= '0;
      rotate_after_q <= '0;
    end else if (pointer_stage_q) begin
      for (int port = 0; port < PORTS; port++) begin
        rotate_above_q[port] <= rotate_q > port_t'(port);
        rotate_after_q[port] <= port_t'(port) > rotate_q;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Compare and rank (c2, c3)
  // ---------------------------------------------------------------------------
  logic [PORTS-1:0][PORT_W-1:0] rank_q;

  lx_mcsel_rank u_rank (
      .clk          (clk),
      .rst_n        (rst_n),
      .compare_stage(compare_stage_q),
      .rank_stage   (rank_stage_q),
      .request      (mcib_mcsel_request),
      .pointer_above(rotate_above_q),
      .rank_q       (rank_q)
  );

  // ---------------------------------------------------------------------------
  // Roots and pick per output
  // ---------------------------------------------------------------------------
  // Root o is the least-rank requester of output o. Where speedup mode is
  // built, root PORTS + o is its second-least requester, kept only where
  // output o has two places.
  port_vec_t                         request_valid;
  logic      [ROOTS-1:0]             root_valid;
  logic      [ROOTS-1:0][PORT_W-1:0] root_rank;
  port_vec_t                         rank_weighted_q;
  port_vec_t                         opi_after;

  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      request_valid[port] = mcib_mcsel_request[port].valid;
    end
  end

  for (genvar output_port = 0; output_port < PORTS; output_port++) begin : g_pick
    localparam int unsigned GROUP = output_port / STROBE_GROUP;

    port_vec_t column;

    always_comb begin
      for (int input_port = 0; input_port < PORTS; input_port++) begin
        column[input_port] = mcib_mcsel_request[input_port].valid &&
            mcib_mcsel_request[input_port].request[output_port];
      end
    end

    if (PLACES > 1) begin : g_pair
      port_vec_t [SUBSLOTS-1:0] grant;

      lx_mcsel_pick_pair u_pick (
          .clk            (clk),
          .rst_n          (rst_n),
          .tree_stage     (tree_stage_q[GROUP]),
          .root_stage     (root_stage_q),
          .weighted_stage (weighted_stage_q[GROUP]),
          .pick_stage     (pick_stage_q[GROUP]),
          .column         (column),
          .rank           (rank_q),
          .second_eligible(cred_all_out_mask_second[output_port]),
          .rank_weighted  (rank_weighted_q),
          .pointer_after  (opi_after),
          .root_valid     (root_valid[output_port]),
          .root_rank      (root_rank[output_port]),
          .second_valid   (root_valid[PORTS+output_port]),
          .second_rank    (root_rank[PORTS+output_port]),
          .grant          (grant)
      );

      for (genvar subslot = 0; subslot < SUBSLOTS; subslot++) begin : g_subslot
        assign mcsel_merge_grant[subslot][output_port] = grant[subslot];
      end
    end else begin : g_single
      lx_mcsel_pick #(
          .GRANT_REGISTERED(GRANT_REGISTERED)
      ) u_pick (
          .clk           (clk),
          .rst_n         (rst_n),
          .tree_stage    (tree_stage_q[GROUP]),
          .root_stage    (root_stage_q),
          .weighted_stage(weighted_stage_q[GROUP]),
          .pick_stage    (pick_stage_q[GROUP]),
          .column        (column),
          .rank          (rank_q),
          .rank_weighted (rank_weighted_q),
          .pointer_after (opi_after),
          .root_valid    (root_valid[output_port]),
          .root_rank     (root_rank[output_port]),
          .grant         (mcsel_merge_grant[0][output_port])
      );

      assign mcsel_merge_grant[1][output_port] = '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Threshold and output pointer index (c5 to c7, c6 to c8 at S >= 12)
  // ---------------------------------------------------------------------------
  lx_mcsel_threshold #(
      .ROOTS            (ROOTS),
      .WINDOW_REGISTERED(GRANT_REGISTERED)
  ) u_threshold (
      .clk            (clk),
      .rst_n          (rst_n),
      .effective_stage(effective_stage_q),
      .count_stage    (count_stage_q),
      .window_stage   (window_stage_q),
      .root_valid     (root_valid),
      .root_rank      (root_rank),
      .request_valid  (request_valid),
      .rank           (rank_q),
      .iterations     (iterations_q),
      .rotate_after   (rotate_after_q),
      .rank_weighted_q(rank_weighted_q),
      .pointer_after  (opi_after)
  );

endmodule
