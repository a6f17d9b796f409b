// =============================================================================
// lx_mcsel_formal.sv : lx_mcsel proof harness
// =============================================================================

// Each assertion below is also a concurrent assertion of lx_mcsel_chk, which
// runs in simulation:
//   output_at_most_one           one_input_per_output
//   grant_was_requested          grant_is_valid_request
//   input_once_at_output         input_once_per_output
//   sub_slot_zero_first          sub_slot_zero_first
//   capacity_respected           capacity_respected
//   requested_is_granted         requested_output_granted
//   second_place_is_filled       second_place_filled
//   weighted_up_to_t             weighted_stage_up_to_threshold
//   round_robin_from_opi         round_robin_after_opi
//   second_weighted_up_to_t      second_weighted_up_to_threshold
//   second_round_robin_from_opi  second_round_robin_after_opi
//   rank_is_reference            rank_follows_weight
//   effective_is_reference       effective_ranks_follow_roots
//   weighted_ranks_are_reference threshold_at_jth_effective_rank
//   threshold_is_reference       threshold_at_jth_effective_rank
//   window_is_reference          window_after_opi
//   mc_j_copy_matches            mc_j_copy_follows_ahead
//   each *_strobe_matches        the assertion of the same name
// beats_are_reference, root_is_reference and second_is_reference only split
// the proof, and the rank and grant assertions cover them. The roots are read where they leave
// lx_mcsel_pick, and no state inside the pick is read.
// rotate_matches, started_matches and iterations_match tie the harness's own
// rp and j to the design.

module lx_mcsel_formal
  import lx_pkg::*;
