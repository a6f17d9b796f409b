// =============================================================================
// lx_ucm_grant_source_miter.sv : lx_ucm against its mutated copy
// =============================================================================

module lx_ucm_grant_source_miter
  import lx_pkg::*;
(
    input logic                       clk,
    input lx_timebase_t               ahead,
    input voq_row_t       [PORTS-1:0] request,
    input port_vec_t                  in_mask,
    input port_vec_t                  out_mask,
    input lx_match_info_t             info,
    input lx_in_grant_t   [PORTS-1:0] in_grant,
    input lx_out_grant_t  [PORTS-1:0] out_grant
);

  // ---------------------------------------------------------------------------
  // Reset for the first cycle only
  // ---------------------------------------------------------------------------
  // The initial value is the formal tool's first state, never a design value.
  logic reset_done_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) begin
    reset_done_q <= 1'b1;
  end

  assign rst_n = reset_done_q;

  // ---------------------------------------------------------------------------
  // Both copies
  // ---------------------------------------------------------------------------
  // No input assumption is needed, because grant_source_q is read only where
  // grant_valid_q is set.
  lx_uc_match_t [PORTS-1:0] gold_match;
  lx_uc_match_t [PORTS-1:0] mutant_match;

  lx_ucm u_gold (
      .clk                (clk),
      .rst_n              (rst_n),
      .slot_all_ahead     (ahead),
      .voq_ucm_request    (request),
      .cred_all_in_mask   (in_mask),
      .cred_all_out_mask  (out_mask),
      .merge_all_info     (info),
      .merge_all_in_grant (in_grant),
      .merge_all_out_grant(out_grant),
      .ucm_merge_match    (gold_match)
  );

  lx_ucm_mutant u_mutant (
      .clk                (clk),
      .rst_n              (rst_n),
      .slot_all_ahead     (ahead),
      .voq_ucm_request    (request),
      .cred_all_in_mask   (in_mask),
      .cred_all_out_mask  (out_mask),
      .merge_all_info     (info),
      .merge_all_in_grant (in_grant),
      .merge_all_out_grant(out_grant),
      .ucm_merge_match    (mutant_match)
  );

  // ---------------------------------------------------------------------------
  // Outputs and state equal
  // ---------------------------------------------------------------------------
  always_comb begin
    if (rst_n) begin
      assert (gold_match == mutant_match);
      assert (u_gold.match_q == u_mutant.match_q);
      assert (u_gold.grant_valid_q == u_mutant.grant_valid_q);
      assert (u_gold.grant_pointer_q == u_mutant.grant_pointer_q);
      assert (u_gold.accept_pointer_q == u_mutant.accept_pointer_q);
      assert (u_gold.clear_enable_q == u_mutant.clear_enable_q);
      assert (u_gold.grant_enable_q == u_mutant.grant_enable_q);
      assert (u_gold.accept_enable_q == u_mutant.accept_enable_q);
      assert (u_gold.first_iteration_q == u_mutant.first_iteration_q);
      assert (u_gold.pointer_strobe_q == u_mutant.pointer_strobe_q);
    end
  end

  for (genvar output_port = 0; output_port < PORTS; output_port++) begin : g_output
    always_comb begin
      if (rst_n && u_gold.grant_valid_q[output_port]) begin
        assert (u_gold.grant_source_q[output_port] == u_mutant.grant_source_q[output_port]);
      end
    end
  end

endmodule
