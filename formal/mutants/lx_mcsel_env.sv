// =============================================================================
// lx_mcsel_env.sv : lx_mcsel on a free timebase for equivalence proofs
// =============================================================================

module lx_mcsel_env
  import lx_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     start_request,
    input  logic           [         1:0]            length_choice,
    input  lx_cfg_t                                  cfg_ahead,
    input  lx_mc_request_t [   PORTS-1:0]            request,
    input  port_vec_t                                second_mask,
    output port_vec_t      [SUBSLOTS-1:0][PORTS-1:0] grant
);

  // ---------------------------------------------------------------------------
  // Timebase and unit
  // ---------------------------------------------------------------------------
  logic         rst_n;
  lx_timebase_t timebase;
  lx_timebase_t ahead;

  lx_formal_timebase u_timebase (
      .clk          (clk),
      .start_request(start_request),
      .length_choice(length_choice),
      .rst_n        (rst_n),
      .timebase     (timebase),
      .ahead        (ahead)
  );

  lx_mcsel u_unit (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .slot_all_ahead          (ahead),
      .csr_all_cfg_ahead       (cfg_ahead),
      .mcib_mcsel_request      (request),
      .cred_all_out_mask_second(second_mask),
      .mcsel_merge_grant       (grant)
  );

endmodule
