// =============================================================================
// lx_ucm_env.sv : lx_ucm from reset for equivalence proofs
// =============================================================================

module lx_ucm_env
  import lx_pkg::*;
(
    input  logic                       clk,
    input  lx_timebase_t               ahead,
    input  voq_row_t       [PORTS-1:0] request,
    input  port_vec_t                  in_mask,
    input  port_vec_t                  out_mask,
    input  lx_match_info_t             info,
    input  lx_in_grant_t   [PORTS-1:0] in_grant,
    input  lx_out_grant_t  [PORTS-1:0] out_grant,
    output lx_uc_match_t   [PORTS-1:0] match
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
  // Unit
  // ---------------------------------------------------------------------------
  lx_ucm u_unit (
      .clk                (clk),
      .rst_n              (rst_n),
      .slot_all_ahead     (ahead),
      .voq_ucm_request    (request),
      .cred_all_in_mask   (in_mask),
      .cred_all_out_mask  (out_mask),
      .merge_all_info     (info),
      .merge_all_in_grant (in_grant),
      .merge_all_out_grant(out_grant),
      .ucm_merge_match    (match)
  );

endmodule
