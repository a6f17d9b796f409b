// =============================================================================
// lx_mcib.sv : multicast input blocks
// =============================================================================

module lx_mcib
  import lx_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    // Only running and cycle, the weights, OUT_ENABLE, the planes and lanes and
    // the valid flag are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  lx_timebase_t               slot_all_ahead,
    input  lx_cfg_t                    csr_all_cfg_ahead,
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
  // One copy of each per group of inputs. The boundary strobe is c0 of a
  // running slot, and the commit strobe adds the valid flag of the matching.
  logic [STROBE_COPIES-1:0] boundary_stage_q;
  logic [STROBE_COPIES-1:0] group_commit_stage;
  logic [STROBE_COPIES-1:0] weight_stage_q;

  lx_stage_strobe #(
      .COPIES(STROBE_COPIES),
      .CYCLE (0)
  ) u_boundary_strobe (
      .clk           (clk),
      .rst_n         (rst_n),
      .slot_all_ahead(slot_all_ahead),
      .stage_q       (boundary_stage_q)
  );

  lx_stage_strobe #(
      .COPIES(STROBE_COPIES),
      .CYCLE (1)
  ) u_weight_strobe (
      .clk           (clk),
      .rst_n         (rst_n),
      .slot_all_ahead(slot_all_ahead),
      .stage_q       (weight_stage_q)
  );

  assign group_commit_stage = boundary_stage_q & {STROBE_COPIES{merge_all_info.valid}};

  // ---------------------------------------------------------------------------
  // Configuration copies
  // ---------------------------------------------------------------------------
  // Each group of inputs reads its own copy of the active weights and
  // OUT_ENABLE, loaded every cycle from the next-cycle configuration.
  logic      [STROBE_COPIES-1:0][WEIGHT_COEFFICIENT_W-1:0] weight_a_copy_q;
  logic      [STROBE_COPIES-1:0][WEIGHT_COEFFICIENT_W-1:0] weight_f_copy_q;
  port_vec_t [STROBE_COPIES-1:0]                           out_enable_copy_q;

  for (genvar copy = 0; copy < STROBE_COPIES; copy++) begin : g_cfg_copy
    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        weight_a_copy_q[copy]   <= CFG_RESET.weight_a;
        weight_f_copy_q[copy]   <= CFG_RESET.weight_f;
        out_enable_copy_q[copy] <= CFG_RESET.out_enable;
      end else begin
        weight_a_copy_q[copy]   <= csr_all_cfg_ahead.weight_a;
        weight_f_copy_q[copy]   <= csr_all_cfg_ahead.weight_f;
        out_enable_copy_q[copy] <= csr_all_cfg_ahead.out_enable;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Values latched at b(m) for M(m)
  // ---------------------------------------------------------------------------
  // The update of slot m is taken at b(m + 1), when crx already shows the next
  // one, so the restart flag and announce are kept here for one slot. WEIGHT_A
  // is read from the copy in the boundary cycle, where the age term is formed.
  port_vec_t    [STROBE_COPIES-1:0]                           out_enable_q;
  logic         [STROBE_COPIES-1:0][WEIGHT_COEFFICIENT_W-1:0] weight_f_q;
  port_vec_t                                                  restart_q;
  lx_announce_t [        PORTS-1:0]                           announce_q;

  for (genvar copy = 0; copy < STROBE_COPIES; copy++) begin : g_group_latch
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        out_enable_q[copy] <= '0;
        weight_f_q[copy]   <= '0;
      end else if (boundary_stage_q[copy]) begin
        out_enable_q[copy] <= out_enable_copy_q[copy];
        weight_f_q[copy]   <= weight_f_copy_q[copy];
      end
    end
  end

  for (genvar port = 0; port < PORTS; port++) begin : g_update_latch
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        restart_q[port]  <= 1'b0;
        announce_q[port] <= '0;
      end else if (boundary_stage_q[port/STROBE_GROUP]) begin
        restart_q[port] <= crx_all_update[port].valid && crx_all_update[port].restart;
        announce_q[port] <= '{
            valid: crx_all_update[port].valid && crx_all_update[port].announce.valid,
            seq: crx_all_update[port].announce.seq,
            cls: crx_all_update[port].announce.cls,
            bitmap: crx_all_update[port].announce.bitmap
        };
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reach of each input
  // ---------------------------------------------------------------------------
  // Input i reaches output o through an enabled plane with both lanes up. The
  // row is latched at b(m) beside OUT_ENABLE, so the commit of M(m) prunes the
  // residue bits of an unreached output as it prunes those of a disabled one.
  port_vec_t [PORTS-1:0] kept_outputs;

  if (PLANES == 1) begin : g_one_plane
    for (genvar port = 0; port < PORTS; port++) begin : g_kept
      assign kept_outputs[port] = out_enable_q[port/STROBE_GROUP];
    end

  end else begin : g_planes
    plane_vec_t               plane_enable_copy_q;
    lane_enable_t             tx_lane_copy_q;
    lane_enable_t             rx_lane_copy_q;
    port_vec_t    [PORTS-1:0] reach_q;

    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        plane_enable_copy_q <= CFG_RESET.plane_enable;
        tx_lane_copy_q      <= CFG_RESET.tx_lane_enable;
        rx_lane_copy_q      <= CFG_RESET.rx_lane_enable;
      end else begin
        plane_enable_copy_q <= csr_all_cfg_ahead.plane_enable;
        tx_lane_copy_q      <= csr_all_cfg_ahead.tx_lane_enable;
        rx_lane_copy_q      <= csr_all_cfg_ahead.rx_lane_enable;
      end
    end

    for (genvar port = 0; port < PORTS; port++) begin : g_reach
      port_vec_t reach_d;

      always_comb begin
        reach_d = '0;
        for (int plane = 0; plane < PLANES; plane++) begin
          if (plane_enable_copy_q[plane] && tx_lane_copy_q[plane][port]) begin
            reach_d = reach_d | rx_lane_copy_q[plane];
          end
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          reach_q[port] <= '0;
        end else if (boundary_stage_q[port/STROBE_GROUP]) begin
          reach_q[port] <= reach_d;
        end
      end

      assign kept_outputs[port] = out_enable_q[port/STROBE_GROUP] & reach_q[port];
    end
  end

  // ---------------------------------------------------------------------------
  // Input blocks
  // ---------------------------------------------------------------------------
  for (genvar port = 0; port < PORTS; port++) begin : g_input
    localparam int unsigned GROUP = port / STROBE_GROUP;

    lx_mcib_input u_input (
        .clk            (clk),
        .rst_n          (rst_n),
        .boundary_stage (boundary_stage_q[GROUP]),
        .commit_stage   (group_commit_stage[GROUP]),
        .weight_stage   (weight_stage_q[GROUP]),
        .out_enable     (kept_outputs[port]),
        .weight_a       (weight_a_copy_q[GROUP]),
        .weight_f       (weight_f_q[GROUP]),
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
