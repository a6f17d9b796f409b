// =============================================================================
// lx_ucm_chk.sv : unicast matcher assertions
// =============================================================================

module lx_ucm_chk
  import lx_pkg::*;
(
    input logic                                          clk,
    input logic                                          rst_n,
    input lx_timebase_t                                  slot_all_ahead,
    input voq_row_t     [        PORTS-1:0]              voq_ucm_request,
    input port_vec_t                                     cred_ucm_in_mask_next,
    input port_vec_t                                     cred_all_out_mask,
    input lx_uc_match_t [        PORTS-1:0]              ucm_merge_match,
    input port_t        [        PORTS-1:0][CLASSES-1:0] grant_pointer_q,
    input port_t        [        PORTS-1:0][CLASSES-1:0] accept_pointer_q,
    input port_vec_t    [        PORTS-1:0]              grant_onehot_q,
    input port_vec_t    [STROBE_COPIES-1:0]              in_matched_q,
    input port_vec_t    [STROBE_COPIES-1:0]              in_mask_q,
    input logic         [STROBE_COPIES-1:0]              capture_q,
    input logic                                          clear_enable_q,
    input logic                                          grant_enable_q,
    input logic                                          accept_enable_q,
    input logic                                          first_iteration_q,
    input logic         [STROBE_COPIES-1:0]              pointer_strobe_q
);

  localparam int unsigned LAST_GRANT_CYCLE = 2 * UC_ITERATIONS - 1;
  localparam int unsigned LAST_ACCEPT_CYCLE = 2 * UC_ITERATIONS;
  localparam int unsigned FIRST_ACCEPT_CYCLE = 2;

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

  for (genvar copy = 0; copy < STROBE_COPIES; copy++) begin : g_in_mask_copy
    a_in_mask_copy :
    assert property (@(posedge clk) disable iff (!rst_n) in_mask_q[copy] == in_mask_expected_q);
  end

  // ---------------------------------------------------------------------------
  // Match bookkeeping
  // ---------------------------------------------------------------------------
  port_vec_t output_used;
  logic      output_twice;
  port_vec_t pair_requested;
  port_vec_t pair_eligible;
  port_vec_t pair_top_class;
  logic      pointer_range_error;

  always_comb begin
    output_used  = '0;
    output_twice = 1'b0;
    for (int input_port = 0; input_port < PORTS; input_port++) begin
      port_t      match_port;
      class_t     match_class;
      class_vec_t pair_request;
      match_port   = ucm_merge_match[input_port].port;
      match_class  = ucm_merge_match[input_port].cls;
      pair_request = '0;
      for (int output_port = 0; output_port < PORTS; output_port++) begin
        if (match_port == PORT_W'(output_port)) begin
          pair_request = voq_ucm_request[input_port][output_port];
        end
      end

      pair_requested[input_port] = pair_request[match_class];
      pair_top_class[input_port] = 1'b1;
      for (int cls = 0; cls < CLASSES; cls++) begin
        if ((CLASS_W'(cls) > match_class) && pair_request[cls]) begin
          pair_top_class[input_port] = 1'b0;
        end
      end
      pair_eligible[input_port] = in_mask_expected_q[input_port]
                                  && (32'(match_port) < PORTS)
                                  && cred_all_out_mask[match_port];

      if (ucm_merge_match[input_port].valid && (32'(match_port) < PORTS)) begin
        if (output_used[match_port]) begin
          output_twice = 1'b1;
        end
        output_used[match_port] = 1'b1;
      end
    end

    pointer_range_error = 1'b0;
    for (int port = 0; port < PORTS; port++) begin
      for (int cls = 0; cls < CLASSES; cls++) begin
        if ((32'(grant_pointer_q[port][cls]) >= PORTS)
            || (32'(accept_pointer_q[port][cls]) >= PORTS)) begin
          pointer_range_error = 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Matched pairs
  // ---------------------------------------------------------------------------
  for (genvar input_port = 0; input_port < PORTS; input_port++) begin : g_input
    a_pair_requested :
    assert property (@(posedge clk) disable iff (!rst_n)
        merge_cycle && ucm_merge_match[input_port].valid |-> pair_requested[input_port]);

    a_pair_top_class :
    assert property (@(posedge clk) disable iff (!rst_n)
        merge_cycle && ucm_merge_match[input_port].valid |-> pair_top_class[input_port]);

    a_pair_eligible :
    assert property (@(posedge clk) disable iff (!rst_n)
        merge_cycle && ucm_merge_match[input_port].valid |-> pair_eligible[input_port]);

    a_match_class_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        ucm_merge_match[input_port].valid |-> 32'(ucm_merge_match[input_port].cls) < CLASSES);
  end

  // ---------------------------------------------------------------------------
  // Exclusive outputs and pointer range
  // ---------------------------------------------------------------------------
  a_output_once :
  assert property (@(posedge clk) disable iff (!rst_n) !output_twice);

  a_pointer_range :
  assert property (@(posedge clk) disable iff (!rst_n) !pointer_range_error);

  for (genvar output_port = 0; output_port < PORTS; output_port++) begin : g_output
    a_grant_onehot :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant_onehot_q[output_port]));
  end

  port_vec_t match_valid;

  always_comb begin
    for (int input_port = 0; input_port < PORTS; input_port++) begin
      match_valid[input_port] = ucm_merge_match[input_port].valid;
    end
  end

  for (genvar copy = 0; copy < STROBE_COPIES; copy++) begin : g_matched_copy
    a_matched_copy :
    assert property (@(posedge clk) disable iff (!rst_n) in_matched_q[copy] == match_valid);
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
      first_iteration_q == (cycle == CYCLE_W'(FIRST_ACCEPT_CYCLE)));

  a_pointer_strobe :
  assert property (@(posedge clk) disable iff (!rst_n)
      pointer_strobe_q == {STROBE_COPIES{running && slot_all_timebase.start}});

endmodule

bind lx_ucm lx_ucm_chk u_lx_ucm_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .slot_all_ahead       (slot_all_ahead),
    .voq_ucm_request      (voq_ucm_request),
    .cred_ucm_in_mask_next(cred_ucm_in_mask_next),
    .cred_all_out_mask    (cred_all_out_mask),
    .ucm_merge_match      (ucm_merge_match),
    .grant_pointer_q      (grant_pointer_q),
    .accept_pointer_q     (accept_pointer_q),
    .grant_onehot_q       (grant_onehot_q),
    .in_matched_q         (in_matched_q),
    .in_mask_q            (in_mask_q),
    .capture_q            (capture_q),
    .clear_enable_q       (clear_enable_q),
    .grant_enable_q       (grant_enable_q),
    .accept_enable_q      (accept_enable_q),
    .first_iteration_q    (first_iteration_q),
    .pointer_strobe_q     (pointer_strobe_q)
);
