// =============================================================================
// lx_cred_chk.sv : credit unit assertions
// =============================================================================

module lx_cred_chk
  import lx_pkg::*;
(
    input logic                                             clk,
    input logic                                             rst_n,
    input lx_timebase_t                                     slot_all_ahead,
    // Only some fields of the matching are checked.
    /* verilator lint_off UNUSEDSIGNAL */
    input lx_match_info_t                                   merge_all_info,
    /* verilator lint_on UNUSEDSIGNAL */
    // Only the valid bits of the grants are checked.
    /* verilator lint_off UNUSEDSIGNAL */
    input lx_out_grant_t  [     SUBSLOTS-1:0][   PORTS-1:0] merge_all_out_grant,
    /* verilator lint_on UNUSEDSIGNAL */
    input port_vec_t                                        cred_all_in_mask,
    input port_vec_t                                        cred_ucm_in_mask_next,
    input port_vec_t                                        cred_all_out_mask,
    input port_vec_t                                        cred_all_out_mask_second,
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

  a_grant_second_eligible :
  assert property (@(posedge clk) disable iff (!rst_n)
                   capture && merge_all_info.valid && merge_all_info.owns_slot
                   |-> ((grant_second_valid & ~cred_all_out_mask_second) == '0));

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
    .merge_all_info          (merge_all_info),
    .merge_all_out_grant     (merge_all_out_grant),
    .cred_all_in_mask        (cred_all_in_mask),
    .cred_ucm_in_mask_next   (cred_ucm_in_mask_next),
    .cred_all_out_mask       (cred_all_out_mask),
    .cred_all_out_mask_second(cred_all_out_mask_second),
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
