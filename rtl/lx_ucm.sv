// =============================================================================
// lx_ucm.sv : prioritized request-grant-accept unicast matcher
// =============================================================================

module lx_ucm
  import lx_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     rst_n,
    // Only running, start and cycle are read from the ahead view.
    /* verilator lint_off UNUSEDSIGNAL */
    input  lx_timebase_t                             slot_all_ahead,
    // Only the speedup bit is read from the configuration.
    input  lx_cfg_t                                  csr_all_cfg_ahead,
    /* verilator lint_on UNUSEDSIGNAL */
    input  voq_row_t       [   PORTS-1:0]            voq_ucm_request,
    // Both are read in speedup builds only.
    /* verilator lint_off UNUSEDSIGNAL */
    input  voq_row_t       [   PORTS-1:0]            voq_ucm_request_second,
    input  port_vec_t                                cred_all_out_mask_second,
    /* verilator lint_on UNUSEDSIGNAL */
    // One-plane builds read the first two masks, planes builds the turn and
    // the masks of each matching.
    /* verilator lint_off UNUSEDSIGNAL */
    input  port_vec_t                                cred_ucm_in_mask_next,
    input  port_vec_t                                cred_all_out_mask,
    input  lx_turn_t                                 slot_all_turn,
    input  port_vec_t      [SUBSLOTS-1:0]            cred_ucm_in_match_next,
    input  port_vec_t      [SUBSLOTS-1:0]            cred_all_in_match,
    input  port_vec_t      [SUBSLOTS-1:0]            cred_all_out_match,
    /* verilator lint_on UNUSEDSIGNAL */
    // Only the valid bit of the info is read, because an empty matching grants nothing.
    /* verilator lint_off UNUSEDSIGNAL */
    input  lx_match_info_t                           merge_all_info,
    /* verilator lint_on UNUSEDSIGNAL */
    input  lx_in_grant_t   [   PORTS-1:0]            merge_all_in_grant,
    // Builds without the speedup mode ignore sub-slot 1
    /* verilator lint_off UNUSEDSIGNAL */
    input  lx_out_grant_t  [SUBSLOTS-1:0][PORTS-1:0] merge_all_out_grant,
    /* verilator lint_on UNUSEDSIGNAL */
    output lx_uc_match_t   [SUBSLOTS-1:0][PORTS-1:0] ucm_merge_match,
    output port_vec_t      [SUBSLOTS-1:0]            ucm_merge_taken
);

  localparam int unsigned LAST_GRANT_CYCLE = 2 * UC_ITERATIONS - 1;
  localparam int unsigned LAST_ACCEPT_CYCLE = 2 * UC_ITERATIONS;
  localparam int unsigned FIRST_ACCEPT_CYCLE = 2;

  // Speedup mode splits the iterations at the last accept of M(m,0)
  localparam int unsigned RESTART_CYCLE = 2 * UC_ITERATIONS_FIRST;
  localparam int unsigned SECOND_ACCEPT_CYCLE = RESTART_CYCLE + FIRST_ACCEPT_CYCLE;

  // ---------------------------------------------------------------------------
  // Speedup mode copy
  // ---------------------------------------------------------------------------
  // The mode changes only while the scheduler is stopped, so the strobes below
  // may read this copy one cycle ahead of the cycle they serve.
  logic speedup_q;

  if (SPEEDUP_AVAILABLE) begin : g_mode
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        speedup_q <= CFG_RESET.speedup;
      end else begin
        speedup_q <= csr_all_cfg_ahead.speedup;
      end
    end
  end else begin : g_no_mode
    assign speedup_q = 1'b0;
  end

  // A turn with one working plane gives every iteration of the slot to M(m,0).
  // The turn changes at b(m), so it is one cycle late for the ahead view in
  // the last cycle of a slot, but no strobe that reads the split is set there.
  logic split;

  if (PLANES > 1) begin : g_split_turn
    assign split = speedup_q && slot_all_turn.working[1];
  end else begin : g_split_mode
    assign split = speedup_q;
  end

  // ---------------------------------------------------------------------------
  // Stage strobes
  // ---------------------------------------------------------------------------
  // The clear follows start also while stopped, so its flop resets to 1, the
  // value of start in the first cycle after reset.
  logic                     clear_next;
  logic                     grant_next;
  logic                     accept_next;
  logic                     first_iteration_next;
  logic                     second_next;
  logic                     restart_next;
  logic                     pointer_next;

  logic                     clear_enable_q;
  logic                     grant_enable_q;
  logic                     accept_enable_q;
  logic                     first_iteration_q;
  logic                     second_q;
  logic                     restart_q;
  logic [STROBE_COPIES-1:0] pointer_strobe_q;
  logic [STROBE_COPIES-1:0] pointer_enable;

  assign clear_next = slot_all_ahead.start;
  assign grant_next = slot_all_ahead.running && slot_all_ahead.cycle[0]
                      && (slot_all_ahead.cycle <= CYCLE_W'(LAST_GRANT_CYCLE));
  assign accept_next = slot_all_ahead.running && !slot_all_ahead.cycle[0]
                       && (slot_all_ahead.cycle >= CYCLE_W'(FIRST_ACCEPT_CYCLE))
                       && (slot_all_ahead.cycle <= CYCLE_W'(LAST_ACCEPT_CYCLE));
  assign first_iteration_next = (slot_all_ahead.cycle == CYCLE_W'(FIRST_ACCEPT_CYCLE))
                                || (split
                                    && (slot_all_ahead.cycle == CYCLE_W'(SECOND_ACCEPT_CYCLE)));
  assign second_next = split && (slot_all_ahead.cycle > CYCLE_W'(RESTART_CYCLE));
  assign restart_next = split && slot_all_ahead.running
                        && (slot_all_ahead.cycle == CYCLE_W'(RESTART_CYCLE));
  assign pointer_next = slot_all_ahead.running && slot_all_ahead.start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_enable_q    <= 1'b1;
      grant_enable_q    <= 1'b0;
      accept_enable_q   <= 1'b0;
      first_iteration_q <= 1'b0;
      second_q          <= 1'b0;
      restart_q         <= 1'b0;
    end else begin
      clear_enable_q    <= clear_next;
      grant_enable_q    <= grant_next;
      accept_enable_q   <= accept_next;
      first_iteration_q <= first_iteration_next;
      second_q          <= second_next;
      restart_q         <= restart_next;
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

  // With planes the copies switch to the mask of matching 1 when M(m,1)
  // starts, so that the grant arbiters never read a mask select. lx_cred
  // holds that mask from c1 to the slot end.
  if (PLANES > 1) begin : g_in_match
    for (genvar copy = 0; copy < STROBE_COPIES; copy++) begin : g_in_mask_copy
      (* keep *)
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          in_mask_q[copy] <= '0;
        end else if (capture_q[copy]) begin
          in_mask_q[copy] <= cred_ucm_in_match_next[0];
        end else if (restart_q) begin
          in_mask_q[copy] <= cred_all_in_match[1];
        end
      end
    end
  end else begin : g_in_mask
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
  end

  // ---------------------------------------------------------------------------
  // Iteration state
  // ---------------------------------------------------------------------------
  lx_uc_match_t [    MATCHINGS-1:0][  PORTS-1:0]              match_q;
  port_vec_t    [        PORTS-1:0]                           grant_onehot_q;
  class_vec_t   [STROBE_COPIES-1:0][  PORTS-1:0]              grant_class_q;
  port_vec_t    [STROBE_COPIES-1:0]                           in_matched_q;

  port_t        [    MATCHINGS-1:0][  PORTS-1:0][CLASSES-1:0] grant_pointer_q;
  port_t        [    MATCHINGS-1:0][  PORTS-1:0][CLASSES-1:0] accept_pointer_q;
  port_t        [        PORTS-1:0][CLASSES-1:0]              grant_pointer_active;
  port_t        [        PORTS-1:0][CLASSES-1:0]              accept_pointer_active;

  port_vec_t                                                  accept_pick_valid;
  port_t        [        PORTS-1:0]                           accept_pick_index;
  class_t       [        PORTS-1:0]                           accept_pick_class;
  port_vec_t    [        PORTS-1:0]                           accept_pick_onehot;
  port_vec_t                                                  accept_taken;
  port_vec_t    [    MATCHINGS-1:0]                           out_taken_q;

  voq_row_t     [        PORTS-1:0]                           request_allowed;
  port_vec_t    [STROBE_COPIES-1:0]                           in_free;
  port_vec_t                                                  out_free;

  // Free inputs, one copy per group of grant arbiters
  always_comb begin
    for (int copy = 0; copy < STROBE_COPIES; copy++) begin
      in_free[copy] = in_mask_q[copy] & ~in_matched_q[copy];
    end
  end

  // Taken outputs, loaded with the match. The merge reads them from these
  // flops, because the match is final only in the merge cycle at odd S.
  always_comb begin
    accept_taken = '0;
    for (int input_port = 0; input_port < PORTS; input_port++) begin
      accept_taken = accept_taken | accept_pick_onehot[input_port];
    end
  end

  for (genvar matching = 0; matching < MATCHINGS; matching++) begin : g_taken
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        out_taken_q[matching] <= '0;
      end else if (clear_enable_q) begin
        out_taken_q[matching] <= '0;
      end else if (accept_enable_q && (second_q == (matching == 1))) begin
        out_taken_q[matching] <= out_taken_q[matching] | accept_taken;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Requests of M(m,1)
  // ---------------------------------------------------------------------------
  // M(m,1) drops the VOQ that M(m,0) granted unless that VOQ holds two cells.
  // Each input keeps the output of a dropped VOQ one-hot and its class one-hot
  // once per group of outputs, so that the mask is one gate from flops of
  // small fanout. The second request is read at the M(m,0) accept instead of
  // in the M(m,1) grants, which is the same value because lx_voq holds it from
  // c1 to the slot end, and it keeps that input off the grant arbiters. The
  // accepts of M(m,0) gather by an OR, which is safe because an input accepts
  // at most once per matching.
  if (SPEEDUP_AVAILABLE) begin : g_second_request
    logic                                      subslot0_accept_q;
    port_vec_t  [        PORTS-1:0]            subslot0_drop_q;
    class_vec_t [STROBE_COPIES-1:0][PORTS-1:0] subslot0_class_q;
    class_vec_t [        PORTS-1:0]            accept_class_onehot;
    port_vec_t  [        PORTS-1:0]            grant_second;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        subslot0_accept_q <= 1'b0;
      end else begin
        subslot0_accept_q <= split && accept_next && !second_next;
      end
    end

    for (genvar input_port = 0; input_port < PORTS; input_port++) begin : g_input
      assign accept_class_onehot[input_port] =
          {CLASSES{accept_pick_valid[input_port]}} & (CLASSES'(1) << accept_pick_class[input_port]);

      // Second request of the VOQ that each output's grant stands for
      always_comb begin
        for (int output_port = 0; output_port < PORTS; output_port++) begin
          grant_second[input_port][output_port] =
              |(grant_class_q[input_port/STROBE_GROUP][output_port]
                & voq_ucm_request_second[input_port][output_port]);
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          subslot0_drop_q[input_port] <= '0;
        end else if (clear_enable_q) begin
          subslot0_drop_q[input_port] <= '0;
        end else if (subslot0_accept_q) begin
          subslot0_drop_q[input_port] <= subslot0_drop_q[input_port]
                                         | (accept_pick_onehot[input_port]
                                            & ~grant_second[input_port]);
        end
      end

      for (genvar copy = 0; copy < STROBE_COPIES; copy++) begin : g_class_copy
        (* keep *)
        always_ff @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            subslot0_class_q[copy][input_port] <= '0;
          end else if (clear_enable_q) begin
            subslot0_class_q[copy][input_port] <= '0;
          end else if (subslot0_accept_q) begin
            subslot0_class_q[copy][input_port] <= subslot0_class_q[copy][input_port]
                                                  | accept_class_onehot[input_port];
          end
        end
      end

      always_comb begin
        for (int output_port = 0; output_port < PORTS; output_port++) begin
          for (int cls = 0; cls < CLASSES; cls++) begin
            request_allowed[input_port][output_port][cls] =
                !(subslot0_drop_q[input_port][output_port]
                  && subslot0_class_q[output_port/STROBE_GROUP][input_port][cls]);
          end
        end
      end
    end

    if (PLANES > 1) begin : g_out_match
      always_comb begin
        if (second_q) begin
          out_free = cred_all_out_match[1] & ~out_taken_q[1];
        end else begin
          out_free = cred_all_out_match[0] & ~out_taken_q[0];
        end
      end
    end else begin : g_out_mask
      always_comb begin
        if (second_q) begin
          out_free = cred_all_out_mask_second & ~out_taken_q[1];
        end else begin
          out_free = cred_all_out_mask & ~out_taken_q[0];
        end
      end
    end
  end else begin : g_no_second_request
    if (PLANES > 1) begin : g_out_match
      assign out_free = cred_all_out_match[0] & ~out_taken_q[0];
    end else begin : g_out_mask
      assign out_free = cred_all_out_mask & ~out_taken_q[0];
    end

    for (genvar input_port = 0; input_port < PORTS; input_port++) begin : g_input
      assign request_allowed[input_port] = '1;
    end
  end

  // ---------------------------------------------------------------------------
  // Grant arbiters, one per output
  // ---------------------------------------------------------------------------
  // Grants are registered one-hot per output, and their class one-hot once
  // per group of accept arbiters, so that the accept rows read flops alone.
  port_vec_t [PORTS-1:0] grant_pick_onehot;
  class_t    [PORTS-1:0] grant_pick_class;
  /* verilator lint_off UNUSEDSIGNAL */
  port_vec_t             grant_pick_valid;
  port_t     [PORTS-1:0] grant_pick_index;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar output_port = 0; output_port < PORTS; output_port++) begin : g_grant
    port_vec_t [CLASSES-1:0] column_request;

    always_comb begin
      for (int cls = 0; cls < CLASSES; cls++) begin
        for (int input_port = 0; input_port < PORTS; input_port++) begin
          column_request[cls][input_port] = voq_ucm_request[input_port][output_port][cls]
                                            && in_free[output_port/STROBE_GROUP][input_port]
                                            && request_allowed[input_port][output_port][cls];
        end
      end
    end

    lx_ucm_arbiter u_arbiter (
        .request    (column_request),
        .pointer    (grant_pointer_active[output_port]),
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

    for (genvar copy = 0; copy < STROBE_COPIES; copy++) begin : g_class_copy
      (* keep *)
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          grant_class_q[copy][output_port] <= '0;
        end else if (grant_enable_q) begin
          grant_class_q[copy][output_port] <= CLASSES'(1) << grant_pick_class[output_port];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Accept arbiters, one per input
  // ---------------------------------------------------------------------------
  for (genvar input_port = 0; input_port < PORTS; input_port++) begin : g_accept
    port_vec_t               granted;
    port_vec_t [CLASSES-1:0] row_request;

    always_comb begin
      for (int output_port = 0; output_port < PORTS; output_port++) begin
        granted[output_port] = grant_onehot_q[output_port][input_port];
      end
      for (int cls = 0; cls < CLASSES; cls++) begin
        for (int output_port = 0; output_port < PORTS; output_port++) begin
          row_request[cls][output_port] =
              granted[output_port] && grant_class_q[input_port/STROBE_GROUP][output_port][cls];
        end
      end
    end

    lx_ucm_arbiter u_arbiter (
        .request    (row_request),
        .pointer    (accept_pointer_active[input_port]),
        .pick_valid (accept_pick_valid[input_port]),
        .pick_index (accept_pick_index[input_port]),
        .pick_onehot(accept_pick_onehot[input_port]),
        .pick_class (accept_pick_class[input_port])
    );

    // An input accepts at most once per matching, so its match gathers by an
    // OR and the pick's valid bit masks the record instead of enabling it.
    lx_uc_match_t accept_match;

    always_comb begin
      accept_match = '0;
      if (accept_pick_valid[input_port]) begin
        accept_match.valid = 1'b1;
        accept_match.port  = accept_pick_index[input_port];
        accept_match.cls   = accept_pick_class[input_port];
        accept_match.first = first_iteration_q;
      end
    end

    for (genvar matching = 0; matching < MATCHINGS; matching++) begin : g_match
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          match_q[matching][input_port] <= '0;
        end else if (clear_enable_q) begin
          match_q[matching][input_port] <= '0;
        end else if (accept_enable_q && (second_q == (matching == 1))) begin
          match_q[matching][input_port] <= match_q[matching][input_port] | accept_match;
        end
      end
    end
  end

  // The match valid bits are kept again once per group of grant arbiters, so
  // that each copy drives one group instead of every grant arbiter. They
  // follow the matching in progress, so M(m,1) starts with every input free.
  for (genvar copy = 0; copy < STROBE_COPIES; copy++) begin : g_matched_copy
    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        in_matched_q[copy] <= '0;
      end else if (clear_enable_q || restart_q) begin
        in_matched_q[copy] <= '0;
      end else if (accept_enable_q) begin
        in_matched_q[copy] <= in_matched_q[copy] | accept_pick_valid;
      end
    end
  end

  assign ucm_merge_match[0] = match_q[0];
  assign ucm_merge_taken[0] = out_taken_q[0];

  if (SPEEDUP_AVAILABLE) begin : g_second_match
    assign ucm_merge_match[1] = match_q[1];
    assign ucm_merge_taken[1] = out_taken_q[1];
  end else begin : g_no_second_match
    assign ucm_merge_match[1] = '0;
    assign ucm_merge_taken[1] = '0;
  end

  // ---------------------------------------------------------------------------
  // Pointer update from the final matching
  // ---------------------------------------------------------------------------
  function automatic port_t next_port(input port_t port);
    return (port == PORT_W'(PORTS - 1)) ? '0 : port + 1'b1;
  endfunction

  // Sub-slot 0 next values load the active copies at b(m). Only the speedup
  // build reads them.
  /* verilator lint_off UNUSEDSIGNAL */
  port_t [PORTS-1:0][CLASSES-1:0] grant_pointer_next;
  port_t [PORTS-1:0][CLASSES-1:0] accept_pointer_next;
  /* verilator lint_on UNUSEDSIGNAL */

  // Accept pointers of sub-slot k move with uc[k] of their own input
  for (genvar matching = 0; matching < MATCHINGS; matching++) begin : g_accept_set
    for (genvar input_port = 0; input_port < PORTS; input_port++) begin : g_accept_pointer
      lx_uc_match_t final_match;
      port_t        following;

      assign final_match = merge_all_in_grant[input_port].uc[matching];
      assign following   = next_port(final_match.port);

      for (genvar cls = 0; cls < CLASSES; cls++) begin : g_class
        logic update;

        assign update = pointer_enable[input_port/STROBE_GROUP] && final_match.valid
                        && final_match.first
                        && (final_match.cls == CLASS_W'(cls));

        if (matching == 0) begin : g_next
          assign accept_pointer_next[input_port][cls] =
              update ? following : accept_pointer_q[0][input_port][cls];
        end

        always_ff @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            accept_pointer_q[matching][input_port][cls] <= '0;
          end else if (update) begin
            accept_pointer_q[matching][input_port][cls] <= following;
          end
        end
      end
    end
  end

  // Grant pointers of sub-slot k move with the unicast source of output o in k
  for (genvar matching = 0; matching < MATCHINGS; matching++) begin : g_grant_set
    for (genvar output_port = 0; output_port < PORTS; output_port++) begin : g_grant_pointer
      lx_out_grant_t out_grant;
      logic          source_valid;
      logic          source_first;
      class_t        source_class;
      port_t         following;

      assign out_grant    = merge_all_out_grant[matching][output_port];
      assign source_valid = merge_all_in_grant[out_grant.source].uc[matching].valid;
      assign source_first = merge_all_in_grant[out_grant.source].uc[matching].first;
      assign source_class = merge_all_in_grant[out_grant.source].uc[matching].cls;
      assign following    = next_port(out_grant.source);

      for (genvar cls = 0; cls < CLASSES; cls++) begin : g_class
        logic update;

        assign update = pointer_enable[output_port/STROBE_GROUP] && out_grant.valid
                        && !out_grant.mc && source_valid && source_first
                        && (source_class == CLASS_W'(cls));

        if (matching == 0) begin : g_next
          assign grant_pointer_next[output_port][cls] =
              update ? following : grant_pointer_q[0][output_port][cls];
        end

        always_ff @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            grant_pointer_q[matching][output_port][cls] <= '0;
          end else if (update) begin
            grant_pointer_q[matching][output_port][cls] <= following;
          end
        end
      end
    end
  end

  if (SPEEDUP_AVAILABLE) begin : g_active_pointer
    // Active pointer copies
    // The arbiters read one copy, loaded with set 0 at b(m) and with set 1
    // when M(m,1) starts, to keep a set select off the arbiter paths.
    port_t [PORTS-1:0][CLASSES-1:0] grant_pointer_active_q;
    port_t [PORTS-1:0][CLASSES-1:0] accept_pointer_active_q;

    for (genvar port = 0; port < PORTS; port++) begin : g_active
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          grant_pointer_active_q[port]  <= '0;
          accept_pointer_active_q[port] <= '0;
        end else if (pointer_strobe_q[port/STROBE_GROUP]) begin
          grant_pointer_active_q[port]  <= grant_pointer_next[port];
          accept_pointer_active_q[port] <= accept_pointer_next[port];
        end else if (restart_q) begin
          grant_pointer_active_q[port]  <= grant_pointer_q[1][port];
          accept_pointer_active_q[port] <= accept_pointer_q[1][port];
        end
      end
    end

    assign grant_pointer_active  = grant_pointer_active_q;
    assign accept_pointer_active = accept_pointer_active_q;
  end else begin : g_one_pointer_set
    assign grant_pointer_active  = grant_pointer_q[0];
    assign accept_pointer_active = accept_pointer_q[0];
  end

endmodule
