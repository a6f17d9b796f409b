// =============================================================================
// lx_merge_formal.sv : lx_merge proof harness
// =============================================================================

// LX_MERGE_MATCHING selects the final matching properties, and without it
// the data slot ownership, stage strobes and configuration copies are proved.
// The two sets need different solvers. Each assertion below is also a
// concurrent assertion of lx_merge_chk, which runs in simulation:
//   output_once        a_output_once
//   input_one_kind     a_input_one_kind
//   views_agree        a_views_agree
//   mc_subslot         a_mc_subslot
//   mc_served_union    a_mc_served_union
//   mc_copy_once       a_mc_copy_once
//   idle_vector        a_idle_vector
//   normal_one_subslot a_normal_one_subslot
//   stopped_empty      a_no_grant_stopped, a_valid_while_running
//   reference_merge    a_reference_merge, a_reference_out_grant
//   inputs_eligible    a_inputs_eligible
//   outputs_eligible   a_outputs_eligible, a_outputs_eligible_second
//   matching_masks     a_inputs_lane, a_outputs_lane (planes)
//   plane_working      a_plane_working (planes)
//   turn_info          a_turn_info (planes)
//   working_copy       a_plane_masks (planes)
//   mask_copy          a_plane_masks (planes), a_port_masks
//   speedup_copy       a_speedup_copy
//   ratio_strobe       a_ratio_strobe
//   plan_strobe        a_plan_strobe
//   merge_strobe       a_merge_strobe
//   mc_slots_copy      a_mc_slots_copy
//   mc_first_copy      a_mc_first_copy
//   owned_once         a_owned_once
//   empty_when_taken   a_empty_only_when_taken
//   reserve_empty      a_reserve_owns_nothing
//   reserved_slot      a_reserved_slot

module lx_merge_formal
  import lx_pkg::*;
