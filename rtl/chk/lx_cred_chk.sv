// =============================================================================
// lx_cred_chk.sv : credit unit assertions
// =============================================================================

module lx_cred_chk
  import lx_pkg::*;
(
    input logic                                             clk,
    input logic                                             rst_n,
    input lx_timebase_t                                     slot_all_ahead,
    // One-plane builds check no turn
    /* verilator lint_off UNUSEDSIGNAL */
    input lx_turn_t                                         slot_all_turn_ahead,
    /* verilator lint_on UNUSEDSIGNAL */
    // Only some fields of the matching are checked.
    /* verilator lint_off UNUSEDSIGNAL */
    input lx_match_info_t                                   merge_all_info,
    /* verilator lint_on UNUSEDSIGNAL */
    // Only the valid bits and sources of the grants are checked.
    /* verilator lint_off UNUSEDSIGNAL */
    input lx_out_grant_t  [     SUBSLOTS-1:0][   PORTS-1:0] merge_all_out_grant,
    /* verilator lint_on UNUSEDSIGNAL */
    input port_vec_t                                        cred_all_in_mask,
    input port_vec_t                                        cred_ucm_in_mask_next,
    input port_vec_t                                        cred_all_out_mask,
    input port_vec_t                                        cred_all_out_mask_second,
    input port_vec_t      [     SUBSLOTS-1:0]               cred_all_in_match,
    input port_vec_t      [     SUBSLOTS-1:0]               cred_ucm_in_match_next,
    input port_vec_t      [     SUBSLOTS-1:0]               cred_all_out_match,
    input logic           [              1:0][   PORTS-1:0] cred_csr_event,
    input port_vec_t                                        granted,
    input port_vec_t                                        granted_twice,
    input logic           [        PORTS-1:0][CREDIT_W-1:0] credit_q,
    input slot_t                                            highest_q,
    // Only the enables and the mode of the configuration are checked.
    /* verilator lint_off UNUSEDSIGNAL */
    input lx_cfg_t                                          csr_all_cfg_ahead,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic           [STROBE_COPIES-1:0]               capture_q,
    input logic                                             window_enable,
    input logic                                             count_enable,
    input logic                                             balance_enable,
    input logic           [STROBE_COPIES-1:0]               enable_q,
    input logic           [STROBE_COPIES-1:0]               speedup_q,
    input port_vec_t                                        in_enable_q,
    input port_vec_t                                        out_enable_q
);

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

  logic      capture;
  port_vec_t grant_valid;
  port_vec_t grant_second_valid;

  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      grant_valid[port]        = merge_all_out_grant[0][port].valid;
      grant_second_valid[port] = merge_all_out_grant[1][port].valid;
    end
  end

  assign capture = timebase_q.running && timebase_q.start;

  // ---------------------------------------------------------------------------
  // Stage strobes
  // ---------------------------------------------------------------------------
  a_capture_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) capture_q == {STROBE_COPIES{capture}});

  a_window_strobe :
  assert property (@(posedge clk) disable iff (!rst_n)
                   window_enable == (timebase_q.running
                                     && (timebase_q.cycle == cycle_t'(1))));

  a_count_strobe :
  assert property (@(posedge clk) disable iff (!rst_n)
                   count_enable == (timebase_q.running
                                    && (timebase_q.cycle == cycle_t'(2))));

  a_balance_strobe :
  assert property (@(posedge clk) disable iff (!rst_n)
                   balance_enable == (timebase_q.running
                                      && (timebase_q.cycle == cycle_t'(3))));

  // ---------------------------------------------------------------------------
  // Configuration copies
  // ---------------------------------------------------------------------------
  a_enable_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
                   armed_q |-> (enable_q == {STROBE_COPIES{$past(
      csr_all_cfg_ahead.enable
  )}}));

  a_in_enable_copy :
  assert property (@(posedge clk) disable iff (!rst_n) armed_q |-> (in_enable_q == $past(
      csr_all_cfg_ahead.in_enable
  )));

  a_out_enable_copy :
  assert property (@(posedge clk) disable iff (!rst_n) armed_q |-> (out_enable_q == $past(
      csr_all_cfg_ahead.out_enable
  )));

  // Builds without the mode hold no copy
  a_speedup_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
                   armed_q |-> (speedup_q == {STROBE_COPIES{SPEEDUP_AVAILABLE && $past(
      csr_all_cfg_ahead.speedup
  )}}));

  a_copies_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !armed_q |-> (enable_q == {STROBE_COPIES{CFG_RESET.enable}})
                                && (speedup_q == {STROBE_COPIES{CFG_RESET.speedup}})
                                && (in_enable_q == CFG_RESET.in_enable)
                                && (out_enable_q == CFG_RESET.out_enable));

  // ---------------------------------------------------------------------------
  // Masks
  // ---------------------------------------------------------------------------
  a_masks_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !timebase_q.running
                   |-> ((cred_all_in_mask == '0) && (cred_all_out_mask == '0)
                        && (cred_all_out_mask_second == '0)));

  a_masks_stable :
  assert property (@(posedge clk) disable iff (!rst_n) !capture |=> ($stable(
      cred_all_in_mask
  ) && $stable(
      cred_all_out_mask
  ) && $stable(
      cred_all_out_mask_second
  )));

  // A second credit is also a first one
  a_mask_second_within_mask :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (cred_all_out_mask_second & ~cred_all_out_mask) == '0);

  // The mode is fixed while running, so the copy of this cycle is the one
  // that loaded the mask.
  a_mask_second_normal_mode :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(SPEEDUP_AVAILABLE && speedup_q[0]) |-> (cred_all_out_mask_second == '0));

  // lx_ucm loads its copies of the input mask from the same next value.
  a_in_mask_capture :
  assert property (@(posedge clk) disable iff (!rst_n) capture |=> (cred_all_in_mask == $past(
      cred_ucm_in_mask_next
  )));

  // The mask still shows M(m) in c0 of slot m + 1, when M(m) is applied.
  a_grant_eligible :
  assert property (@(posedge clk) disable iff (!rst_n)
                   capture |-> ((granted & ~cred_all_out_mask) == '0));

  // Each grant of matching k needs both ports eligible in k
  for (genvar matching = 0; matching < SUBSLOTS; matching++) begin : g_grant_match
    for (genvar port = 0; port < PORTS; port++) begin : g_port
      a_grant_match_eligible :
      assert property (@(posedge clk) disable iff (!rst_n)
                       capture && merge_all_info.valid && merge_all_info.owns_slot
                       && merge_all_out_grant[matching][port].valid
                       |-> cred_all_out_match[matching][port]
                           && (32'(merge_all_out_grant[matching][port].source) < PORTS)
                           && cred_all_in_match[matching][merge_all_out_grant[matching][port].source]);
    end
  end

  a_grant_is_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
                   capture && merge_all_info.valid && !merge_all_info.owns_slot
                   |-> ((grant_valid | grant_second_valid) == '0));

  a_grant_count :
  assert property (@(posedge clk) disable iff (!rst_n) (granted_twice & ~granted) == '0);

  // credit_q still holds the credit after M(m - 1) while M(m) is applied
  for (genvar port = 0; port < PORTS; port++) begin : g_credit
    a_grants_within_credit :
    assert property (@(posedge clk) disable iff (!rst_n)
                     capture |-> (32'(granted[port]) + 32'(granted_twice[port])
                                  <= 32'(credit_q[port])));
  end

  // Places of an output over the matchings of a slot, within its credit
  for (genvar port = 0; port < PORTS; port++) begin : g_places
    a_places_within_credit :
    assert property (@(posedge clk) disable iff (!rst_n)
                     32'(cred_all_out_match[0][port]) + 32'(cred_all_out_match[1][port])
                     <= 32'(credit_q[port]));
  end

  // ---------------------------------------------------------------------------
  // Masks per matching
  // ---------------------------------------------------------------------------
  a_match_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !timebase_q.running
                   |-> ((cred_all_in_match == '0) && (cred_all_out_match == '0)));

  a_match_stable :
  assert property (@(posedge clk) disable iff (!rst_n) !capture |=> ($stable(
      cred_all_in_match
  ) && $stable(
      cred_all_out_match
  )));

  a_match_capture :
  assert property (@(posedge clk) disable iff (!rst_n) capture |=> (cred_all_in_match == $past(
      cred_ucm_in_match_next
  )));

  a_match_normal_mode :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(SPEEDUP_AVAILABLE && speedup_q[0])
                   |-> (cred_all_in_match[1] == '0) && (cred_all_out_match[1] == '0));

  if (PLANES == 1) begin : g_one_plane
    // The matchings share today's masks
    a_match_one_plane :
    assert property (@(posedge clk) disable iff (!rst_n)
                     (cred_all_in_match[0] == cred_all_in_mask)
                     && (cred_all_in_match[1] == (speedup_q[0] ? cred_all_in_mask : '0))
                     && (cred_ucm_in_match_next[0] == cred_ucm_in_mask_next)
                     && (cred_ucm_in_match_next[1]
                         == (speedup_q[0] ? cred_ucm_in_mask_next : '0))
                     && (cred_all_out_match[0] == cred_all_out_mask)
                     && (cred_all_out_match[1] == cred_all_out_mask_second));

  end else begin : g_planes
    // Active configuration and turn of this cycle, of which only the planes
    // and lanes are checked
    /* verilator lint_off UNUSEDSIGNAL */
    lx_cfg_t                  cfg_q;
    /* verilator lint_on UNUSEDSIGNAL */
    lx_turn_t                 turn_q;
    port_vec_t [SUBSLOTS-1:0] tx_lane;
    port_vec_t [SUBSLOTS-1:0] rx_lane;
    port_vec_t [SUBSLOTS-1:0] tx_lane_q;
    port_vec_t [SUBSLOTS-1:0] rx_lane_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cfg_q  <= CFG_RESET;
        turn_q <= '0;
      end else begin
        cfg_q  <= csr_all_cfg_ahead;
        turn_q <= slot_all_turn_ahead;
      end
    end

    always_comb begin
      for (int matching = 0; matching < SUBSLOTS; matching++) begin
        tx_lane[matching] = turn_q.working[matching]
                          ? cfg_q.tx_lane_enable[turn_q.plane[matching]] : '0;
        rx_lane[matching] = turn_q.working[matching]
                          ? cfg_q.rx_lane_enable[turn_q.plane[matching]] : '0;
      end
    end

    // Lanes of the matching held with its masks
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tx_lane_q <= '0;
        rx_lane_q <= '0;
      end else if (capture) begin
        tx_lane_q <= tx_lane;
        rx_lane_q <= rx_lane;
      end
    end

    // Turn of the matching
    a_turn_shape :
    assert property (@(posedge clk) disable iff (!rst_n)
                     capture |-> (turn_q.working != 2'b10)
                                 && (!turn_q.working[1] || (SPEEDUP_AVAILABLE && speedup_q[0]))
                                 && (!turn_q.working[0] || cfg_q.plane_enable[turn_q.plane[0]])
                                 && (!turn_q.working[1] || cfg_q.plane_enable[turn_q.plane[1]])
                                 && (turn_q.working != 2'b11
                                     || (turn_q.plane[0] != turn_q.plane[1])));

    // No port of a matching on a lane that is down
    a_in_match_lane :
    assert property (@(posedge clk) disable iff (!rst_n)
                     ((cred_all_in_match[0] & ~tx_lane_q[0]) == '0)
                     && ((cred_all_in_match[1] & ~tx_lane_q[1]) == '0));

    a_in_match_next_lane :
    assert property (@(posedge clk) disable iff (!rst_n)
                     capture |-> ((cred_ucm_in_match_next[0] & ~tx_lane[0]) == '0)
                                 && ((cred_ucm_in_match_next[1] & ~tx_lane[1]) == '0));

    a_out_match_lane :
    assert property (@(posedge clk) disable iff (!rst_n)
                     ((cred_all_out_match[0] & ~rx_lane_q[0]) == '0)
                     && ((cred_all_out_match[1] & ~rx_lane_q[1]) == '0));

    // The aggregates read by lx_mcib, lx_mcsel and lx_merge
    a_aggregates :
    assert property (@(posedge clk) disable iff (!rst_n)
                     (cred_all_in_mask == (cred_all_in_match[0] | cred_all_in_match[1]))
                     && (cred_ucm_in_mask_next
                         == (cred_ucm_in_match_next[0] | cred_ucm_in_match_next[1]))
                     && (cred_all_out_mask == (cred_all_out_match[0] | cred_all_out_match[1]))
                     && (cred_all_out_mask_second
                         == (cred_all_out_match[0] & cred_all_out_match[1])));
  end

  // ---------------------------------------------------------------------------
  // Data slots
  // ---------------------------------------------------------------------------
  a_data_slot_rises :
  assert property (@(posedge clk) disable iff (!rst_n)
                   capture && merge_all_info.valid && merge_all_info.owns_slot
                   |-> ((merge_all_info.data_slot - highest_q) != '0)
                       && ((merge_all_info.data_slot - highest_q) < slot_t'(16'h8000)));

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------
  a_event_timing :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (cred_csr_event != '0) |-> (timebase_q.cycle == cycle_t'(1)));

  a_event_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (cred_csr_event[0] & cred_csr_event[1]) == '0);

endmodule

bind lx_cred lx_cred_chk u_lx_cred_chk (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .slot_all_ahead          (slot_all_ahead),
    .slot_all_turn_ahead     (slot_all_turn_ahead),
    .merge_all_info          (merge_all_info),
    .merge_all_out_grant     (merge_all_out_grant),
    .cred_all_in_mask        (cred_all_in_mask),
    .cred_ucm_in_mask_next   (cred_ucm_in_mask_next),
    .cred_all_out_mask       (cred_all_out_mask),
    .cred_all_out_mask_second(cred_all_out_mask_second),
    .cred_all_in_match       (cred_all_in_match),
    .cred_ucm_in_match_next  (cred_ucm_in_match_next),
    .cred_all_out_match      (cred_all_out_match),
    .cred_csr_event          (cred_csr_event),
    .granted                 (granted),
    .granted_twice           (granted_twice),
    .credit_q                (credit_q),
    .highest_q               (highest_q),
    .csr_all_cfg_ahead       (csr_all_cfg_ahead),
    .capture_q               (capture_q),
    .window_enable           (window_enable),
    .count_enable            (count_enable),
    .balance_enable          (balance_enable),
    .enable_q                (enable_q),
    .speedup_q               (speedup_q),
    .in_enable_q             (in_enable_q),
    .out_enable_q            (out_enable_q)
);
