// =============================================================================
// lx_ucm.sv : prioritized request-grant-accept unicast matcher
// =============================================================================

module lx_ucm
  import lx_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    // Only running, start and cycle are read from the ahead view.
    /* verilator lint_off UNUSEDSIGNAL */
    input  lx_timebase_t               slot_all_ahead,
    /* verilator lint_on UNUSEDSIGNAL */
    input  voq_row_t       [PORTS-1:0] voq_ucm_request,
    input  port_vec_t                  cred_ucm_in_mask_next,
    input  port_vec_t                  cred_all_out_mask,
    // Only the valid bit of the info is read, because an empty matching grants nothing.
    /* verilator lint_off UNUSEDSIGNAL */
    input  lx_match_info_t             merge_all_info,
    /* verilator lint_on UNUSEDSIGNAL */
    input  lx_in_grant_t   [PORTS-1:0] merge_all_in_grant,
    input  lx_out_grant_t  [PORTS-1:0] merge_all_out_grant,
    output lx_uc_match_t   [PORTS-1:0] ucm_merge_match
);

  localparam int unsigned LAST_GRANT_CYCLE = 2 * UC_ITERATIONS - 1;
  localparam int unsigned LAST_ACCEPT_CYCLE = 2 * UC_ITERATIONS;
  localparam int unsigned FIRST_ACCEPT_CYCLE = 2;

  // ---------------------------------------------------------------------------
  // Stage strobes
  // ---------------------------------------------------------------------------
  // The clear follows start also while stopped, so its flop resets to 1, the
  // value of start in the first cycle after reset.
  logic                     clear_next;
  logic                     grant_next;
  logic                     accept_next;
  logic                     first_iteration_next;
  logic                     pointer_next;

  logic                     clear_enable_q;
  logic                     grant_enable_q;
  logic                     accept_enable_q;
  logic                     first_iteration_q;
  logic [STROBE_COPIES-1:0] pointer_strobe_q;
  logic [STROBE_COPIES-1:0] pointer_enable;

  assign clear_next = slot_all_ahead.start;
  assign grant_next = slot_all_ahead.running && slot_all_ahead.cycle[0]
                      && (slot_all_ahead.cycle <= CYCLE_W'(LAST_GRANT_CYCLE));
  assign accept_next = slot_all_ahead.running && !slot_all_ahead.cycle[0]
                       && (slot_all_ahead.cycle >= CYCLE_W'(FIRST_ACCEPT_CYCLE))
                       && (slot_all_ahead.cycle <= CYCLE_W'(LAST_ACCEPT_CYCLE));
  assign first_iteration_next = (slot_all_ahead.cycle == CYCLE_W'(FIRST_ACCEPT_CYCLE));
  assign pointer_next = slot_all_ahead.running && slot_all_ahead.start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_enable_q    <= 1'b1;
      grant_enable_q    <= 1'b0;
      accept_enable_q   <= 1'b0;
      first_iteration_q <= 1'b0;
    end else begin
      clear_enable_q    <= clear_next;
      grant_enable_q    <= grant_next;
      accept_enable_q   <= accept_next;
      first_iteration_q <= first_iteration_next;
    end
  end

  // Pointer strobe, one copy per port group
  for (genvar copy = 0; copy < STROBE_COPIES; copy++) begin : g_pointer_strobe
    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pointer_strobe_q[copy] <= 1'b0;
      end else begin
        pointer_strobe_q[copy] <= pointer_next;
      end
    end

    assign pointer_enable[copy] = pointer_strobe_q[copy] && merge_all_info.valid;
  end

  // ---------------------------------------------------------------------------
  // Input mask copies
  // ---------------------------------------------------------------------------
  // Each group of STROBE_GROUP grant arbiters reads a separate copy of the
  // mask to keep the fanout of a mask bit small. The copies load in c0 as the
  // mask of lx_cred does and must hold the same value in every cycle.
  logic      [STROBE_COPIES-1:0] capture_q;
  port_vec_t [STROBE_COPIES-1:0] in_mask_q;

  lx_stage_strobe #(
      .COPIES(STROBE_COPIES),
      .CYCLE (0)
  ) u_capture (
      .clk           (clk),
      .rst_n         (rst_n),
      .slot_all_ahead(slot_all_ahead),
      .stage_q       (capture_q)
  );

  for (genvar copy = 0; copy < STROBE_COPIES; copy++) begin : g_in_mask_copy
    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        in_mask_q[copy] <= '0;
      end else if (capture_q[copy]) begin
        in_mask_q[copy] <= cred_ucm_in_mask_next;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Iteration state
  // ---------------------------------------------------------------------------
  lx_uc_match_t [        PORTS-1:0]              match_q;
  port_vec_t    [        PORTS-1:0]              grant_onehot_q;
  port_vec_t    [STROBE_COPIES-1:0]              in_matched_q;

  port_t        [        PORTS-1:0][CLASSES-1:0] grant_pointer_q;
  port_t        [        PORTS-1:0][CLASSES-1:0] accept_pointer_q;

  port_vec_t    [STROBE_COPIES-1:0]              in_free;
  port_vec_t                                     out_taken;
  port_vec_t                                     out_free;

  // Free inputs, one copy per group of grant arbiters
  always_comb begin
    for (int copy = 0; copy < STROBE_COPIES; copy++) begin
      in_free[copy] = in_mask_q[copy] & ~in_matched_q[copy];
    end
  end

  always_comb begin
    out_taken = '0;
    for (int input_port = 0; input_port < PORTS; input_port++) begin
      for (int output_port = 0; output_port < PORTS; output_port++) begin
        if (match_q[input_port].valid && (match_q[input_port].port == PORT_W'(output_port))) begin
          out_taken[output_port] = 1'b1;
        end
      end
    end
    out_free = cred_all_out_mask & ~out_taken;
  end

  // ---------------------------------------------------------------------------
  // Grant arbiters, one per output
  // ---------------------------------------------------------------------------
  // Grants are registered one-hot per output, so that the accept arbiters
  // read them without a decode.
  port_vec_t [PORTS-1:0] grant_pick_onehot;
  /* verilator lint_off UNUSEDSIGNAL */
  port_vec_t             grant_pick_valid;
  port_t     [PORTS-1:0] grant_pick_index;
  class_t    [PORTS-1:0] grant_pick_class;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar output_port = 0; output_port < PORTS; output_port++) begin : g_grant
    port_vec_t [CLASSES-1:0] column_request;

    always_comb begin
      for (int cls = 0; cls < CLASSES; cls++) begin
        for (int input_port = 0; input_port < PORTS; input_port++) begin
          column_request[cls][input_port] = voq_ucm_request[input_port][output_port][cls]
                                            && in_free[output_port/STROBE_GROUP][input_port];
        end
      end
    end

    lx_ucm_arbiter u_arbiter (
        .request    (column_request),
        .pointer    (grant_pointer_q[output_port]),
        .pick_valid (grant_pick_valid[output_port]),
        .pick_index (grant_pick_index[output_port]),
        .pick_onehot(grant_pick_onehot[output_port]),
        .pick_class (grant_pick_class[output_port])
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        grant_onehot_q[output_port] <= '0;
      end else if (grant_enable_q) begin
        grant_onehot_q[output_port] <= grant_pick_onehot[output_port]
                                       & {PORTS{out_free[output_port]}};
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Accept arbiters, one per input
  // ---------------------------------------------------------------------------
  port_vec_t             accept_pick_valid;
  port_t     [PORTS-1:0] accept_pick_index;
  class_t    [PORTS-1:0] accept_pick_class;
  /* verilator lint_off UNUSEDSIGNAL */
  port_vec_t [PORTS-1:0] accept_pick_onehot;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar input_port = 0; input_port < PORTS; input_port++) begin : g_accept
    port_vec_t               granted;
    port_vec_t [CLASSES-1:0] row_request;

    // The grant carries no class because the granting output chose the
    // highest class of this input, which the request row alone reproduces.
    always_comb begin
      for (int output_port = 0; output_port < PORTS; output_port++) begin
        granted[output_port] = grant_onehot_q[output_port][input_port];
      end
      for (int cls = 0; cls < CLASSES; cls++) begin
        for (int output_port = 0; output_port < PORTS; output_port++) begin
          row_request[cls][output_port] = voq_ucm_request[input_port][output_port][cls]
                                          && granted[output_port];
        end
      end
    end

    lx_ucm_arbiter u_arbiter (
        .request    (row_request),
        .pointer    (accept_pointer_q[input_port]),
        .pick_valid (accept_pick_valid[input_port]),
        .pick_index (accept_pick_index[input_port]),
        .pick_onehot(accept_pick_onehot[input_port]),
        .pick_class (accept_pick_class[input_port])
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        match_q[input_port] <= '0;
      end else if (clear_enable_q) begin
        match_q[input_port] <= '0;
      end else if (accept_enable_q && accept_pick_valid[input_port]) begin
        match_q[input_port].valid <= 1'b1;
        match_q[input_port].port  <= accept_pick_index[input_port];
        match_q[input_port].cls   <= accept_pick_class[input_port];
        match_q[input_port].first <= first_iteration_q;
      end
    end
  end

  // The match valid bits are kept again once per group of grant arbiters, so
  // that each copy drives one group instead of every grant arbiter.
  for (genvar copy = 0; copy < STROBE_COPIES; copy++) begin : g_matched_copy
    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        in_matched_q[copy] <= '0;
      end else if (clear_enable_q) begin
        in_matched_q[copy] <= '0;
      end else if (accept_enable_q) begin
        in_matched_q[copy] <= in_matched_q[copy] | accept_pick_valid;
      end
    end
  end

  assign ucm_merge_match = match_q;

  // ---------------------------------------------------------------------------
  // Pointer update from the final matching
  // ---------------------------------------------------------------------------
  function automatic port_t next_port(input port_t port);
    return (port == PORT_W'(PORTS - 1)) ? '0 : port + 1'b1;
  endfunction

  for (genvar input_port = 0; input_port < PORTS; input_port++) begin : g_accept_pointer
    lx_uc_match_t final_match;

    assign final_match = merge_all_in_grant[input_port].uc[0];

    for (genvar cls = 0; cls < CLASSES; cls++) begin : g_class
      logic update;

      assign update = pointer_enable[input_port/STROBE_GROUP] && final_match.valid
                      && final_match.first
                      && (final_match.cls == CLASS_W'(cls));

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          accept_pointer_q[input_port][cls] <= '0;
        end else if (update) begin
          accept_pointer_q[input_port][cls] <= next_port(final_match.port);
        end
      end
    end
  end

  for (genvar output_port = 0; output_port < PORTS; output_port++) begin : g_grant_pointer
    lx_out_grant_t out_grant;
    logic          source_valid;
    logic          source_first;
    class_t        source_class;

    assign out_grant    = merge_all_out_grant[output_port];
    assign source_valid = merge_all_in_grant[out_grant.source].uc[0].valid;
    assign source_first = merge_all_in_grant[out_grant.source].uc[0].first;
    assign source_class = merge_all_in_grant[out_grant.source].uc[0].cls;

    for (genvar cls = 0; cls < CLASSES; cls++) begin : g_class
      logic update;

      assign update = pointer_enable[output_port/STROBE_GROUP] && out_grant.valid
                      && !out_grant.mc && source_valid && source_first
                      && (source_class == CLASS_W'(cls));

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          grant_pointer_q[output_port][cls] <= '0;
        end else if (update) begin
          grant_pointer_q[output_port][cls] <= next_port(out_grant.source);
        end
      end
    end
  end

endmodule
