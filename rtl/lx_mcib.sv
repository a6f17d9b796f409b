// =============================================================================
// lx_mcib.sv : multicast input blocks
// =============================================================================

module lx_mcib
  import lx_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    // Only the strobes, the weights, OUT_ENABLE and the valid flag are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  lx_timebase_t               slot_all_timebase,
    input  lx_timebase_t slot_all_ahead,
    input  lx_cfg_t                    csr_all_cfg,
    input  lx_cfg_t csr_all_cfg_ahead,
    input  lx_match_info_t             merge_all_info,
    /* verilator lint_on UNUSEDSIGNAL */
    input  lx_update_t     [PORTS-1:0] crx_all_update,
    input  port_vec_t                  cred_all_in_mask,
    input  port_vec_t                  cred_all_out_mask,
    input  lx_in_grant_t   [PORTS-1:0] merge_all_in_grant,
    output lx_mc_request_t [PORTS-1:0] mcib_mcsel_request,
    output lx_mc_status_t  [PORTS-1:0] mcib_ctx_status,
    output port_vec_t                  mcib_csr_event
);

  // ---------------------------------------------------------------------------
  // Stage strobes
  // ---------------------------------------------------------------------------
  logic boundary_stage;
  logic commit_stage;
  logic weight_stage;

  assign boundary_stage = slot_all_timebase.running && slot_all_timebase.start;
  assign commit_stage   = boundary_stage && merge_all_info.valid;
  assign weight_stage   = slot_all_timebase.running && (slot_all_timebase.cycle == CYCLE_W'(1));

  // ---------------------------------------------------------------------------
  // Values latched at b(m) for M(m)
  // ---------------------------------------------------------------------------
  // The update of slot m is taken at b(m + 1), when crx already shows the next
  // one, so the restart flag and announce are kept here for one slot. WEIGHT_A
  // is read straight from the configuration in the boundary cycle, where the
  // age term is formed.
  port_vec_t                        out_enable_q;
  logic         [WEIGHT_COEF_W-1:0] weight_f_q;
  port_vec_t                        restart_q;
  lx_announce_t [        PORTS-1:0] announce_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_enable_q <= '0;
      weight_f_q   <= '0;
      restart_q    <= '0;
      announce_q   <= '0;
    end else if (boundary_stage) begin
      out_enable_q <= csr_all_cfg.out_enable;
      weight_f_q   <= csr_all_cfg.weight_f;
      for (int port = 0; port < PORTS; port++) begin
        restart_q[port] <= crx_all_update[port].valid && crx_all_update[port].restart;
        announce_q[port] <= crx_all_update[port].announce;
        announce_q[port].valid <= crx_all_update[port].valid && crx_all_update[port].announce.valid;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Input blocks
  // ---------------------------------------------------------------------------
  for (genvar port = 0; port < PORTS; port++) begin : g_input
    lx_mcib_input u_input (
        .clk            (clk),
        .rst_n          (rst_n),
        .boundary_stage (boundary_stage),
        .commit_stage   (commit_stage),
        .weight_stage   (weight_stage),
        .out_enable     (out_enable_q),
        .weight_a       (csr_all_cfg.weight_a),
        .weight_f       (weight_f_q),
        .update_restart (restart_q[port]),
        .update_announce(announce_q[port]),
        .served         (merge_all_in_grant[port].mc_served),
        .in_eligible    (cred_all_in_mask[port]),
        .out_mask       (cred_all_out_mask),
        .request        (mcib_mcsel_request[port]),
        .status         (mcib_ctx_status[port]),
        .announce_drop  (mcib_csr_event[port])
    );
  end

endmodule
