// =============================================================================
// lx_ucm_chk.sv : unicast matcher assertions
// =============================================================================

module lx_ucm_chk
  import lx_pkg::*;
(
    input logic                                                       clk,
    input logic                                                       rst_n,
    input lx_timebase_t                                               slot_all_ahead,
    // Only the speedup bit is read from the configuration.
    /* verilator lint_off UNUSEDSIGNAL */
    input lx_cfg_t                                                    csr_all_cfg_ahead,
    /* verilator lint_on UNUSEDSIGNAL */
    input voq_row_t     [        PORTS-1:0]                           voq_ucm_request,
    input voq_row_t     [        PORTS-1:0]                           voq_ucm_request_second,
    input port_vec_t                                                  cred_ucm_in_mask_next,
    input port_vec_t                                                  cred_all_out_mask,
    input port_vec_t                                                  cred_all_out_mask_second,
    // Read in planes builds only
    /* verilator lint_off UNUSEDSIGNAL */
    input lx_turn_t                                                   slot_all_turn,
    input port_vec_t    [     SUBSLOTS-1:0]                           cred_ucm_in_match_next,
    input port_vec_t    [     SUBSLOTS-1:0]                           cred_all_in_match,
    input port_vec_t    [     SUBSLOTS-1:0]                           cred_all_out_match,
    /* verilator lint_on UNUSEDSIGNAL */
    input lx_uc_match_t [     SUBSLOTS-1:0][  PORTS-1:0]              ucm_merge_match,
    input port_vec_t    [     SUBSLOTS-1:0]                           ucm_merge_taken,
    input port_t        [    MATCHINGS-1:0][  PORTS-1:0][CLASSES-1:0] grant_pointer_q,
    input port_t        [    MATCHINGS-1:0][  PORTS-1:0][CLASSES-1:0] accept_pointer_q,
    input port_t        [        PORTS-1:0][CLASSES-1:0]              grant_pointer_active,
    input port_t        [        PORTS-1:0][CLASSES-1:0]              accept_pointer_active,
    input port_vec_t    [        PORTS-1:0]                           grant_onehot_q,
    input port_vec_t    [STROBE_COPIES-1:0]                           in_matched_q,
    input port_vec_t    [STROBE_COPIES-1:0]                           in_mask_q,
    input logic         [STROBE_COPIES-1:0]                           capture_q,
    input logic                                                       speedup_q,
    input logic                                                       split,
    input logic                                                       clear_enable_q,
    input logic                                                       grant_enable_q,
    input logic                                                       accept_enable_q,
    input logic                                                       first_iteration_q,
    input logic                                                       second_q,
    input logic                                                       restart_q,
    input logic         [STROBE_COPIES-1:0]                           pointer_strobe_q
);

  localparam int unsigned LAST_GRANT_CYCLE = 2 * UC_ITERATIONS - 1;
  localparam int unsigned LAST_ACCEPT_CYCLE = 2 * UC_ITERATIONS;
  localparam int unsigned FIRST_ACCEPT_CYCLE = 2;
  localparam int unsigned RESTART_CYCLE = 2 * UC_ITERATIONS_FIRST;
  localparam int unsigned SECOND_ACCEPT_CYCLE = RESTART_CYCLE + FIRST_ACCEPT_CYCLE;

  // ---------------------------------------------------------------------------
  // Timebase of this cycle
  // ---------------------------------------------------------------------------
  // lx_ucm has no timebase port, so the checker rebuilds it. Only running,
  // start and cycle are checked.
  /* verilator lint_off UNUSEDSIGNAL */
  lx_timebase_t slot_all_timebase;
  logic         armed_q;
  /* verilator lint_on UNUSEDSIGNAL */

  lx_chk_timebase u_timebase (
      .clk           (clk),
      .rst_n         (rst_n),
      .slot_all_ahead(slot_all_ahead),
      .timebase_q    (slot_all_timebase),
      .armed_q       (armed_q)
  );

  logic   running;
  cycle_t cycle;
  logic   merge_cycle;

  assign running     = slot_all_timebase.running;
  assign cycle       = slot_all_timebase.cycle;
  assign merge_cycle = running && (cycle == CYCLE_W'(MERGE_CYCLE));

  // ---------------------------------------------------------------------------
  // Mode
  // ---------------------------------------------------------------------------
  // The strobes of this cycle were formed from the split of the previous one.
  logic speedup_expected_q;
  logic strobe_mode_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      speedup_expected_q <= 1'b0;
      strobe_mode_q      <= 1'b0;
    end else begin
      speedup_expected_q <= SPEEDUP_AVAILABLE && csr_all_cfg_ahead.speedup;
      strobe_mode_q      <= split;
    end
  end

  a_speedup_copy :
  assert property (@(posedge clk) disable iff (!rst_n) speedup_q == speedup_expected_q);

  a_speedup_held :
  assert property (@(posedge clk) disable iff (!rst_n) running && $past(
      running
  ) |-> $stable(
      speedup_q
  ));

  if (PLANES > 1) begin : g_split_turn
    a_split_turn :
    assert property (@(posedge clk) disable iff (!rst_n)
        split == (speedup_q && slot_all_turn.working[1]));
  end else begin : g_split_mode
    a_split_mode :
    assert property (@(posedge clk) disable iff (!rst_n) split == speedup_q);
  end

  // ---------------------------------------------------------------------------
  // Input mask
  // ---------------------------------------------------------------------------
  // The checker keeps its own register of the mask, loaded like the mask of
  // lx_cred, and every copy in the design must equal it.
  logic      capture;
  port_vec_t in_mask_expected_q;

  assign capture = running && slot_all_timebase.start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_mask_expected_q <= '0;
    end else if (capture) begin
      in_mask_expected_q <= cred_ucm_in_mask_next;
    end
  end

  a_capture_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) capture_q == {STROBE_COPIES{capture}});

  // With planes the copies hold the mask of matching 0 from c1 and that of
  // matching 1 from the start of M(m,1).
  port_vec_t [SUBSLOTS-1:0] subslot_in_mask;

  if (PLANES > 1) begin : g_in_match
    port_vec_t [SUBSLOTS-1:0] in_match_expected_q;
    logic                     mask_second_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        in_match_expected_q <= '0;
        mask_second_q       <= 1'b0;
      end else if (capture) begin
        in_match_expected_q <= cred_ucm_in_match_next;
        mask_second_q       <= 1'b0;
      end else if (restart_q) begin
        mask_second_q <= 1'b1;
      end
    end

    assign subslot_in_mask = in_match_expected_q;

    for (genvar copy = 0; copy < STROBE_COPIES; copy++) begin : g_in_mask_copy
      a_in_mask_copy :
      assert property (@(posedge clk) disable iff (!rst_n)
          in_mask_q[copy] == in_match_expected_q[mask_second_q]);
    end

    // The common mask is the union of both matchings
    a_in_mask_union :
    assert property (@(posedge clk) disable iff (!rst_n)
        in_mask_expected_q == (in_match_expected_q[0] | in_match_expected_q[1]));

    // The registered masks of lx_cred follow their next view
    a_in_match_registered :
    assert property (@(posedge clk) disable iff (!rst_n)
        running && (cycle != '0) |-> cred_all_in_match == in_match_expected_q);
  end else begin : g_in_mask
    assign subslot_in_mask = {SUBSLOTS{in_mask_expected_q}};

    for (genvar copy = 0; copy < STROBE_COPIES; copy++) begin : g_in_mask_copy
      a_in_mask_copy :
      assert property (@(posedge clk) disable iff (!rst_n) in_mask_q[copy] == in_mask_expected_q);
    end
  end

  // The second-request flag of a VOQ implies its request flag
  for (genvar input_port = 0; input_port < PORTS; input_port++) begin : g_second_request
    a_second_request_subset :
    assert property (@(posedge clk) disable iff (!rst_n)
        running && (cycle != '0)
        |-> (voq_ucm_request_second[input_port] & ~voq_ucm_request[input_port]) == '0);
  end

  // ---------------------------------------------------------------------------
  // Requests and eligible outputs of each matching
  // ---------------------------------------------------------------------------
  voq_row_t  [SUBSLOTS-1:0][PORTS-1:0] subslot_request;
  port_vec_t [SUBSLOTS-1:0]            subslot_out_mask;

  if (PLANES > 1) begin : g_out_match
    assign subslot_out_mask = cred_all_out_match;

    // The common output masks are the union and, with K = 2, the intersection
    a_out_mask_union :
    assert property (@(posedge clk) disable iff (!rst_n)
        running && (cycle != '0)
        |-> cred_all_out_mask == (cred_all_out_match[0] | cred_all_out_match[1]));

    a_out_mask_second_both :
    assert property (@(posedge clk) disable iff (!rst_n)
        running && (cycle != '0)
        |-> cred_all_out_mask_second
            == (speedup_q ? cred_all_out_match[0] & cred_all_out_match[1] : '0));
  end else begin : g_out_mask
    assign subslot_out_mask[0] = cred_all_out_mask;
    assign subslot_out_mask[1] = cred_all_out_mask_second;
  end

  always_comb begin
    for (int input_port = 0; input_port < PORTS; input_port++) begin
      for (int output_port = 0; output_port < PORTS; output_port++) begin
        for (int cls = 0; cls < CLASSES; cls++) begin
          logic first_granted;
          first_granted = ucm_merge_match[0][input_port].valid
                          && (ucm_merge_match[0][input_port].port == PORT_W'(output_port))
                          && (ucm_merge_match[0][input_port].cls == CLASS_W'(cls));
          subslot_request[0][input_port][output_port][cls] =
              voq_ucm_request[input_port][output_port][cls];
          subslot_request[1][input_port][output_port][cls] =
              voq_ucm_request_second[input_port][output_port][cls]
              || (voq_ucm_request[input_port][output_port][cls] && !first_granted);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Match bookkeeping per sub-slot
  // ---------------------------------------------------------------------------
  port_vec_t [SUBSLOTS-1:0] output_used;
  logic      [SUBSLOTS-1:0] output_twice;
  port_vec_t [SUBSLOTS-1:0] pair_requested;
  port_vec_t [SUBSLOTS-1:0] pair_eligible;
  port_vec_t [SUBSLOTS-1:0] pair_top_class;
  port_vec_t                single_cell_twice;
  port_vec_t [SUBSLOTS-1:0] match_valid;
  logic                     pointer_range_error;

  always_comb begin
    output_used  = '0;
    output_twice = '0;
    for (int subslot = 0; subslot < SUBSLOTS; subslot++) begin
      for (int input_port = 0; input_port < PORTS; input_port++) begin
        port_t      match_port;
        class_t     match_class;
        class_vec_t pair_request;
        match_port   = ucm_merge_match[subslot][input_port].port;
        match_class  = ucm_merge_match[subslot][input_port].cls;
        pair_request = '0;
        for (int output_port = 0; output_port < PORTS; output_port++) begin
          if (match_port == PORT_W'(output_port)) begin
            pair_request = subslot_request[subslot][input_port][output_port];
          end
        end

        match_valid[subslot][input_port] = ucm_merge_match[subslot][input_port].valid;
        pair_requested[subslot][input_port] = pair_request[match_class];
        pair_top_class[subslot][input_port] = 1'b1;
        for (int cls = 0; cls < CLASSES; cls++) begin
          if ((CLASS_W'(cls) > match_class) && pair_request[cls]) begin
            pair_top_class[subslot][input_port] = 1'b0;
          end
        end
        pair_eligible[subslot][input_port] = subslot_in_mask[subslot][input_port]
                                             && (32'(match_port) < PORTS)
                                             && subslot_out_mask[subslot][match_port];

        if (ucm_merge_match[subslot][input_port].valid && (32'(match_port) < PORTS)) begin
          if (output_used[subslot][match_port]) begin
            output_twice[subslot] = 1'b1;
          end
          output_used[subslot][match_port] = 1'b1;
        end
      end
    end

    for (int input_port = 0; input_port < PORTS; input_port++) begin
      port_t  match_port;
      class_t match_class;
      logic   two_cells;
      match_port  = ucm_merge_match[1][input_port].port;
      match_class = ucm_merge_match[1][input_port].cls;
      two_cells   = 1'b0;
      for (int output_port = 0; output_port < PORTS; output_port++) begin
        if (match_port == PORT_W'(output_port)) begin
          two_cells = voq_ucm_request_second[input_port][output_port][match_class];
        end
      end
      single_cell_twice[input_port] = ucm_merge_match[0][input_port].valid
                                      && ucm_merge_match[1][input_port].valid
                                      && (ucm_merge_match[0][input_port].port == match_port)
                                      && (ucm_merge_match[0][input_port].cls == match_class)
                                      && !two_cells;
    end

    pointer_range_error = 1'b0;
    for (int matching = 0; matching < MATCHINGS; matching++) begin
      for (int port = 0; port < PORTS; port++) begin
        for (int cls = 0; cls < CLASSES; cls++) begin
          if ((32'(grant_pointer_q[matching][port][cls]) >= PORTS)
              || (32'(accept_pointer_q[matching][port][cls]) >= PORTS)) begin
            pointer_range_error = 1'b1;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Matched pairs per sub-slot
  // ---------------------------------------------------------------------------
  // Each input holds one pair per sub-slot, so one output per input and
  // sub-slot needs no check of its own.
  for (genvar subslot = 0; subslot < SUBSLOTS; subslot++) begin : g_subslot
    for (genvar input_port = 0; input_port < PORTS; input_port++) begin : g_input
      a_pair_requested :
      assert property (@(posedge clk) disable iff (!rst_n)
          merge_cycle && match_valid[subslot][input_port]
          |-> pair_requested[subslot][input_port]);

      // No grant goes below a class that the input still requests there
      a_pair_top_class :
      assert property (@(posedge clk) disable iff (!rst_n)
          merge_cycle && match_valid[subslot][input_port]
          |-> pair_top_class[subslot][input_port]);

      a_pair_eligible :
      assert property (@(posedge clk) disable iff (!rst_n)
          merge_cycle && match_valid[subslot][input_port]
          |-> pair_eligible[subslot][input_port]);

      a_match_class_range :
      assert property (@(posedge clk) disable iff (!rst_n)
          match_valid[subslot][input_port]
          |-> 32'(ucm_merge_match[subslot][input_port].cls) < CLASSES);
    end

    a_output_once :
    assert property (@(posedge clk) disable iff (!rst_n) !output_twice[subslot]);

    // Taken outputs follow the pairs
    a_taken_view :
    assert property (@(posedge clk) disable iff (!rst_n)
        ucm_merge_taken[subslot] == output_used[subslot]);
  end

  for (genvar input_port = 0; input_port < PORTS; input_port++) begin : g_single_cell
    a_single_cell_once :
    assert property (@(posedge clk) disable iff (!rst_n)
        merge_cycle |-> !single_cell_twice[input_port]);
  end

  a_second_empty_unless_split :
  assert property (@(posedge clk) disable iff (!rst_n)
      !split && !strobe_mode_q |-> ucm_merge_match[1] == '0);

  // A matching without a working plane is empty
  if (PLANES > 1) begin : g_working
    for (genvar subslot = 0; subslot < SUBSLOTS; subslot++) begin : g_subslot
      a_empty_without_plane :
      assert property (@(posedge clk) disable iff (!rst_n)
          merge_cycle && !slot_all_turn.working[subslot] |-> ucm_merge_match[subslot] == '0);
    end
  end

  a_held_through_merge :
  assert property (@(posedge clk) disable iff (!rst_n) merge_cycle |=> $stable(ucm_merge_match));

  // ---------------------------------------------------------------------------
  // Pointers and one-hot grants
  // ---------------------------------------------------------------------------
  a_pointer_range :
  assert property (@(posedge clk) disable iff (!rst_n) !pointer_range_error);

  for (genvar output_port = 0; output_port < PORTS; output_port++) begin : g_output
    a_grant_onehot :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant_onehot_q[output_port]));
  end

  // The arbiters read set 1 from the start of M(m,1) to the next pointer update
  logic pointer_second_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pointer_second_q <= 1'b0;
    end else if (pointer_strobe_q[0]) begin
      pointer_second_q <= 1'b0;
    end else if (restart_q) begin
      pointer_second_q <= 1'b1;
    end
  end

  a_pointer_active :
  assert property (@(posedge clk) disable iff (!rst_n)
      pointer_second_q ? (grant_pointer_active == grant_pointer_q[MATCHINGS-1])
                         && (accept_pointer_active == accept_pointer_q[MATCHINGS-1])
                       : (grant_pointer_active == grant_pointer_q[0])
                         && (accept_pointer_active == accept_pointer_q[0]));

  // ---------------------------------------------------------------------------
  // Matched copies follow the matching in progress
  // ---------------------------------------------------------------------------
  logic matched_second_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      matched_second_q <= 1'b0;
    end else if (clear_enable_q) begin
      matched_second_q <= 1'b0;
    end else if (restart_q) begin
      matched_second_q <= 1'b1;
    end
  end

  for (genvar copy = 0; copy < STROBE_COPIES; copy++) begin : g_matched_copy
    a_matched_copy :
    assert property (@(posedge clk) disable iff (!rst_n)
        in_matched_q[copy] == (matched_second_q ? match_valid[1] : match_valid[0]));
  end

  a_idle_when_stopped :
  assert property (@(posedge clk) disable iff (!rst_n)
      !slot_all_timebase.running |-> ucm_merge_match == '0);

  a_clear_at_boundary :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_all_timebase.start |=> ucm_merge_match == '0);

  // ---------------------------------------------------------------------------
  // Stage strobes against the timebase decode
  // ---------------------------------------------------------------------------
  a_clear_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) clear_enable_q == slot_all_timebase.start);

  a_grant_strobe :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_enable_q == (running && cycle[0] && (cycle <= CYCLE_W'(LAST_GRANT_CYCLE))));

  a_accept_strobe :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept_enable_q == (running && !cycle[0] && (cycle >= CYCLE_W'(FIRST_ACCEPT_CYCLE))
                          && (cycle <= CYCLE_W'(LAST_ACCEPT_CYCLE))));

  a_first_iteration :
  assert property (@(posedge clk) disable iff (!rst_n)
      first_iteration_q == ((cycle == CYCLE_W'(FIRST_ACCEPT_CYCLE))
                            || (strobe_mode_q && (cycle == CYCLE_W'(SECOND_ACCEPT_CYCLE)))));

  a_second_strobe :
  assert property (@(posedge clk) disable iff (!rst_n)
      second_q == (strobe_mode_q && (cycle > CYCLE_W'(RESTART_CYCLE))));

  a_restart_strobe :
  assert property (@(posedge clk) disable iff (!rst_n)
      restart_q == (strobe_mode_q && running && (cycle == CYCLE_W'(RESTART_CYCLE))));

  a_pointer_strobe :
  assert property (@(posedge clk) disable iff (!rst_n)
      pointer_strobe_q == {STROBE_COPIES{running && slot_all_timebase.start}});

endmodule

bind lx_ucm lx_ucm_chk u_lx_ucm_chk (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .slot_all_ahead          (slot_all_ahead),
    .csr_all_cfg_ahead       (csr_all_cfg_ahead),
    .voq_ucm_request         (voq_ucm_request),
    .voq_ucm_request_second  (voq_ucm_request_second),
    .cred_ucm_in_mask_next   (cred_ucm_in_mask_next),
    .cred_all_out_mask       (cred_all_out_mask),
    .cred_all_out_mask_second(cred_all_out_mask_second),
    .slot_all_turn           (slot_all_turn),
    .cred_ucm_in_match_next  (cred_ucm_in_match_next),
    .cred_all_in_match       (cred_all_in_match),
    .cred_all_out_match      (cred_all_out_match),
    .ucm_merge_match         (ucm_merge_match),
    .ucm_merge_taken         (ucm_merge_taken),
    .grant_pointer_q         (grant_pointer_q),
    .accept_pointer_q        (accept_pointer_q),
    .grant_pointer_active    (grant_pointer_active),
    .accept_pointer_active   (accept_pointer_active),
    .grant_onehot_q          (grant_onehot_q),
    .in_matched_q            (in_matched_q),
    .in_mask_q               (in_mask_q),
    .capture_q               (capture_q),
    .speedup_q               (speedup_q),
    .split                   (split),
    .clear_enable_q          (clear_enable_q),
    .grant_enable_q          (grant_enable_q),
    .accept_enable_q         (accept_enable_q),
    .first_iteration_q       (first_iteration_q),
    .second_q                (second_q),
    .restart_q               (restart_q),
    .pointer_strobe_q        (pointer_strobe_q)
);
