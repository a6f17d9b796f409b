// =============================================================================
// lx_cred.sv : egress credits and eligibility masks
// =============================================================================

module lx_cred
  import lx_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  lx_timebase_t                             slot_all_ahead,
    // One-plane builds read no turn, and the plane enables come in through
    // its working bits.
    /* verilator lint_off UNUSEDSIGNAL */
    input  lx_turn_t                                 slot_all_turn_ahead,
    /* verilator lint_on UNUSEDSIGNAL */
    // Only the enables, the lanes and the mode of the configuration are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input  lx_cfg_t                                  csr_all_cfg_ahead,
    /* verilator lint_on UNUSEDSIGNAL */
    input  lx_update_t     [   PORTS-1:0]            crx_all_update,
    input  port_vec_t                                crx_all_live,
    // Only the validity and the data slot ownership of the matching are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input  lx_match_info_t                           merge_all_info,
    /* verilator lint_on UNUSEDSIGNAL */
    // Only the valid bits of the grants are read, and builds without the
    // speedup mode ignore sub-slot 1.
    /* verilator lint_off UNUSEDSIGNAL */
    input  lx_out_grant_t  [SUBSLOTS-1:0][PORTS-1:0] merge_all_out_grant,
    /* verilator lint_on UNUSEDSIGNAL */
    output port_vec_t                                cred_all_in_mask,
    output port_vec_t                                cred_ucm_in_mask_next,
    output port_vec_t                                cred_all_out_mask,
    output port_vec_t                                cred_all_out_mask_second,
    output port_vec_t      [SUBSLOTS-1:0]            cred_all_in_match,
    output port_vec_t      [SUBSLOTS-1:0]            cred_ucm_in_match_next,
    output port_vec_t      [SUBSLOTS-1:0]            cred_all_out_match,
    output logic           [         1:0][PORTS-1:0] cred_csr_event
);

  // ---------------------------------------------------------------------------
  // Constants and types
  // ---------------------------------------------------------------------------
  localparam int unsigned WINDOW = HISTORY_SLOTS;
  localparam int unsigned INDEX_W = $clog2(WINDOW);

  // The c1 window holds at most WINDOW - 1 data slots of up to two grants each.
  // Builds without the mode count one grant per data slot in the same width.
  localparam int unsigned GRANTS_MAX = (WINDOW - 1) * SUBSLOTS;
  localparam int unsigned GRANTS_W = $clog2(GRANTS_MAX + 1);

  localparam int unsigned BALANCE_W = CREDIT_W + 1;
  localparam int unsigned EVENT_CREDIT_DROP = 0;
  localparam int unsigned EVENT_CREDIT_CLIP = 1;

  typedef logic [WINDOW-1:0] window_t;
  typedef logic signed [BALANCE_W-1:0] balance_t;
  typedef logic [CREDIT_W-1:0] credit_t;

  // ---------------------------------------------------------------------------
  // Stage strobes
  // ---------------------------------------------------------------------------
  // The capture strobe loads about 45 flops per port, so each group of
  // STROBE_GROUP ports has its own copy.
  logic      [STROBE_COPIES-1:0] capture_q;
  port_vec_t                     capture_enable;
  logic                          window_enable;
  logic                          count_enable;
  logic                          balance_enable;

  lx_stage_strobe #(
      .COPIES(STROBE_COPIES),
      .CYCLE (0)
  ) u_capture (
      .clk           (clk),
      .rst_n         (rst_n),
      .slot_all_ahead(slot_all_ahead),
      .stage_q       (capture_q)
  );

  lx_stage_strobe #(
      .COPIES(1),
      .CYCLE (1)
  ) u_window (
      .clk           (clk),
      .rst_n         (rst_n),
      .slot_all_ahead(slot_all_ahead),
      .stage_q       (window_enable)
  );

  lx_stage_strobe #(
      .COPIES(1),
      .CYCLE (2)
  ) u_count (
      .clk           (clk),
      .rst_n         (rst_n),
      .slot_all_ahead(slot_all_ahead),
      .stage_q       (count_enable)
  );

  lx_stage_strobe #(
      .COPIES(1),
      .CYCLE (3)
  ) u_balance (
      .clk           (clk),
      .rst_n         (rst_n),
      .slot_all_ahead(slot_all_ahead),
      .stage_q       (balance_enable)
  );

  // ---------------------------------------------------------------------------
  // Configuration copies
  // ---------------------------------------------------------------------------
  // The global enable and the mode reach every port, so they are copied per
  // group as well.
  logic      [STROBE_COPIES-1:0] enable_q;
  logic      [STROBE_COPIES-1:0] speedup_q;
  port_vec_t                     in_enable_q;
  port_vec_t                     out_enable_q;
  port_vec_t                     port_enable;
  port_vec_t                     port_speedup;

  for (genvar copy = 0; copy < STROBE_COPIES; copy++) begin : g_enable_copy
    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        enable_q[copy] <= CFG_RESET.enable;
      end else begin
        enable_q[copy] <= csr_all_cfg_ahead.enable;
      end
    end
  end

  if (SPEEDUP_AVAILABLE) begin : g_speedup
    for (genvar copy = 0; copy < STROBE_COPIES; copy++) begin : g_speedup_copy
      (* keep *)
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          speedup_q[copy] <= CFG_RESET.speedup;
        end else begin
          speedup_q[copy] <= csr_all_cfg_ahead.speedup;
        end
      end
    end
  end else begin : g_normal
    assign speedup_q = '0;
  end

  (* keep *)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_enable_q  <= CFG_RESET.in_enable;
      out_enable_q <= CFG_RESET.out_enable;
    end else begin
      in_enable_q  <= csr_all_cfg_ahead.in_enable;
      out_enable_q <= csr_all_cfg_ahead.out_enable;
    end
  end

  // Copies of each port
  for (genvar port = 0; port < PORTS; port++) begin : g_port_copy
    assign capture_enable[port] = capture_q[port/STROBE_GROUP];
    assign port_enable[port]    = enable_q[port/STROBE_GROUP];
    assign port_speedup[port]   = speedup_q[port/STROBE_GROUP];
  end

  // ---------------------------------------------------------------------------
  // Data slot ownership of the final matching
  // ---------------------------------------------------------------------------
  // The final matching seen in c0 of slot m + 1 is M(m). Data slots skipped
  // between two owned ones are cleared so that stale grants from sixteen data
  // slots back are never counted.
  logic    owns;
  slot_t   highest_q;
  slot_t   highest_next;
  slot_t   gap;
  window_t clear_mask;
  window_t owned_onehot;

  assign owns         = merge_all_info.valid && merge_all_info.owns_slot;
  assign highest_next = owns ? merge_all_info.data_slot : highest_q;
  assign gap          = merge_all_info.data_slot - highest_q;

  always_comb begin
    for (int index = 0; index < WINDOW; index++) begin
      logic [INDEX_W-1:0] offset;
      offset = INDEX_W'(index) - highest_q[INDEX_W-1:0];
      clear_mask[index]   = owns
                          && ((gap >= slot_t'(WINDOW))
                              || ((offset != '0) && (slot_t'(offset) <= gap)));
      owned_onehot[index] = (merge_all_info.data_slot[INDEX_W-1:0] == INDEX_W'(index));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      highest_q <= '0;
    end else if (capture_q[0]) begin
      highest_q <= highest_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Report capture
  // ---------------------------------------------------------------------------
  port_vec_t             report_valid_q;
  credit_t   [PORTS-1:0] report_free_q;
  tag_t      [PORTS-1:0] report_tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report_valid_q <= '0;
      report_free_q  <= '0;
      report_tag_q   <= '0;
    end else begin
      for (int port = 0; port < PORTS; port++) begin
        if (capture_enable[port]) begin
          report_valid_q[port] <= crx_all_update[port].valid;
          report_free_q[port]  <= crx_all_update[port].credit.free;
          report_tag_q[port]   <= crx_all_update[port].credit.tag;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Per output history and credit
  // ---------------------------------------------------------------------------
  // An output takes up to one grant per sub-slot, so the history keeps the
  // grant count of each data slot as two bits, one set by a first grant and
  // one by a second.
  port_vec_t             granted;
  port_vec_t             granted_twice;
  credit_t   [PORTS-1:0] credit_q;
  port_vec_t             drop_event_d;
  port_vec_t             clip_event_d;
  port_vec_t             credit_positive;
  port_vec_t             credit_over_one;
  port_vec_t             drop_event_q;
  port_vec_t             clip_event_q;

  for (genvar output_port = 0; output_port < PORTS; output_port++) begin : g_output
    window_t                 history_q;
    window_t                 history_twice_q;
    window_t                 window_q;
    window_t                 window_twice_q;
    logic     [GRANTS_W-1:0] grants_q;
    balance_t                balance_q;
    balance_t                balance_less_q;
    balance_t                balance_less_two_q;
    logic                    second_valid;
    tag_t                    distance_before;
    tag_t                    distance_after;
    window_t                 window_d;
    logic     [GRANTS_W-1:0] grants_d;
    logic                    report_used;
    balance_t                balance_after;
    credit_t                 credit_d;

    assign second_valid = SPEEDUP_AVAILABLE && merge_all_out_grant[1][output_port].valid;
    assign granted[output_port] = owns && (merge_all_out_grant[0][output_port].valid
                                           || second_valid);
    assign granted_twice[output_port] = owns && merge_all_out_grant[0][output_port].valid
                                      && second_valid;

    // History update with M(m)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        history_q       <= '0;
        history_twice_q <= '0;
      end else if (capture_enable[output_port]) begin
        history_q <= (history_q & ~clear_mask) | (granted[output_port] ? owned_onehot : '0);
        history_twice_q <= (history_twice_q & ~clear_mask)
                         | (granted_twice[output_port] ? owned_onehot : '0);
      end
    end

    // c1 window of data slots after the tag
    // The window ends at the highest data slot owned so far, so it is taken
    // before M(m + 1) is known and only the grants of M(m + 1) are added later.
    assign distance_before = highest_q[TAG_W-1:0] - report_tag_q[output_port];

    always_comb begin
      for (int index = 0; index < WINDOW; index++) begin
        logic [INDEX_W-1:0] age;
        age             = highest_q[INDEX_W-1:0] - INDEX_W'(index);
        window_d[index] = (distance_before < tag_t'(WINDOW)) && (tag_t'(age) < distance_before);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        window_q       <= '0;
        window_twice_q <= '0;
      end else if (window_enable) begin
        window_q       <= window_d & history_q;
        window_twice_q <= window_d & history_twice_q;
      end
    end

    // c2 grants in the window
    always_comb begin
      grants_d = '0;
      for (int index = 0; index < WINDOW; index++) begin
        grants_d = grants_d + GRANTS_W'(window_q[index]) + GRANTS_W'(window_twice_q[index]);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        grants_q <= '0;
      end else if (count_enable) begin
        grants_q <= grants_d;
      end
    end

    // c3 balance less none, one or two grants of the next matching
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        balance_q          <= '0;
        balance_less_q     <= '0;
        balance_less_two_q <= '0;
      end else if (balance_enable) begin
        balance_q <= balance_t'({1'b0, report_free_q[output_port]}) - balance_t'(grants_q);
        balance_less_q <= balance_t'({1'b0, report_free_q[output_port]}) - balance_t'(grants_q)
                        - balance_t'(1);
        balance_less_two_q <= balance_t'({1'b0, report_free_q[output_port]})
                            - balance_t'(grants_q) - balance_t'(2);
      end
    end

    // c0 credit after the final matching
    assign distance_after = highest_next[TAG_W-1:0] - report_tag_q[output_port];
    assign report_used = report_valid_q[output_port] && (distance_after < tag_t'(WINDOW));

    always_comb begin
      balance_after = balance_q;
      if (distance_after != '0) begin
        if (granted_twice[output_port]) begin
          balance_after = balance_less_two_q;
        end else if (granted[output_port]) begin
          balance_after = balance_less_q;
        end
      end
    end

    always_comb begin
      clip_event_d[output_port] = 1'b0;
      if (report_used) begin
        if (balance_after < 0) begin
          credit_d                  = '0;
          clip_event_d[output_port] = 1'b1;
        end else begin
          credit_d = balance_after[CREDIT_W-1:0];
        end
      end else begin
        credit_d = credit_q[output_port] - CREDIT_W'(granted[output_port])
                 - CREDIT_W'(granted_twice[output_port]);
      end
    end

    assign drop_event_d[output_port]    = report_valid_q[output_port] && !report_used;
    assign credit_positive[output_port] = (credit_d != '0);
    assign credit_over_one[output_port] = (credit_d[CREDIT_W-1:1] != '0);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        credit_q[output_port] <= '0;
      end else if (capture_enable[output_port]) begin
        credit_q[output_port] <= credit_d;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Masks for the next matching
  // ---------------------------------------------------------------------------
  port_vec_t in_mask_d;
  port_vec_t in_mask_q;
  port_vec_t out_mask_q;
  port_vec_t out_mask_second_q;

  assign in_mask_d = port_enable & in_enable_q & crx_all_live;

  if (PLANES == 1) begin : g_one_plane
    // Sub-slot 1 needs a second credit after M(m - 1)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        in_mask_q         <= '0;
        out_mask_q        <= '0;
        out_mask_second_q <= '0;
      end else begin
        for (int port = 0; port < PORTS; port++) begin
          if (capture_enable[port]) begin
            in_mask_q[port] <= in_mask_d[port];
            out_mask_q[port] <= port_enable[port] && out_enable_q[port] && crx_all_live[port]
                             && credit_positive[port];
            out_mask_second_q[port] <= port_speedup[port] && port_enable[port]
                                     && out_enable_q[port] && crx_all_live[port]
                                     && credit_over_one[port];
          end
        end
      end
    end

    assign cred_all_in_mask         = in_mask_q;
    assign cred_all_out_mask        = out_mask_q;
    assign cred_all_out_mask_second = out_mask_second_q;
    assign cred_ucm_in_mask_next    = in_mask_d;

    // Both sub-slots share the input mask
    assign cred_all_in_match        = {port_speedup & in_mask_q, in_mask_q};
    assign cred_ucm_in_match_next   = {port_speedup & in_mask_d, in_mask_d};
    assign cred_all_out_match       = {out_mask_second_q, out_mask_q};

  end else begin : g_planes
    port_vec_t [SUBSLOTS-1:0] tx_lane_q;
    port_vec_t [SUBSLOTS-1:0] rx_lane_q;
    port_vec_t [SUBSLOTS-1:0] matching_on;
    port_vec_t                out_base;
    port_vec_t [SUBSLOTS-1:0] out_lane;
    port_vec_t [SUBSLOTS-1:0] in_match_d;
    port_vec_t [SUBSLOTS-1:0] out_match_d;
    port_vec_t [SUBSLOTS-1:0] in_match_q;
    port_vec_t [SUBSLOTS-1:0] out_match_q;

    // Lanes of the planes of the turn
    // The plane select runs one cycle ahead on the next turn and the next
    // configuration, so the masks below stay an AND of flops and the input
    // mask still leaves the unit early for the copies in lx_ucm.
    for (genvar matching = 0; matching < SUBSLOTS; matching++) begin : g_lane
      if (matching < MATCHINGS) begin : g_built
        logic   working_ahead;
        plane_t plane_ahead;

        assign working_ahead = slot_all_turn_ahead.working[matching];
        assign plane_ahead   = slot_all_turn_ahead.plane[matching];

        always_ff @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            tx_lane_q[matching] <= '0;
            rx_lane_q[matching] <= '0;
          end else begin
            tx_lane_q[matching] <= working_ahead ? csr_all_cfg_ahead.tx_lane_enable[plane_ahead] : '0;
            rx_lane_q[matching] <= working_ahead ? csr_all_cfg_ahead.rx_lane_enable[plane_ahead] : '0;
          end
        end
      end else begin : g_absent
        assign tx_lane_q[matching] = '0;
        assign rx_lane_q[matching] = '0;
      end
    end

    // Eligibility per matching
    // Matching 1 runs in speedup mode only. An output takes a place in it
    // only with a credit beyond the place that it holds in matching 0.
    assign matching_on = {port_speedup, {PORTS{1'b1}}};
    assign out_base    = port_enable & out_enable_q & crx_all_live;

    for (genvar matching = 0; matching < SUBSLOTS; matching++) begin : g_match
      assign in_match_d[matching] = in_mask_d & tx_lane_q[matching] & matching_on[matching];
      assign out_lane[matching]   = out_base & rx_lane_q[matching] & matching_on[matching];
    end

    assign out_match_d[0] = out_lane[0] & credit_positive;
    assign out_match_d[1] = out_lane[1] & ((out_lane[0] & credit_over_one)
                                           | (~out_lane[0] & credit_positive));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        in_match_q        <= '0;
        out_match_q       <= '0;
        in_mask_q         <= '0;
        out_mask_q        <= '0;
        out_mask_second_q <= '0;
      end else begin
        for (int port = 0; port < PORTS; port++) begin
          if (capture_enable[port]) begin
            for (int matching = 0; matching < SUBSLOTS; matching++) begin
              in_match_q[matching][port]  <= in_match_d[matching][port];
              out_match_q[matching][port] <= out_match_d[matching][port];
            end
            in_mask_q[port]         <= in_match_d[0][port] || in_match_d[1][port];
            out_mask_q[port]        <= out_match_d[0][port] || out_match_d[1][port];
            out_mask_second_q[port] <= out_match_d[0][port] && out_match_d[1][port];
          end
        end
      end
    end

    assign cred_all_in_mask         = in_mask_q;
    assign cred_all_out_mask        = out_mask_q;
    assign cred_all_out_mask_second = out_mask_second_q;
    assign cred_ucm_in_mask_next    = in_match_d[0] | in_match_d[1];

    assign cred_all_in_match        = in_match_q;
    assign cred_ucm_in_match_next   = in_match_d;
    assign cred_all_out_match       = out_match_q;
  end

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_event_q <= '0;
      clip_event_q <= '0;
    end else begin
      drop_event_q <= capture_enable & drop_event_d;
      clip_event_q <= capture_enable & clip_event_d;
    end
  end

  assign cred_csr_event[EVENT_CREDIT_DROP] = drop_event_q;
  assign cred_csr_event[EVENT_CREDIT_CLIP] = clip_event_q;

endmodule
