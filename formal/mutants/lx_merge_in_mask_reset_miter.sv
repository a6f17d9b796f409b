// =============================================================================
// lx_merge_in_mask_reset_miter.sv : lx_merge against its mutated copy
// =============================================================================

module lx_merge_in_mask_reset_miter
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

  // ---------------------------------------------------------------------------
  // Gold in its proof harness
  // ---------------------------------------------------------------------------
  // The harness gives the timebase and the input rules of the lx_merge proofs,
  // and the mutated copy below takes the same inputs.
  lx_merge_formal u_harness (
      .clk               (clk),
      .start_request     (start_request),
      .length_choice     (length_choice),
      .cfg_ahead_in      (cfg_ahead_in),
      .delay_in          (delay_in),
      .rise_ahead_in     (rise_ahead_in),
      .turn_ahead_in     (turn_ahead_in),
      .in_match_in       (in_match_in),
      .out_match_in      (out_match_in),
      .match_in          (match_in),
      .mc_grant_in       (mc_grant_in),
      .in_mask_in        (in_mask_in),
      .out_mask_in       (out_mask_in),
      .out_mask_second_in(out_mask_second_in),
      .live_in           (live_in)
  );

  // ---------------------------------------------------------------------------
  // Mutant
  // ---------------------------------------------------------------------------
  logic                                     rst_n;
  lx_match_info_t                           info;
  lx_in_grant_t   [   PORTS-1:0]            in_grant;
  lx_out_grant_t  [SUBSLOTS-1:0][PORTS-1:0] out_grant;
  port_vec_t      [SUBSLOTS-1:0]            idle;
  port_vec_t                                live;
  slot_t                                    reserved;

  assign rst_n = u_harness.rst_n;

  lx_merge_mutant u_mutant (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .slot_all_timebase       (u_harness.timebase),
      .slot_all_ahead          (u_harness.ahead),
      .csr_all_cfg_ahead       (cfg_ahead_in),
      .slot_all_delay          (delay_in),
      .csr_merge_rise_ahead    (rise_ahead_in),
      .slot_all_turn_ahead     (turn_ahead_in),
      .cred_all_in_match       (in_match_in),
      .cred_all_out_match      (out_match_in),
      .ucm_merge_match         (match_in),
      .ucm_merge_taken         (u_harness.taken_in),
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
  // Outputs and state equal
  // ---------------------------------------------------------------------------
  // The copies of the masks load together in c1, and out_mask_q resets to 0,
  // so no pair is eligible while the mutated in_mask_q still differs.
  always_comb begin
    if (rst_n) begin
      assert (info == u_harness.info);
      assert (in_grant == u_harness.in_grant);
      assert (out_grant == u_harness.out_grant);
      assert (idle == u_harness.idle);
      assert (live == u_harness.live);
      assert (reserved == u_harness.reserved);
      assert (u_mutant.ratio_enable_q == u_harness.u_merge.ratio_enable_q);
      assert (u_mutant.plan_enable_q == u_harness.u_merge.plan_enable_q);
      assert (u_mutant.merge_strobe_q == u_harness.u_merge.merge_strobe_q);
      assert (u_mutant.mc_slots_q == u_harness.u_merge.mc_slots_q);
      assert (u_mutant.speedup == u_harness.u_merge.speedup);
      assert (u_mutant.speedup_port == u_harness.u_merge.speedup_port);
      assert (u_mutant.turn_q == u_harness.u_merge.turn_q);
      assert (u_mutant.accumulator_q == u_harness.u_merge.accumulator_q);
      assert (u_mutant.mc_first_q == u_harness.u_merge.mc_first_q);
      assert (u_mutant.mc_first_copy_q == u_harness.u_merge.mc_first_copy_q);
      assert (u_mutant.lead_rise_q == u_harness.u_merge.lead_rise_q);
      assert (u_mutant.slot_q == u_harness.u_merge.slot_q);
      assert (u_mutant.data_slot_q == u_harness.u_merge.data_slot_q);
      assert (u_mutant.owns_slot_q == u_harness.u_merge.owns_slot_q);
      assert (u_mutant.reserve_q == u_harness.u_merge.reserve_q);
      assert (u_mutant.reserved_q == u_harness.u_merge.reserved_q);
      assert (u_mutant.highest_owned_q == u_harness.u_merge.highest_owned_q);
      assert (u_mutant.owned_any_q == u_harness.u_merge.owned_any_q);
      assert (u_mutant.out_mask_q == u_harness.u_merge.out_mask_q);
      assert ((u_mutant.in_mask_q == u_harness.u_merge.in_mask_q)
              || (u_harness.u_merge.out_mask_q == '0));
    end
  end

endmodule