(
    input logic                       clk,
    input logic                       start_request,
    input logic           [      1:0] length_choice,
    input lx_cfg_t                    cfg_ahead,
    input lx_mc_request_t [PORTS-1:0] request_in,
    input port_vec_t                  second_mask_in
);

  localparam int unsigned WEIGHT_LIMIT = 15 * AGE_MAX + 15 * (PORTS - 1);

  // Builds with speedup mode have two places per output and register the
  // roots, so the stages after them run one cycle later
  localparam bit CAPACITY = SPEEDUP_AVAILABLE;
  localparam int unsigned EFFECTIVE_CYCLE = CAPACITY ? 6 : 5;
  // One threshold copy serves where the window is not registered
  localparam int unsigned THRESHOLD_COPIES = (SLOT_CYCLES > 10) ? STROBE_COPIES : 1;

  logic                                     rst_n;
  lx_timebase_t                             timebase;
  lx_timebase_t                             ahead;
  port_vec_t      [SUBSLOTS-1:0][PORTS-1:0] grant;
  lx_cfg_t                                  cfg_q;
  lx_mc_request_t [   PORTS-1:0]            request_q;
  port_vec_t                                second_mask_q;
  logic                                     request_window;
  logic                                     merge_cycle;

  lx_formal_timebase u_timebase (
      .clk          (clk),
      .start_request(start_request),
      .length_choice(length_choice),
      .rst_n        (rst_n),
      .timebase     (timebase),
      .ahead        (ahead)
  );

  lx_mcsel u_mcsel (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .slot_all_ahead          (ahead),
      .csr_all_cfg_ahead       (cfg_ahead),
      .mcib_mcsel_request      (request_in),
      .cred_all_out_mask_second(second_mask_in),
      .mcsel_merge_grant       (grant)
  );

  // ---------------------------------------------------------------------------
  // Input constraints
  // ---------------------------------------------------------------------------
  assign request_window = timebase.running && (timebase.cycle >= CYCLE_W'(2))
                          && (timebase.cycle <= CYCLE_W'(MERGE_CYCLE));
  assign merge_cycle = timebase.running && (timebase.cycle == CYCLE_W'(MERGE_CYCLE));

  // Each pipeline register is checked from the cycle after it is written to
  // the merge, so every stage is proven on its own before the grant.
  logic ranked;
  logic rooted;
  logic counted;

  assign ranked  = request_window && (timebase.cycle >= CYCLE_W'(4));
  assign rooted  = request_window && (timebase.cycle >= CYCLE_W'(EFFECTIVE_CYCLE + 1));
  assign counted = request_window && (timebase.cycle >= CYCLE_W'(EFFECTIVE_CYCLE + 2));

  // The active configuration, which starts at its reset value
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_q <= CFG_RESET;
    end else begin
      cfg_q <= cfg_ahead;
    end
  end

  always_ff @(posedge clk) begin
    request_q     <= request_in;
    second_mask_q <= second_mask_in;
  end

  // Active registers change only at a boundary. Requests hold from c2 to the
  // merge, and a valid input has a nonempty row and a weight lx_mcib can form.
  // The sub-slot 1 mask holds from c1 to the end of the slot.
  always_comb begin
    if (rst_n && !ahead.start) begin
      assume (cfg_ahead == cfg_q);
    end
    if (rst_n && request_window && (timebase.cycle != CYCLE_W'(2))) begin
      assume (request_in == request_q);
    end
    if (rst_n && timebase.running && (timebase.cycle >= CYCLE_W'(2))) begin
      assume (second_mask_in == second_mask_q);
    end
    for (int input_port = 0; input_port < PORTS; input_port++) begin
      if (rst_n && request_window && request_in[input_port].valid) begin
        assume (request_in[input_port].request != '0);
        assume (32'(request_in[input_port].weight) <= WEIGHT_LIMIT);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Rotating pointer and j of the matching
  // ---------------------------------------------------------------------------
  // rp is 0 for the first running slot and steps once per later boundary.
  // j is taken as driven. lx_csr limits MC_J to 64, so larger values reach
  // lx_mcsel only in this harness, where they weigh every effective input.
  logic               rotate_started_q;
  port_t              rotate_q;
  logic  [MC_J_W-1:0] iterations_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rotate_started_q <= 1'b0;
      rotate_q         <= '0;
      iterations_q     <= '0;
    end else if (timebase.running && timebase.start) begin
      rotate_started_q <= 1'b1;
      if (rotate_started_q) begin
        rotate_q <= (rotate_q == port_t'(PORTS - 1)) ? '0 : rotate_q + 1'b1;
      end
      iterations_q <= cfg_q.mc_j;
    end
  end

  always_comb begin
    if (rst_n) begin
      rotate_matches : assert (u_mcsel.rotate_q == rotate_q);
      started_matches : assert (u_mcsel.started_q == rotate_started_q);
      iterations_match : assert (u_mcsel.iterations_q == iterations_q);
    end
  end

  // ---------------------------------------------------------------------------
  // Strobes and MC_J copy of the design
  // ---------------------------------------------------------------------------
  function automatic logic at_cycle(input int unsigned stage_cycle);
    return timebase.running && (timebase.cycle == cycle_t'(stage_cycle));
  endfunction

  always_comb begin
    if (rst_n) begin
      boundary_strobe_matches :
      assert (u_mcsel.boundary_stage_q == (timebase.running && timebase.start));
      pointer_strobe_matches : assert (u_mcsel.pointer_stage_q == at_cycle(1));
      compare_strobe_matches : assert (u_mcsel.compare_stage_q == {STROBE_COPIES{at_cycle(2)}});
      rank_strobe_matches : assert (u_mcsel.rank_stage_q == at_cycle(3));
      tree_strobe_matches : assert (u_mcsel.tree_stage_q == {STROBE_COPIES{at_cycle(4)}});
      root_strobe_matches : assert (u_mcsel.root_stage_q == at_cycle(5));
      effective_strobe_matches : assert (u_mcsel.effective_stage_q == at_cycle(EFFECTIVE_CYCLE));
      count_strobe_matches : assert (u_mcsel.count_stage_q == at_cycle(EFFECTIVE_CYCLE + 1));
      window_strobe_matches : assert (u_mcsel.window_stage_q == at_cycle(EFFECTIVE_CYCLE + 2));
      pick_strobe_matches :
      assert (u_mcsel.pick_stage_q == {STROBE_COPIES{at_cycle(
          (MERGE_CYCLE > EFFECTIVE_CYCLE + 3) ? EFFECTIVE_CYCLE + 3 : EFFECTIVE_CYCLE + 2
      )}});
      mc_j_copy_matches : assert (u_mcsel.mc_j_q == cfg_q.mc_j);
    end
  end

  // ---------------------------------------------------------------------------
  // Reference rank
  // ---------------------------------------------------------------------------
  // The beats are proven bit by bit and counted by the design's own popcount
  // tree, because a solver cannot show two differently ordered adder trees
  // equal in reasonable time. The bound checker counts them independently.
  port_vec_t [PORTS-1:0]             column;
  port_vec_t [PORTS-1:0]             beaten_reference;
  logic      [PORTS-1:0][PORT_W-1:0] rank_reference;

  function automatic logic beats(input int first, input int second);
    port_t first_distance;
    port_t second_distance;
    first_distance  = port_t'(first) - rotate_q;
    second_distance = port_t'(second) - rotate_q;
    return (request_in[first].weight > request_in[second].weight) ||
        ((request_in[first].weight == request_in[second].weight) &&
         (first_distance < second_distance));
  endfunction

  always_comb begin
    for (int output_port = 0; output_port < PORTS; output_port++) begin
      for (int input_port = 0; input_port < PORTS; input_port++) begin
        column[output_port][input_port] = request_in[input_port].valid
                                          && request_in[input_port].request[output_port];
      end
    end

    for (int input_port = 0; input_port < PORTS; input_port++) begin
      for (int other = 0; other < PORTS; other++) begin
        beaten_reference[input_port][other] = (other != input_port) && request_in[other].valid
                                              && beats(other, input_port);
      end
    end
  end

  for (genvar input_port = 0; input_port < PORTS; input_port++) begin : g_rank_count
    lx_mc_popcount #(
        .WIDTH  (PORTS),
        .COUNT_W(PORT_W)
    ) u_count (
        .bits (beaten_reference[input_port]),
        .count(rank_reference[input_port])
    );
  end

  // ---------------------------------------------------------------------------
  // Reference selection in rank form
  // ---------------------------------------------------------------------------
  // The selection is taken from the design's ranks, which rank_is_reference
  // ties to the reference rank, so that each proof stays small.
  logic      [   PORTS-1:0][PORT_W-1:0] rank_seen;
  port_vec_t                            root_found;
  logic      [   PORTS-1:0][PORT_W-1:0] root_input;
  port_vec_t                            second_found;
  logic      [   PORTS-1:0][PORT_W-1:0] second_input;
  port_vec_t                            two_places;
  port_vec_t                            rank_effective;
  port_t                                opi;
  port_vec_t                            weighted;
  port_vec_t                            second_weighted;
  port_vec_t [SUBSLOTS-1:0][ PORTS-1:0] grant_reference;
  port_vec_t                            rank_weighted_reference;
  port_vec_t                            threshold_reference;
  port_vec_t                            window_reference;

  assign rank_seen  = u_mcsel.rank_q;
  assign two_places = CAPACITY ? second_mask_in : '0;

  always_comb begin
    logic [MC_J_W-1:0] effective_count;

    rank_effective = '0;
    for (int output_port = 0; output_port < PORTS; output_port++) begin
      root_found[output_port]   = 1'b0;
      root_input[output_port]   = '0;
      second_found[output_port] = 1'b0;
      second_input[output_port] = '0;
      for (int input_port = 0; input_port < PORTS; input_port++) begin
        if (column[output_port][input_port]) begin
          if (!root_found[output_port] ||
              (rank_seen[input_port] < rank_seen[root_input[output_port]])) begin
            second_found[output_port] = root_found[output_port];
            second_input[output_port] = root_input[output_port];
            root_found[output_port]   = 1'b1;
            root_input[output_port]   = PORT_W'(input_port);
          end else if (!second_found[output_port] ||
                       (rank_seen[input_port] < rank_seen[second_input[output_port]])) begin
            second_found[output_port] = 1'b1;
            second_input[output_port] = PORT_W'(input_port);
          end
        end
      end
      second_found[output_port] = second_found[output_port] && two_places[output_port];
      if (root_found[output_port]) begin
        rank_effective[rank_seen[root_input[output_port]]] = 1'b1;
      end
      if (second_found[output_port]) begin
        rank_effective[rank_seen[second_input[output_port]]] = 1'b1;
      end
    end

    // Rank T holds the j-th effective input, so exactly j - 1 effective ranks
    // lie below it, and a rank is at most T when fewer than j lie below it.
    // This also gives every rank when fewer than j are effective, and none
    // when j is 0.
    effective_count = '0;
    for (int rank_value = 0; rank_value < PORTS; rank_value++) begin
      rank_weighted_reference[rank_value] = effective_count < iterations_q;
      threshold_reference[rank_value] = rank_effective[rank_value]
          && ((effective_count + 1'b1) == iterations_q);
      effective_count = effective_count + MC_J_W'(rank_effective[rank_value]);
    end

    opi = rotate_q;
    for (int input_port = 0; input_port < PORTS; input_port++) begin
      if (request_in[input_port].valid && threshold_reference[rank_seen[input_port]]) begin
        opi = PORT_W'(input_port);
      end
    end

    for (int input_port = 0; input_port < PORTS; input_port++) begin
      window_reference[input_port] = PORT_W'(input_port) > opi;
    end

    // Weighted places first, then round robin from OPI + 1 into the rest
    for (int output_port = 0; output_port < PORTS; output_port++) begin
      logic [1:0] filled;

      weighted[output_port] = root_found[output_port]
          && rank_weighted_reference[rank_seen[root_input[output_port]]];
      second_weighted[output_port] = second_found[output_port]
          && rank_weighted_reference[rank_seen[second_input[output_port]]];
      grant_reference[0][output_port] = '0;
      grant_reference[1][output_port] = '0;
      filled = 2'd0;
      if (weighted[output_port]) begin
        grant_reference[0][output_port][root_input[output_port]] = 1'b1;
        filled = 2'd1;
      end
      if (second_weighted[output_port]) begin
        grant_reference[1][output_port][second_input[output_port]] = 1'b1;
        filled = 2'd2;
      end
      for (int step = 1; step <= PORTS; step++) begin
        port_t candidate;
        candidate = port_t'((int'(opi) + step) % PORTS);
        if (column[output_port][candidate] && !grant_reference[0][output_port][candidate]) begin
          if (filled == 2'd0) begin
            grant_reference[0][output_port][candidate] = 1'b1;
            filled = 2'd1;
          end else if ((filled == 2'd1) && two_places[output_port]) begin
            grant_reference[1][output_port][candidate] = 1'b1;
            filled = 2'd2;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Grant properties
  // ---------------------------------------------------------------------------
  for (genvar input_port = 0; input_port < PORTS; input_port++) begin : g_input
    always_comb begin
      if (rst_n && ranked && request_in[input_port].valid) begin
        beats_are_reference :
        assert (u_mcsel.u_rank.beaten_by[input_port] == beaten_reference[input_port]);
        rank_is_reference : assert (rank_seen[input_port] == rank_reference[input_port]);
      end
    end
  end

  always_comb begin
    if (rst_n && rooted) begin
      effective_is_reference : assert (u_mcsel.u_threshold.effective_q == rank_effective);
    end
    if (rst_n && counted) begin
      weighted_ranks_are_reference : assert (u_mcsel.rank_weighted_q == rank_weighted_reference);
      threshold_is_reference :
      assert (u_mcsel.u_threshold.threshold_q == {THRESHOLD_COPIES{threshold_reference}});
    end
    if (rst_n && merge_cycle) begin
      window_is_reference : assert (u_mcsel.opi_after == window_reference);
    end
  end

  for (genvar output_port = 0; output_port < PORTS; output_port++) begin : g_output
    always_comb begin
      if (rst_n && rooted) begin
        root_is_reference :
        assert ((u_mcsel.root_valid[output_port] == root_found[output_port]) &&
                (!root_found[output_port] ||
                 (u_mcsel.root_rank[output_port] == rank_seen[root_input[output_port]])));
      end
      if (rst_n) begin
        output_at_most_one :
        assert (((grant[0][output_port] & (grant[0][output_port] - 1'b1)) == '0) &&
                ((grant[1][output_port] & (grant[1][output_port] - 1'b1)) == '0));
        input_once_at_output : assert ((grant[0][output_port] & grant[1][output_port]) == '0);
        sub_slot_zero_first :
        assert ((grant[0][output_port] != '0) || (grant[1][output_port] == '0));
      end
      if (rst_n && merge_cycle) begin
        grant_was_requested :
        assert (((grant[0][output_port] | grant[1][output_port]) & ~column[output_port]) == '0);
        capacity_respected : assert (two_places[output_port] || (grant[1][output_port] == '0));
        requested_is_granted :
        assert ((column[output_port] == '0) || (grant[0][output_port] != '0));
        second_place_is_filled :
        assert (!two_places[output_port] || ($countones(
            column[output_port]
        ) < 2) || (grant[1][output_port] != '0));
        if (weighted[output_port]) begin
          weighted_up_to_t : assert (grant[0][output_port] == grant_reference[0][output_port]);
        end else begin
          round_robin_from_opi : assert (grant[0][output_port] == grant_reference[0][output_port]);
        end
        if (second_weighted[output_port]) begin
          second_weighted_up_to_t :
          assert (grant[1][output_port] == grant_reference[1][output_port]);
        end else begin
          second_round_robin_from_opi :
          assert (grant[1][output_port] == grant_reference[1][output_port]);
        end
      end
    end

    // The second roots exist where speedup mode is built
    if (CAPACITY) begin : g_second
      always_comb begin
        if (rst_n && rooted) begin
          second_is_reference :
          assert ((u_mcsel.root_valid[PORTS+output_port] == second_found[output_port]) &&
                  (!second_found[output_port] ||
                   (u_mcsel.root_rank[PORTS+output_port] == rank_seen[second_input[output_port]])));
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  // A merge must be reachable with a grant, so that the proof is not vacuous.
  always_comb begin
    if (rst_n && merge_cycle) begin
      merge_with_grants :
      cover ((grant[0][0] != '0) && (grant[0][PORTS-1] != '0)
             && (grant[0][0] != grant[0][PORTS-1]));
    end
  end

  // Where outputs have two places, both must be reachable at once
  if (CAPACITY) begin : g_second_cover
    always_comb begin
      if (rst_n && merge_cycle) begin
        merge_with_second_places : cover ((grant[1][0] != '0) && (grant[1][PORTS-1] != '0));
      end
    end
  end

endmodule
