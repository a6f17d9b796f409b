// =============================================================================
// lx_xcfg_lowest_idle_miter.sv : lx_xcfg against its mutated copy
// =============================================================================

module lx_xcfg_lowest_idle_miter
  import lx_pkg::*;
(
    input logic                       clk,
    input lx_timebase_t               ahead,
    input logic                       prelaunch,
    input slot_t                      data_slot,
    input lx_match_info_t             info,
    input lx_out_grant_t  [PORTS-1:0] out_grant,
    input port_vec_t                  idle
);

  localparam int unsigned HISTORY = DELAY_MAX + 1;

  // ---------------------------------------------------------------------------
  // Reset for the first cycle only
  // ---------------------------------------------------------------------------
  logic reset_done_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) begin
    reset_done_q <= 1'b1;
  end

  assign rst_n = reset_done_q;

  // ---------------------------------------------------------------------------
  // Both copies
  // ---------------------------------------------------------------------------
  logic      [PORTS-1:0][5:0] gold_select;
  port_vec_t                  gold_parity;
  logic                       gold_valid;
  logic      [PORTS-1:0][5:0] mutant_select;
  port_vec_t                  mutant_parity;
  logic                       mutant_valid;

  lx_xcfg u_gold (
      .clk                (clk),
      .rst_n              (rst_n),
      .slot_all_ahead     (ahead),
      .slot_xcfg_prelaunch(prelaunch),
      .slot_xcfg_data_slot(data_slot),
      .merge_all_info     (info),
      .merge_all_out_grant(out_grant),
      .merge_all_idle     (idle),
      .xcfg_select_o      (gold_select),
      .xcfg_parity_o      (gold_parity),
      .xcfg_valid_o       (gold_valid)
  );

  lx_xcfg_mutant u_mutant (
      .clk                (clk),
      .rst_n              (rst_n),
      .slot_all_ahead     (ahead),
      .slot_xcfg_prelaunch(prelaunch),
      .slot_xcfg_data_slot(data_slot),
      .merge_all_info     (info),
      .merge_all_out_grant(out_grant),
      .merge_all_idle     (idle),
      .xcfg_select_o      (mutant_select),
      .xcfg_parity_o      (mutant_parity),
      .xcfg_valid_o       (mutant_valid)
  );

  // ---------------------------------------------------------------------------
  // Input assumptions
  // ---------------------------------------------------------------------------
  logic unmatched;

  always_comb begin
    unmatched = 1'b0;
    for (int output_port = 0; output_port < PORTS; output_port++) begin
      unmatched |= !out_grant[output_port].valid;
    end
  end

  // Interface specification, section 12.2: an idle input always exists while
  // an output is unmatched.
  always_comb begin
    if (info.valid && unmatched) begin
      assume (idle != '0);
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs and state equal
  // ---------------------------------------------------------------------------
  always_comb begin
    if (rst_n) begin
      assert (gold_select == mutant_select);
      assert (gold_parity == mutant_parity);
      assert (gold_valid == mutant_valid);
      assert (u_gold.history_valid_q == u_mutant.history_valid_q);
      assert (u_gold.start_q == u_mutant.start_q);
    end
  end

  // History payload has no reset and is compared only where it is valid. The
  // stored idle vector keeps the section 12.2 rule, which closes the induction.
  for (genvar entry = 0; entry < HISTORY; entry++) begin : g_entry
    logic stored_unmatched;

    always_comb begin
      stored_unmatched = 1'b0;
      for (int output_port = 0; output_port < PORTS; output_port++) begin
        stored_unmatched |= !u_gold.history_link_q[entry][output_port].valid;
      end
    end

    always_comb begin
      if (rst_n && u_gold.history_valid_q[entry]) begin
        assert (u_gold.history_tag_q[entry] == u_mutant.history_tag_q[entry]);
        assert (u_gold.history_link_q[entry] == u_mutant.history_link_q[entry]);
        assert (u_gold.history_idle_q[entry] == u_mutant.history_idle_q[entry]);
        assert (!stored_unmatched || (u_gold.history_idle_q[entry] != '0));
      end
    end
  end

endmodule
