// =============================================================================
// lx_xcfg_env.sv : lx_xcfg from reset for equivalence proofs
// =============================================================================

module lx_xcfg_env
  import lx_pkg::*;
(
    input  logic                                     clk,
    input  lx_timebase_t                             ahead,
    input  logic                                     prelaunch,
    input  slot_t                                    data_slot,
    input  lx_cfg_t                                  cfg_ahead,
    input  lx_match_info_t                           info,
    input  lx_out_grant_t  [SUBSLOTS-1:0][PORTS-1:0] out_grant,
    input  port_vec_t      [SUBSLOTS-1:0]            idle,
    output logic           [   PORTS-1:0][      5:0] select,
    output port_vec_t                                parity,
    output logic                                     valid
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
  // Legal idle vector
  // ---------------------------------------------------------------------------
  // Interface specification, section 12.2: an idle input always exists while
  // an output is unmatched. An empty idle vector of a sub-slot in that case is
  // replaced by input 0, which leaves every legal input sequence reachable.
  logic      [SUBSLOTS-1:0] unmatched;
  port_vec_t [SUBSLOTS-1:0] idle_legal;

  always_comb begin
    for (int word = 0; word < SUBSLOTS; word++) begin
      unmatched[word] = 1'b0;
      for (int output_port = 0; output_port < PORTS; output_port++) begin
        unmatched[word] |= !out_grant[word][output_port].valid;
      end
      idle_legal[word] = (info.valid && unmatched[word] && (idle[word] == '0)) ?
          port_vec_t'(1) : idle[word];
    end
  end

  // ---------------------------------------------------------------------------
  // Unit
  // ---------------------------------------------------------------------------
  lx_xcfg u_unit (
      .clk                (clk),
      .rst_n              (rst_n),
      .slot_all_ahead     (ahead),
      .slot_xcfg_prelaunch(prelaunch),
      .slot_xcfg_data_slot(data_slot),
      .csr_all_cfg_ahead  (cfg_ahead),
      .merge_all_info     (info),
      .merge_all_out_grant(out_grant),
      .merge_all_idle     (idle_legal),
      .xcfg_select_o      (select),
      .xcfg_parity_o      (parity),
      .xcfg_valid_o       (valid)
  );

endmodule
