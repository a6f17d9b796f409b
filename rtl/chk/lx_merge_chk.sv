// =============================================================================
// lx_merge_chk.sv : final matching assertions
// =============================================================================

module lx_merge_chk
  import lx_pkg::*;
(
    input logic                                          clk,
    input logic                                          rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    input lx_timebase_t                                  slot_all_timebase,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic           [      DELAY_W-1:0]            slot_all_delay,
    input lx_uc_match_t   [     SUBSLOTS-1:0][PORTS-1:0] ucm_merge_match,
    input port_vec_t      [     SUBSLOTS-1:0][PORTS-1:0] mcsel_merge_grant,
    input port_vec_t                                     cred_all_in_mask,
    input port_vec_t                                     cred_all_out_mask,
    // The second-matching aggregate is read only without planes, the masks per
    // matching and the turn only with them
    /* verilator lint_off UNUSEDSIGNAL */
    input port_vec_t                                     cred_all_out_mask_second,
    input port_vec_t      [     SUBSLOTS-1:0]            cred_all_in_match,
    input port_vec_t      [     SUBSLOTS-1:0]            cred_all_out_match,
    input lx_turn_t                                      turn,
    /* verilator lint_on UNUSEDSIGNAL */
    input port_vec_t      [     SUBSLOTS-1:0]            in_eligible,
    input port_vec_t      [     SUBSLOTS-1:0]            out_eligible,
    input port_vec_t                                     plane_pairs,
    input port_vec_t                                     speedup_port,
    input logic                                          ratio_step,
    input logic                                          owns_slot,
    input logic                                          mc_first,
    input logic           [STROBE_COPIES-1:0]            mc_first_copy_q,
    input logic                                          speedup,
    input lx_match_info_t                                merge_all_info,
    input lx_in_grant_t   [        PORTS-1:0]            merge_all_in_grant,
    input lx_out_grant_t  [     SUBSLOTS-1:0][PORTS-1:0] merge_all_out_grant,
    input port_vec_t      [     SUBSLOTS-1:0]            merge_all_idle,
    // Only MC_SLOTS and SPEEDUP are compared
    /* verilator lint_off UNUSEDSIGNAL */
    input lx_cfg_t                                       csr_all_cfg_ahead,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                          ratio_enable_q,
    input logic                                          plan_enable_q,
    input logic           [STROBE_COPIES-1:0]            merge_strobe_q,
    input logic           [   MC_SLOTS_W-1:0]            mc_slots_q,
    input logic                                          reserve,
    input slot_t                                         merge_csr_reserved
);

  localparam int unsigned PLAN_CYCLE = 1;

  logic merge_cycle;

  assign merge_cycle = slot_all_timebase.running
                       && (slot_all_timebase.cycle == CYCLE_W'(MERGE_CYCLE));

  // The first cycle after reset shows the reset state, not the ahead view
  logic armed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q <= 1'b0;
    end else begin
      armed_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Views of the final matching
  // ---------------------------------------------------------------------------
  port_vec_t [SUBSLOTS-1:0] in_granted;
  port_vec_t [SUBSLOTS-1:0] out_granted;
  logic                     any_grant;
  logic                     output_twice;
  logic                     input_both;
  logic                     views_differ;
  logic                     subslot_wrong;
  logic                     union_wrong;
  logic                     copy_twice;
  logic                     idle_wrong;

  lx_merge_view u_view (
      .speedup            (speedup),
      .merge_all_in_grant (merge_all_in_grant),
      .merge_all_out_grant(merge_all_out_grant),
      .merge_all_idle     (merge_all_idle),
      .in_granted         (in_granted),
      .out_granted        (out_granted),
      .any_grant          (any_grant),
      .output_twice       (output_twice),
      .input_both         (input_both),
      .views_differ       (views_differ),
      .subslot_wrong      (subslot_wrong),
      .union_wrong        (union_wrong),
      .copy_twice         (copy_twice),
      .idle_wrong         (idle_wrong)
  );

  // ---------------------------------------------------------------------------
  // Conflicts and consistency, per sub-slot
  // ---------------------------------------------------------------------------
  a_output_once :
  assert property (@(posedge clk) disable iff (!rst_n) !output_twice);

  a_input_one_kind :
  assert property (@(posedge clk) disable iff (!rst_n) !input_both);

  a_views_agree :
  assert property (@(posedge clk) disable iff (!rst_n) !views_differ);

  a_mc_subslot :
  assert property (@(posedge clk) disable iff (!rst_n) !subslot_wrong);

  a_mc_served_union :
  assert property (@(posedge clk) disable iff (!rst_n) !union_wrong);

  a_mc_copy_once :
  assert property (@(posedge clk) disable iff (!rst_n) !copy_twice);

  a_idle_vector :
  assert property (@(posedge clk) disable iff (!rst_n) !idle_wrong);

  a_normal_one_subslot :
  assert property (@(posedge clk) disable iff (!rst_n)
      !speedup |-> (out_granted[1] == '0) && (in_granted[1] == '0));

  // ---------------------------------------------------------------------------
  // Eligibility per matching
  // ---------------------------------------------------------------------------
  // With planes each matching takes its own lane and credit masks, gated by
  // the working bit of its plane, which the merge also keeps in the info.
  port_vec_t [SUBSLOTS-1:0] in_ok;
  port_vec_t [SUBSLOTS-1:0] out_ok;
  slot_t                    turn_mask;

  if (PLANES > 1) begin : g_plane_masks
    always_comb begin
      for (int matching = 0; matching < SUBSLOTS; matching++) begin
        in_ok[matching]  = cred_all_in_match[matching]
                           & {PORTS{turn.working[matching] && ((matching == 0) || speedup)}};
        out_ok[matching] = cred_all_out_match[matching]
                           & {PORTS{turn.working[matching] && ((matching == 0) || speedup)}};
      end
    end

    assign turn_mask = slot_t'((1 << turn_shift(speedup)) - 1);

    a_plane_masks :
    assert property (@(posedge clk) disable iff (!rst_n)
        merge_cycle |-> (in_eligible == in_ok) && (out_eligible == out_ok));

    a_plane_pairs :
    assert property (@(posedge clk) disable iff (!rst_n) plane_pairs == {PORTS{speedup}});

    a_turn_info :
    assert property (@(posedge clk) disable iff (!rst_n)
        merge_cycle |=> merge_all_info.turn == $past(
        turn
    ));

    for (genvar matching = 0; matching < SUBSLOTS; matching++) begin : g_matching
      a_plane_working :
      assert property (@(posedge clk) disable iff (!rst_n)
          merge_all_info.valid && !merge_all_info.turn.working[matching]
          |-> (out_granted[matching] == '0) && (in_granted[matching] == '0));

      a_inputs_lane :
      assert property (@(posedge clk) disable iff (!rst_n)
          merge_cycle |=> (in_granted[matching] & ~$past(
          in_ok[matching]
      )) == '0);

      a_outputs_lane :
      assert property (@(posedge clk) disable iff (!rst_n)
          merge_cycle |=> (out_granted[matching] & ~$past(
          out_ok[matching]
      )) == '0);
    end

    // One slot ratio decision per turn, taken at its first matching
    a_ratio_turn :
    assert property (@(posedge clk) disable iff (!rst_n)
        ratio_step == (ratio_enable_q && ((slot_all_timebase.slot & turn_mask) == '0)));
  end else begin : g_port_masks
    assign in_ok[0]  = cred_all_in_mask;
    assign in_ok[1]  = cred_all_in_mask;
    assign out_ok[0] = cred_all_out_mask;
    assign out_ok[1] = speedup ? cred_all_out_mask_second : '0;
    assign turn_mask = '0;

    a_port_masks :
    assert property (@(posedge clk) disable iff (!rst_n)
        merge_cycle |-> (in_eligible == in_ok) && (out_eligible == out_ok));

    a_port_pairs :
    assert property (@(posedge clk) disable iff (!rst_n) plane_pairs == '0);

    a_ratio_slot :
    assert property (@(posedge clk) disable iff (!rst_n) ratio_step == ratio_enable_q);
  end

  // ---------------------------------------------------------------------------
  // Reference merge
  // ---------------------------------------------------------------------------
  lx_in_grant_t  [   PORTS-1:0]            in_grant_expected;
  lx_out_grant_t [SUBSLOTS-1:0][PORTS-1:0] out_grant_expected;
  port_vec_t     [SUBSLOTS-1:0]            idle_expected;

  lx_merge_ref u_reference (
      .owns_slot         (owns_slot),
      .mc_first          (mc_first),
      .speedup           (speedup),
      .place_always      ((PLANES > 1) && speedup),
      .ucm_merge_match   (ucm_merge_match),
      .mcsel_merge_grant (mcsel_merge_grant),
      .in_ok             (in_ok),
      .out_ok            (out_ok),
      .in_grant_expected (in_grant_expected),
      .out_grant_expected(out_grant_expected),
      .idle_expected     (idle_expected)
  );

  a_reference_merge :
  assert property (@(posedge clk) disable iff (!rst_n) merge_cycle |=> merge_all_in_grant == $past(
      in_grant_expected
  ));

  a_reference_out_grant :
  assert property (@(posedge clk) disable iff (!rst_n) merge_cycle |=> merge_all_out_grant == $past(
      out_grant_expected
  ) && merge_all_idle == $past(
      idle_expected
  ));

  // ---------------------------------------------------------------------------
  // Eligibility, seen against the masks of the merge cycle
  // ---------------------------------------------------------------------------
  // With planes the aggregates are the OR over the matchings, and matching 1
  // is checked against its own mask above.
  port_vec_t in_granted_any;

  assign in_granted_any = in_granted[0] | in_granted[1];

  a_inputs_eligible :
  assert property (@(posedge clk) disable iff (!rst_n) merge_cycle |=> (in_granted_any & ~$past(
      cred_all_in_mask
  )) == '0);

  a_outputs_eligible :
  assert property (@(posedge clk) disable iff (!rst_n) merge_cycle |=> (out_granted[0] & ~$past(
      cred_all_out_mask
  )) == '0);

  if (PLANES == 1) begin : g_subslot_second
    port_vec_t out_eligible_second;

    assign out_eligible_second = speedup ? cred_all_out_mask_second : '0;

    a_outputs_eligible_second :
    assert property (@(posedge clk) disable iff (!rst_n) merge_cycle |=> (out_granted[1] & ~$past(
        out_eligible_second
    )) == '0);
  end

  // ---------------------------------------------------------------------------
  // Empty matchings and timing
  // ---------------------------------------------------------------------------
  a_no_grant_stopped :
  assert property (@(posedge clk) disable iff (!rst_n) !merge_all_info.valid |-> !any_grant);

  a_valid_while_running :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_all_info.valid |-> slot_all_timebase.running);

  a_empty_grants_nothing :
  assert property (@(posedge clk) disable iff (!rst_n) !merge_all_info.owns_slot |-> !any_grant);

  a_valid_stays :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_all_info.valid |=> merge_all_info.valid);

  a_data_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_all_info.valid |-> merge_all_info.data_slot - merge_all_info.slot
                               inside {[SLOT_W'(1 + DELAY_MIN) : SLOT_W'(1 + DELAY_MAX)]});

  a_merge_edge_only :
  assert property (@(posedge clk) disable iff (!rst_n) !merge_cycle |=> $stable(
      merge_all_info
  ) && $stable(
      merge_all_in_grant
  ) && $stable(
      merge_all_out_grant
  ) && $stable(
      merge_all_idle
  ));

  a_delay_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_cycle |-> slot_all_delay >= DELAY_W'(DELAY_MIN));

  // ---------------------------------------------------------------------------
  // Data slot ownership
  // ---------------------------------------------------------------------------
  // The highest data slot owned or reserved so far is kept here from the
  // final matching, one cycle after each merge. Every data slot is taken at
  // most once, and a reserved data slot is never owned.
  logic  merge_seen_q;
  logic  taken_any_q;
  slot_t taken_q;
  slot_t meant_distance;
  slot_t reserved_distance;
  logic  meant_above;
  logic  reserved_above;

  assign meant_distance = merge_all_info.data_slot - taken_q;
  assign reserved_distance = merge_csr_reserved - taken_q;
  assign meant_above = !taken_any_q || ((meant_distance != '0) && !meant_distance[SLOT_W-1]);
  assign reserved_above    = !taken_any_q
                             || ((reserved_distance != '0) && !reserved_distance[SLOT_W-1]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merge_seen_q <= 1'b0;
      taken_any_q  <= 1'b0;
      taken_q      <= '0;
    end else begin
      merge_seen_q <= merge_cycle;
      if (merge_seen_q && (merge_all_info.owns_slot || reserve)) begin
        taken_any_q <= 1'b1;
        taken_q     <= reserve ? merge_csr_reserved : merge_all_info.data_slot;
      end
    end
  end

  a_owned_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_seen_q && merge_all_info.owns_slot |-> meant_above);

  a_empty_only_when_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_seen_q && !merge_all_info.owns_slot && !reserve |-> !meant_above);

  a_reserve_owns_nothing :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_seen_q && reserve |-> !merge_all_info.owns_slot);

  // x0 is the data slot that the matching is meant for, or the first one above
  // every data slot taken before it. With planes the last of the T reserved
  // data slots x0 to x0 + T - 1 is reported.
  a_reserved_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_seen_q && reserve |->
      reserved_above && (merge_csr_reserved == turn_mask + (meant_above ? merge_all_info.data_slot
                                                            : taken_q + SLOT_W'(1))));

  // ---------------------------------------------------------------------------
  // Stage strobes and configuration copy
  // ---------------------------------------------------------------------------
  a_ratio_strobe :
  assert property (@(posedge clk) disable iff (!rst_n)
      ratio_enable_q == (slot_all_timebase.running && slot_all_timebase.start));

  a_plan_strobe :
  assert property (@(posedge clk) disable iff (!rst_n)
      plan_enable_q == (slot_all_timebase.running
                        && (slot_all_timebase.cycle == CYCLE_W'(PLAN_CYCLE))));

  a_merge_strobe :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_strobe_q == {STROBE_COPIES{merge_cycle}});

  a_mc_first_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
      mc_first_copy_q == {STROBE_COPIES{mc_first}});

  a_mc_slots_reset :
  assert property (@(posedge clk) disable iff (!rst_n) !armed_q |-> mc_slots_q == CFG_RESET.mc_slots);

  a_mc_slots_copy :
  assert property (@(posedge clk) disable iff (!rst_n) armed_q |-> mc_slots_q == $past(
      csr_all_cfg_ahead.mc_slots
  ));

  a_speedup_port_copy :
  assert property (@(posedge clk) disable iff (!rst_n) speedup_port == {PORTS{speedup}});

  a_speedup_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
      speedup == (SPEEDUP_AVAILABLE && armed_q && $past(
      csr_all_cfg_ahead.speedup
  )));

endmodule

bind lx_merge lx_merge_chk u_lx_merge_chk (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .slot_all_timebase       (slot_all_timebase),
    .slot_all_delay          (slot_all_delay),
    .ucm_merge_match         (ucm_merge_match),
    .mcsel_merge_grant       (mcsel_merge_grant),
    .cred_all_in_mask        (cred_all_in_mask),
    .cred_all_out_mask       (cred_all_out_mask),
    .cred_all_out_mask_second(cred_all_out_mask_second),
    .cred_all_in_match       (cred_all_in_match),
    .cred_all_out_match      (cred_all_out_match),
    .turn                    (turn_q),
    .in_eligible             (in_eligible),
    .out_eligible            (out_eligible),
    .plane_pairs             (plane_pairs),
    .speedup_port            (speedup_port),
    .ratio_step              (ratio_step),
    .owns_slot               (owns_slot_q),
    .mc_first                (mc_first_q),
    .mc_first_copy_q         (mc_first_copy_q),
    .speedup                 (speedup),
    .merge_all_info          (merge_all_info),
    .merge_all_in_grant      (merge_all_in_grant),
    .merge_all_out_grant     (merge_all_out_grant),
    .merge_all_idle          (merge_all_idle),
    .csr_all_cfg_ahead       (csr_all_cfg_ahead),
    .ratio_enable_q          (ratio_enable_q),
    .plan_enable_q           (plan_enable_q),
    .merge_strobe_q          (merge_strobe_q),
    .mc_slots_q              (mc_slots_q),
    .reserve                 (reserve_q),
    .merge_csr_reserved      (merge_csr_reserved)
);