(
    input logic                                   clk,
    input logic                                   start_request,
    input logic         [         1:0]            length_choice,
    input lx_cfg_t                                cfg_ahead_in,
    input logic         [ DELAY_W-1:0]            delay_in,
    input logic                                   rise_ahead_in,
    input lx_turn_t                               turn_ahead_in,
    input port_vec_t    [SUBSLOTS-1:0]            in_match_in,
    input port_vec_t    [SUBSLOTS-1:0]            out_match_in,
    input lx_uc_match_t [SUBSLOTS-1:0][PORTS-1:0] match_in,
    input port_vec_t    [SUBSLOTS-1:0][PORTS-1:0] mc_grant_in,
    input port_vec_t                              in_mask_in,
    input port_vec_t                              out_mask_in,
    input port_vec_t                              out_mask_second_in,
    input port_vec_t                              live_in
);

  logic                                     rst_n;
  lx_timebase_t                             timebase;
  lx_timebase_t                             ahead;
  lx_match_info_t                           info;
  lx_in_grant_t   [   PORTS-1:0]            in_grant;
  lx_out_grant_t  [SUBSLOTS-1:0][PORTS-1:0] out_grant;
  port_vec_t      [SUBSLOTS-1:0]            idle;
  port_vec_t                                live;
  slot_t                                    reserved;
  lx_cfg_t                                  cfg_q;
  logic           [ DELAY_W-1:0]            delay_q;
  logic                                     merge_cycle;

  // lx_ucm gives the outputs of its pairs beside the match, which its
  // checker asserts (a_taken_view)
  port_vec_t      [SUBSLOTS-1:0]            taken_in;

  always_comb begin
    taken_in = '0;
    for (int subslot = 0; subslot < SUBSLOTS; subslot++) begin
      for (int input_port = 0; input_port < PORTS; input_port++) begin
        for (int output_port = 0; output_port < PORTS; output_port++) begin
          if (match_in[subslot][input_port].valid
              && (match_in[subslot][input_port].port == PORT_W'(output_port))) begin
            taken_in[subslot][output_port] = 1'b1;
          end
        end
      end
    end
  end

  lx_formal_timebase u_timebase (
      .clk          (clk),
      .start_request(start_request),
      .length_choice(length_choice),
      .rst_n        (rst_n),
      .timebase     (timebase),
      .ahead        (ahead)
  );

  lx_merge u_merge (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .slot_all_timebase       (timebase),
      .slot_all_ahead          (ahead),
      .csr_all_cfg_ahead       (cfg_ahead_in),
      .slot_all_delay          (delay_in),
      .csr_merge_rise_ahead    (rise_ahead_in),
      .slot_all_turn_ahead     (turn_ahead_in),
      .cred_all_in_match       (in_match_in),
      .cred_all_out_match      (out_match_in),
      .ucm_merge_match         (match_in),
      .ucm_merge_taken         (taken_in),
      .mcsel_merge_grant       (mc_grant_in),
      .cred_all_in_mask        (in_mask_in),
      .cred_all_out_mask       (out_mask_in),
      .cred_all_out_mask_second(out_mask_second_in),
      .crx_all_live            (live_in),
      .merge_all_info          (info),
      .merge_all_in_grant      (in_grant),
      .merge_all_out_grant     (out_grant),
      .merge_all_idle          (idle),
      .merge_all_live          (live),
      .merge_csr_reserved      (reserved)
  );

  // ---------------------------------------------------------------------------
  // Input constraints
  // ---------------------------------------------------------------------------
  assign merge_cycle = timebase.running && (timebase.cycle == CYCLE_W'(MERGE_CYCLE));

  // The constraints follow the load strobe of the final matching, which the
  // ownership proof shows to be the merge cycle, so that the matching proof
  // needs no timebase invariant.
  logic merge_load;

  assign merge_load = u_merge.merge_enable;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_q <= CFG_RESET;
    end else begin
      cfg_q <= cfg_ahead_in;
    end
  end

  always_ff @(posedge clk) begin
    delay_q <= delay_in;
  end

  // The masks change only into c1, as lx_cred loads them in c0
  port_vec_t [SUBSLOTS-1:0] in_match_past_q;
  port_vec_t [SUBSLOTS-1:0] out_match_past_q;
  port_vec_t                in_mask_past_q;
  port_vec_t                out_mask_past_q;
  port_vec_t                out_mask_second_past_q;

  always_ff @(posedge clk) begin
    in_match_past_q        <= in_match_in;
    out_match_past_q       <= out_match_in;
    in_mask_past_q         <= in_mask_in;
    out_mask_past_q        <= out_mask_in;
    out_mask_second_past_q <= out_mask_second_in;
  end

  // Registers and D(m) change only at a boundary, and SPEEDUP only before the
  // first one. At the merge the unicast pairs of each sub-slot form a
  // matching, each multicast column is one-hot or empty, and the two picks of
  // an output come from different inputs.
  always_comb begin
    if (rst_n && !ahead.start) begin
      assume (cfg_ahead_in == cfg_q);
    end
    if (rst_n && timebase.running) begin
      assume (cfg_ahead_in.speedup == cfg_q.speedup);
    end
    if (rst_n && !timebase.start) begin
      assume (delay_in == delay_q);
    end
    if (rst_n) begin
      assume (delay_in >= DELAY_W'(DELAY_MIN));
    end
    if (rst_n && !(timebase.running && (timebase.cycle == CYCLE_W'(1)))) begin
      assume ((in_match_in == in_match_past_q) && (out_match_in == out_match_past_q));
      assume ((in_mask_in == in_mask_past_q) && (out_mask_in == out_mask_past_q)
              && (out_mask_second_in == out_mask_second_past_q));
    end
    for (int output_port = 0; output_port < PORTS; output_port++) begin
      if (rst_n && merge_load) begin
        for (int subslot = 0; subslot < SUBSLOTS; subslot++) begin
          assume ((mc_grant_in[subslot][output_port]
                   & (mc_grant_in[subslot][output_port] - 1'b1)) == '0);
        end
        assume ((mc_grant_in[0][output_port] & mc_grant_in[1][output_port]) == '0);
      end
    end
    for (int subslot = 0; subslot < SUBSLOTS; subslot++) begin
      for (int first = 0; first < PORTS; first++) begin
        for (int second = first + 1; second < PORTS; second++) begin
          if (rst_n && merge_load && match_in[subslot][first].valid
              && match_in[subslot][second].valid) begin
            assume (match_in[subslot][first].port != match_in[subslot][second].port);
          end
        end
      end
    end
  end

  // Both sets need the copies of the slot order, the final matching set to
  // close its induction.
  always_comb begin
    if (rst_n) begin
      mc_first_copy : assert (u_merge.mc_first_copy_q == {STROBE_COPIES{u_merge.mc_first_q}});
    end
  end

`ifdef LX_MERGE_MATCHING
  // ---------------------------------------------------------------------------
  // Final matching properties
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
      .speedup            (u_merge.speedup),
      .merge_all_in_grant (in_grant),
      .merge_all_out_grant(out_grant),
      .merge_all_idle     (idle),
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

  always_comb begin
    if (rst_n) begin
      output_once : assert (!output_twice);
      input_one_kind : assert (!input_both);
      views_agree : assert (!views_differ);
      mc_subslot : assert (!subslot_wrong);
      mc_served_union : assert (!union_wrong);
      mc_copy_once : assert (!copy_twice);
      idle_vector : assert (!idle_wrong);
      normal_one_subslot :
      assert (u_merge.speedup || ((out_granted[1] == '0) && (in_granted[1] == '0)));
    end

    // Holds by construction and keeps SPEEDUP from changing under a matching
    if (rst_n && !timebase.running) begin
      stopped_empty : assert (!info.valid && (in_grant == '0) && (out_grant == '0) && (idle == '1));
    end
  end

  // ---------------------------------------------------------------------------
  // Reference merge and eligibility
  // ---------------------------------------------------------------------------
  // The expected matching and the masks are taken in the merge cycle and
  // compared with the final matching in the cycle after it.
  lx_in_grant_t  [   PORTS-1:0]            in_grant_expected;
  lx_out_grant_t [SUBSLOTS-1:0][PORTS-1:0] out_grant_expected;
  port_vec_t     [SUBSLOTS-1:0]            idle_expected;
  logic                                    merge_seen_q;
  lx_in_grant_t  [   PORTS-1:0]            in_grant_expected_q;
  lx_out_grant_t [SUBSLOTS-1:0][PORTS-1:0] out_grant_expected_q;
  port_vec_t     [SUBSLOTS-1:0]            idle_expected_q;
  logic                                    pairs_eligible_q;
  port_vec_t     [SUBSLOTS-1:0]            in_mask_q;
  port_vec_t     [SUBSLOTS-1:0]            out_mask_q;
  port_vec_t     [SUBSLOTS-1:0]            in_ok;
  port_vec_t     [SUBSLOTS-1:0]            out_ok;
  logic                                    place_always;

  // With planes each matching has its own masks, gated by its working bit
  if (PLANES > 1) begin : g_plane_masks
    always_comb begin
      for (int matching = 0; matching < SUBSLOTS; matching++) begin
        in_ok[matching] = in_match_in[matching] & {PORTS{u_merge.turn_q.working[matching]
                                                         && ((matching == 0) || u_merge.speedup)}};
        out_ok[matching] = out_match_in[matching] & {PORTS{u_merge.turn_q.working[matching]
                                                           && ((matching == 0) || u_merge.speedup)}};
      end
    end

    assign place_always = u_merge.speedup;
  end else begin : g_port_masks
    assign in_ok[0]     = in_mask_in;
    assign in_ok[1]     = in_mask_in;
    assign out_ok[0]    = out_mask_in;
    assign out_ok[1]    = u_merge.speedup ? out_mask_second_in : '0;
    assign place_always = 1'b0;
  end

  // The merge opens ports to multicast from the unmasked unicast pairs, so it
  // meets the reference only while every pair is eligible, as lx_ucm asserts
  // (a_pair_eligible, a_second_empty_unless_split, a_empty_without_plane).
  // The other properties hold for any pairs.
  logic pairs_eligible;

  always_comb begin
    pairs_eligible = 1'b1;
    for (int subslot = 0; subslot < SUBSLOTS; subslot++) begin
      for (int input_port = 0; input_port < PORTS; input_port++) begin
        if (match_in[subslot][input_port].valid
            && !(in_ok[subslot][input_port] && (32'(match_in[subslot][input_port].port) < PORTS)
                 && out_ok[subslot][match_in[subslot][input_port].port])) begin
          pairs_eligible = 1'b0;
        end
      end
    end
  end

  lx_merge_ref u_reference (
      .owns_slot         (u_merge.owns_slot_q),
      .mc_first          (u_merge.mc_first_q),
      .speedup           (u_merge.speedup),
      .place_always      (place_always),
      .ucm_merge_match   (match_in),
      .mcsel_merge_grant (mc_grant_in),
      .in_ok             (in_ok),
      .out_ok            (out_ok),
      .in_grant_expected (in_grant_expected),
      .out_grant_expected(out_grant_expected),
      .idle_expected     (idle_expected)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merge_seen_q <= 1'b0;
    end else begin
      merge_seen_q <= merge_load;
    end
  end

  always_ff @(posedge clk) begin
    if (merge_load) begin
      in_grant_expected_q  <= in_grant_expected;
      out_grant_expected_q <= out_grant_expected;
      idle_expected_q      <= idle_expected;
      pairs_eligible_q     <= pairs_eligible;
      in_mask_q            <= in_ok;
      out_mask_q           <= out_ok;
    end
  end

  always_comb begin
    if (rst_n && merge_seen_q) begin
      reference_merge :
      assert (!pairs_eligible_q || (in_grant == in_grant_expected_q
                                    && out_grant == out_grant_expected_q
                                    && idle == idle_expected_q));
      inputs_eligible :
      assert (((in_granted[0] & ~in_mask_q[0]) == '0) && ((in_granted[1] & ~in_mask_q[1]) == '0));
      outputs_eligible :
      assert (((out_granted[0] & ~out_mask_q[0]) == '0)
              && ((out_granted[1] & ~out_mask_q[1]) == '0));
    end
  end

  // A matching without a working plane carries no grant, and the final
  // matching carries the turn it was computed for
  if (PLANES > 1) begin : g_plane_properties
    lx_turn_t turn_q;
    logic     idle_plane_granted;

    always_ff @(posedge clk) begin
      if (merge_load) begin
        turn_q <= u_merge.turn_q;
      end
    end

    // The copies of the working bits follow the turn and the mode while the
    // scheduler runs, which closes the induction
    always_comb begin
      if (rst_n && timebase.running) begin
        for (int copy = 0; copy < STROBE_COPIES; copy++) begin
          working_copy :
          assert (u_merge.g_plane_masks.working_copy_q[copy]
                  == {u_merge.turn_q.working[1] && u_merge.speedup, u_merge.turn_q.working[0]});
        end
      end
    end

    always_comb begin
      idle_plane_granted = 1'b0;
      for (int matching = 0; matching < SUBSLOTS; matching++) begin
        if (!info.turn.working[matching]
            && ((out_granted[matching] != '0) || (in_granted[matching] != '0))) begin
          idle_plane_granted = 1'b1;
        end
      end
      if (rst_n && info.valid) begin
        plane_working : assert (!idle_plane_granted);
      end
      if (rst_n && merge_seen_q) begin
        turn_info : assert (info.turn == turn_q);
      end
    end
  end

  // The copies of the masks follow the masks from c2 on, which closes the
  // induction
  always_comb begin
    if (rst_n && timebase.running && (timebase.cycle > CYCLE_W'(1))) begin
      mask_copy : assert ((u_merge.in_mask_q == in_ok) && (u_merge.out_mask_q == out_ok));
    end
  end

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  // A final matching that mixes both kinds must be reachable, and where the
  // mode exists a unicast-first matching that moves the heavier pick of an
  // output to sub-slot 1, so that the proof is not vacuous.
  always_comb begin
    if (rst_n && info.valid) begin
      mixed_matching : cover (in_grant[0].uc[0].valid && (in_grant[1].mc_served != '0));
    end
  end

  if (SPEEDUP_AVAILABLE) begin : g_subslot_cover
    port_vec_t heavier_pick_q;

    always_ff @(posedge clk) begin
      if (merge_load) begin
        heavier_pick_q <= mc_grant_in[0][0];
      end
    end

    always_comb begin
      if (rst_n && info.valid) begin
        both_subslots : cover (in_grant[0].uc[1].valid && (in_grant[1].mc_subslot == '1));
        pick_moved :
        cover (!info.mc_first && out_grant[1][0].valid && out_grant[1][0].mc
               && (heavier_pick_q != '0) && (out_grant[1][0].source == one_hot_index(
            heavier_pick_q
        )));
      end
    end

    // With planes a multicast-first slot places the picks too
    if (PLANES > 1) begin : g_plane_cover
      always_comb begin
        if (rst_n && info.valid) begin
          pick_moved_mc_first :
          cover (info.mc_first && out_grant[1][0].valid && out_grant[1][0].mc
                 && (heavier_pick_q != '0) && (out_grant[1][0].source == one_hot_index(
              heavier_pick_q
          )));
        end
      end
    end
  end

`else

  // ---------------------------------------------------------------------------
  // Data slot ownership
  // ---------------------------------------------------------------------------
  // The highest data slot owned or reserved is kept from the plan of each
  // matching and taken at its merge. A CFG_LEAD rise may come at any boundary.
  logic  taken_any_q;
  slot_t taken_q;
  slot_t meant_distance;
  slot_t reserved_distance;
  logic  meant_above;
  logic  reserved_above;

  assign meant_distance = u_merge.data_slot_q - taken_q;
  assign reserved_distance = reserved - taken_q;
  assign meant_above = !taken_any_q || ((meant_distance != '0) && !meant_distance[SLOT_W-1]);
  assign reserved_above    = !taken_any_q
                             || ((reserved_distance != '0) && !reserved_distance[SLOT_W-1]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_any_q <= 1'b0;
      taken_q     <= '0;
    end else if (merge_cycle && (u_merge.owns_slot_q || u_merge.reserve_q)) begin
      taken_any_q <= 1'b1;
      taken_q     <= u_merge.reserve_q ? reserved : u_merge.data_slot_q;
    end
  end

  always_comb begin
    if (rst_n) begin
      taken_link :
      assert (taken_any_q == u_merge.owned_any_q
                           && (!taken_any_q || taken_q == u_merge.highest_owned_q));
    end
    if (rst_n && merge_cycle) begin
      owned_once : assert (!u_merge.owns_slot_q || meant_above);
      empty_when_taken : assert (u_merge.owns_slot_q || u_merge.reserve_q || !meant_above);
      reserve_empty : assert (!u_merge.reserve_q || !u_merge.owns_slot_q);
      reserved_slot :
      assert (!u_merge.reserve_q || (reserved_above && (reserved == (meant_above ?
          u_merge.data_slot_q : taken_q + SLOT_W'(1)))));
    end
  end

  // ---------------------------------------------------------------------------
  // Stage strobes and configuration copy
  // ---------------------------------------------------------------------------
  always_comb begin
    if (rst_n) begin
      ratio_strobe : assert (u_merge.ratio_enable_q == (timebase.running && timebase.start));
      plan_strobe :
      assert (u_merge.plan_enable_q == (timebase.running && (timebase.cycle == CYCLE_W'(1))));
      merge_strobe : assert (u_merge.merge_strobe_q == {STROBE_COPIES{merge_cycle}});
      mc_slots_copy : assert (u_merge.mc_slots_q == cfg_q.mc_slots);
      speedup_copy : assert (u_merge.speedup == (SPEEDUP_AVAILABLE && cfg_q.speedup));
    end
  end

  // A reserved data slot above the meant one must be reachable
  always_comb begin
    if (rst_n && merge_cycle) begin
      reserve_above_meant : cover (u_merge.reserve_q && !meant_above);
    end
  end
`endif

endmodule
