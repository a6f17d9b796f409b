// =============================================================================
// lx_mcsel_chk.sv : multicast selector assertions
// =============================================================================

module lx_mcsel_chk
  import lx_pkg::*;
#(
    parameter int unsigned THRESHOLD_COPIES = STROBE_COPIES
) (
    input logic                                              clk,
    input logic                                              rst_n,
    // Only running, start, cycle and MC_J are needed
    /* verilator lint_off UNUSEDSIGNAL */
    input lx_timebase_t                                      slot_all_ahead,
    input lx_cfg_t                                           csr_all_cfg_ahead,
    /* verilator lint_on UNUSEDSIGNAL */
    input lx_mc_request_t [           PORTS-1:0]             mcib_mcsel_request,
    // Sub-slot 1 eligibility is read only where speedup mode is built
    /* verilator lint_off UNUSEDSIGNAL */
    input port_vec_t                                         cred_all_out_mask_second,
    /* verilator lint_on UNUSEDSIGNAL */
    input port_vec_t      [        SUBSLOTS-1:0][ PORTS-1:0] mcsel_merge_grant,
    input logic           [           PORTS-1:0][PORT_W-1:0] rank_q,
    input port_t                                             rotate_q,
    input logic           [          MC_J_W-1:0]             iterations_q,
    input port_vec_t                                         effective_q,
    input port_vec_t      [THRESHOLD_COPIES-1:0]             threshold_q,
    input port_vec_t                                         rank_weighted_q,
    input port_vec_t                                         opi_after,
    input logic                                              boundary_stage_q,
    input logic                                              pointer_stage_q,
    input logic           [   STROBE_COPIES-1:0]             compare_stage_q,
    input logic                                              rank_stage_q,
    input logic           [   STROBE_COPIES-1:0]             tree_stage_q,
    input logic                                              root_stage_q,
    input logic                                              effective_stage_q,
    input logic                                              count_stage_q,
    input logic                                              window_stage_q,
    input logic           [   STROBE_COPIES-1:0]             pick_stage_q,
    input logic           [          MC_J_W-1:0]             mc_j_q
);

  // Builds with speedup mode register the roots and run the later stages one
  // cycle later, in either mode
  localparam bit CAPACITY = SPEEDUP_AVAILABLE;
  localparam int unsigned EFFECTIVE_CYCLE = CAPACITY ? 6 : 5;
  localparam int unsigned COUNT_CYCLE = EFFECTIVE_CYCLE + 1;
  localparam int unsigned WINDOW_CYCLE = EFFECTIVE_CYCLE + 2;
  localparam int unsigned PICK_CYCLE = EFFECTIVE_CYCLE + 3;
  // At S = 10 the merge falls in the pick cycle, so the pick registers load
  // in the window cycle
  localparam int unsigned GRANT_CYCLE = (MERGE_CYCLE > PICK_CYCLE) ? PICK_CYCLE : WINDOW_CYCLE;

  // ---------------------------------------------------------------------------
  // Timebase seen by the unit
  // ---------------------------------------------------------------------------
  // Its slot number and last are not needed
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
  // Stage strobes and MC_J copy
  // ---------------------------------------------------------------------------
  function automatic logic at_cycle(input cycle_t stage_cycle);
    return timebase_q.running && (timebase_q.cycle == stage_cycle);
  endfunction

  boundary_strobe_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      boundary_stage_q == (timebase_q.running && timebase_q.start));

  pointer_strobe_matches :
  assert property (@(posedge clk) disable iff (!rst_n) pointer_stage_q == at_cycle(cycle_t'(1)));

  rank_strobe_matches :
  assert property (@(posedge clk) disable iff (!rst_n) rank_stage_q == at_cycle(cycle_t'(3)));

  root_strobe_matches :
  assert property (@(posedge clk) disable iff (!rst_n) root_stage_q == at_cycle(cycle_t'(5)));

  effective_strobe_matches :
  assert property (@(posedge clk) disable iff (!rst_n) effective_stage_q == at_cycle(
      cycle_t'(EFFECTIVE_CYCLE)
  ));

  count_strobe_matches :
  assert property (@(posedge clk) disable iff (!rst_n) count_stage_q == at_cycle(
      cycle_t'(COUNT_CYCLE)
  ));

  window_strobe_matches :
  assert property (@(posedge clk) disable iff (!rst_n) window_stage_q == at_cycle(
      cycle_t'(WINDOW_CYCLE)
  ));

  for (genvar copy = 0; copy < STROBE_COPIES; copy++) begin : g_copy
    compare_strobe_matches :
    assert property (@(posedge clk) disable iff (!rst_n) compare_stage_q[copy] == at_cycle(
        cycle_t'(2)
    ));

    tree_strobe_matches :
    assert property (@(posedge clk) disable iff (!rst_n) tree_stage_q[copy] == at_cycle(
        cycle_t'(4)
    ));

    pick_strobe_matches :
    assert property (@(posedge clk) disable iff (!rst_n) pick_stage_q[copy] == at_cycle(
        cycle_t'(GRANT_CYCLE)
    ));
  end

  // The first cycle after reset holds the reset configuration
  mc_j_copy_reset :
  assert property (@(posedge clk) disable iff (!rst_n) !armed_q |-> mc_j_q == CFG_RESET.mc_j);

  mc_j_copy_follows_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) armed_q |-> mc_j_q == $past(
      csr_all_cfg_ahead.mc_j
  ));

  logic merge_cycle;

  assign merge_cycle = timebase_q.running && (timebase_q.cycle == CYCLE_W'(MERGE_CYCLE));

  // ---------------------------------------------------------------------------
  // Reference selection
  // ---------------------------------------------------------------------------
  port_vec_t                           request_valid;
  int                                  rank_expected            [PORTS];
  int                                  root_input               [PORTS];
  int                                  second_input             [PORTS];
  int                                  places                   [PORTS];
  logic                                rank_effective           [PORTS];
  int                                  threshold;
  logic                                threshold_is_rank;
  int                                  opi;
  port_vec_t [SUBSLOTS-1:0][PORTS-1:0] grant_expected;
  port_vec_t [   PORTS-1:0]            column;
  logic      [   PORTS-1:0]            weighted_expected;
  logic      [   PORTS-1:0]            second_weighted_expected;
  port_vec_t                           effective_expected;
  port_vec_t                           threshold_expected;
  port_vec_t                           rank_weighted_expected;
  port_vec_t                           window_expected;

  function automatic logic beats(input int first, input int second);
    int first_distance;
    int second_distance;
    first_distance  = (first - int'(rotate_q) + PORTS) % PORTS;
    second_distance = (second - int'(rotate_q) + PORTS) % PORTS;
    return (mcib_mcsel_request[first].weight > mcib_mcsel_request[second].weight) ||
        ((mcib_mcsel_request[first].weight == mcib_mcsel_request[second].weight) &&
         (first_distance < second_distance));
  endfunction

  always_comb begin
    int effective_count;

    for (int input_port = 0; input_port < PORTS; input_port++) begin
      request_valid[input_port] = mcib_mcsel_request[input_port].valid;
    end

    // Ranks by weight, ties by distance from rp
    for (int input_port = 0; input_port < PORTS; input_port++) begin
      rank_expected[input_port] = 0;
      for (int other = 0; other < PORTS; other++) begin
        if (request_valid[other] && (other != input_port) && beats(other, input_port)) begin
          rank_expected[input_port]++;
        end
      end
    end

    // Least and second-least requester of each output
    for (int rank_value = 0; rank_value < PORTS; rank_value++) begin
      rank_effective[rank_value] = 1'b0;
    end
    for (int output_port = 0; output_port < PORTS; output_port++) begin
      places[output_port]       = (CAPACITY && cred_all_out_mask_second[output_port]) ? 2 : 1;
      root_input[output_port]   = -1;
      second_input[output_port] = -1;
      for (int input_port = 0; input_port < PORTS; input_port++) begin
        column[output_port][input_port] = request_valid[input_port] &&
            mcib_mcsel_request[input_port].request[output_port];
        if (!column[output_port][input_port]) begin
          continue;
        end
        if ((root_input[output_port] < 0) ||
            (rank_expected[input_port] < rank_expected[root_input[output_port]])) begin
          second_input[output_port] = root_input[output_port];
          root_input[output_port]   = input_port;
        end else if ((second_input[output_port] < 0) ||
                     (rank_expected[input_port] < rank_expected[second_input[output_port]])) begin
          second_input[output_port] = input_port;
        end
      end
      if (places[output_port] < 2) begin
        second_input[output_port] = -1;
      end
      if (root_input[output_port] >= 0) begin
        rank_effective[rank_expected[root_input[output_port]]] = 1'b1;
      end
      if (second_input[output_port] >= 0) begin
        rank_effective[rank_expected[second_input[output_port]]] = 1'b1;
      end
    end

    // Threshold T at the j-th effective rank
    threshold         = PORTS;
    threshold_is_rank = 1'b0;
    effective_count   = 0;
    if (iterations_q == '0) begin
      threshold = -1;
    end else begin
      for (int rank_value = 0; rank_value < PORTS; rank_value++) begin
        if (rank_effective[rank_value] && !threshold_is_rank) begin
          effective_count++;
          if (effective_count == int'(iterations_q)) begin
            threshold         = rank_value;
            threshold_is_rank = 1'b1;
          end
        end
      end
    end

    opi = int'(rotate_q);
    for (int input_port = 0; input_port < PORTS; input_port++) begin
      if (threshold_is_rank && request_valid[input_port] &&
          (rank_expected[input_port] == threshold)) begin
        opi = input_port;
      end
    end

    for (int rank_value = 0; rank_value < PORTS; rank_value++) begin
      effective_expected[rank_value]     = rank_effective[rank_value];
      threshold_expected[rank_value]     = threshold_is_rank && (rank_value == threshold);
      rank_weighted_expected[rank_value] = rank_value <= threshold;
    end
    for (int input_port = 0; input_port < PORTS; input_port++) begin
      window_expected[input_port] = input_port > opi;
    end

    // Weighted places, then round robin from OPI + 1 into the places left
    for (int output_port = 0; output_port < PORTS; output_port++) begin
      int filled;

      grant_expected[0][output_port] = '0;
      grant_expected[1][output_port] = '0;
      filled = 0;
      weighted_expected[output_port] = (root_input[output_port] >= 0) &&
          (rank_expected[root_input[output_port]] <= threshold);
      second_weighted_expected[output_port] = (second_input[output_port] >= 0) &&
          (rank_expected[second_input[output_port]] <= threshold);
      if (weighted_expected[output_port]) begin
        grant_expected[0][output_port][root_input[output_port]] = 1'b1;
        filled = 1;
      end
      if (second_weighted_expected[output_port]) begin
        grant_expected[1][output_port][second_input[output_port]] = 1'b1;
        filled = 2;
      end
      for (int step = 1; step <= PORTS; step++) begin
        port_t candidate;
        candidate = port_t'((opi + step) % PORTS);
        if ((filled < places[output_port]) && column[output_port][candidate] &&
            !grant_expected[0][output_port][candidate]) begin
          grant_expected[filled][output_port][candidate] = 1'b1;
          filled++;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Ranks of valid inputs
  // ---------------------------------------------------------------------------
  for (genvar input_port = 0; input_port < PORTS; input_port++) begin : g_input
    rank_follows_weight :
    assert property (@(posedge clk) disable iff (!rst_n)
        merge_cycle && request_valid[input_port] |->
        int'(rank_q[input_port]) == rank_expected[input_port]);
  end

  // ---------------------------------------------------------------------------
  // Threshold stages
  // ---------------------------------------------------------------------------
  effective_ranks_follow_roots :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_cycle |-> effective_q == effective_expected);

  threshold_at_jth_effective_rank :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_cycle |-> (threshold_q == {THRESHOLD_COPIES{threshold_expected}}) &&
      (rank_weighted_q == rank_weighted_expected));

  window_after_opi :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_cycle |-> opi_after == window_expected);

  // ---------------------------------------------------------------------------
  // Grants per output
  // ---------------------------------------------------------------------------
  for (genvar output_port = 0; output_port < PORTS; output_port++) begin : g_output
    for (genvar subslot = 0; subslot < SUBSLOTS; subslot++) begin : g_subslot
      one_input_per_output :
      assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
          mcsel_merge_grant[subslot][output_port]
      ));

      grant_is_valid_request :
      assert property (@(posedge clk) disable iff (!rst_n)
          merge_cycle |-> (mcsel_merge_grant[subslot][output_port] & ~column[output_port]) == '0);
    end

    input_once_per_output :
    assert property (@(posedge clk) disable iff (!rst_n)
        (mcsel_merge_grant[0][output_port] & mcsel_merge_grant[1][output_port]) == '0);

    sub_slot_zero_first :
    assert property (@(posedge clk) disable iff (!rst_n)
        mcsel_merge_grant[0][output_port] == '0 |-> mcsel_merge_grant[1][output_port] == '0);

    capacity_respected :
    assert property (@(posedge clk) disable iff (!rst_n)
        merge_cycle && (places[output_port] < 2) |-> mcsel_merge_grant[1][output_port] == '0);

    requested_output_granted :
    assert property (@(posedge clk) disable iff (!rst_n)
        merge_cycle && (column[output_port] != '0) |-> mcsel_merge_grant[0][output_port] != '0);

    second_place_filled :
    assert property (@(posedge clk) disable iff (!rst_n)
        merge_cycle && (places[output_port] == 2) && ($countones(
        column[output_port]
    ) > 1) |-> mcsel_merge_grant[1][output_port] != '0);

    weighted_stage_up_to_threshold :
    assert property (@(posedge clk) disable iff (!rst_n)
        merge_cycle && weighted_expected[output_port] |->
        mcsel_merge_grant[0][output_port] == grant_expected[0][output_port]);

    round_robin_after_opi :
    assert property (@(posedge clk) disable iff (!rst_n)
        merge_cycle && !weighted_expected[output_port] |->
        mcsel_merge_grant[0][output_port] == grant_expected[0][output_port]);

    second_weighted_up_to_threshold :
    assert property (@(posedge clk) disable iff (!rst_n)
        merge_cycle && second_weighted_expected[output_port] |->
        mcsel_merge_grant[1][output_port] == grant_expected[1][output_port]);

    second_round_robin_after_opi :
    assert property (@(posedge clk) disable iff (!rst_n)
        merge_cycle && !second_weighted_expected[output_port] |->
        mcsel_merge_grant[1][output_port] == grant_expected[1][output_port]);
  end

  // ---------------------------------------------------------------------------
  // Grant register
  // ---------------------------------------------------------------------------
  // The grant changes only at the edge ending the cycle that registers the
  // pick, so the merge sees the pick of its own slot whatever the slot length
  logic grant_cycle;

  assign grant_cycle = timebase_q.running && (timebase_q.cycle == CYCLE_W'(GRANT_CYCLE));

  grant_loads_after_pick :
  assert property (@(posedge clk) disable iff (!rst_n) !grant_cycle |=> $stable(mcsel_merge_grant));

endmodule

bind lx_mcsel lx_mcsel_chk #(
    .THRESHOLD_COPIES(GRANT_REGISTERED ? STROBE_COPIES : 1)
) u_lx_mcsel_chk (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .slot_all_ahead          (slot_all_ahead),
    .csr_all_cfg_ahead       (csr_all_cfg_ahead),
    .mcib_mcsel_request      (mcib_mcsel_request),
    .cred_all_out_mask_second(cred_all_out_mask_second),
    .mcsel_merge_grant       (mcsel_merge_grant),
    .rank_q                  (rank_q),
    .rotate_q                (rotate_q),
    .iterations_q            (iterations_q),
    .effective_q             (u_threshold.effective_q),
    .threshold_q             (u_threshold.threshold_q),
    .rank_weighted_q         (rank_weighted_q),
    .opi_after               (opi_after),
    .boundary_stage_q        (boundary_stage_q),
    .pointer_stage_q         (pointer_stage_q),
    .compare_stage_q         (compare_stage_q),
    .rank_stage_q            (rank_stage_q),
    .tree_stage_q            (tree_stage_q),
    .root_stage_q            (root_stage_q),
    .effective_stage_q       (effective_stage_q),
    .count_stage_q           (count_stage_q),
    .window_stage_q          (window_stage_q),
    .pick_stage_q            (pick_stage_q),
    .mc_j_q                  (mc_j_q)
);
