// =============================================================================
// lx_mcsel.sv : WRRM multicast selector
// =============================================================================

module lx_mcsel
  import lx_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    // Only the strobes and MC_J are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  lx_timebase_t               slot_all_timebase,
    input  lx_cfg_t                    csr_all_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  lx_mc_request_t [PORTS-1:0] mcib_mcsel_request,
    output port_vec_t      [PORTS-1:0] mcsel_merge_grant
);

  // ---------------------------------------------------------------------------
  // Stage strobes
  // ---------------------------------------------------------------------------
  localparam cycle_t CYCLE_POINTER = CYCLE_W'(1);
  localparam cycle_t CYCLE_COMPARE = CYCLE_W'(3);
  localparam cycle_t CYCLE_RANK = CYCLE_W'(4);
  localparam cycle_t CYCLE_TREE = CYCLE_W'(5);
  localparam cycle_t CYCLE_FINAL = CYCLE_W'(6);
  localparam cycle_t CYCLE_COMPLETE = CYCLE_W'(7);

  logic   running;
  cycle_t cycle;
  logic   boundary_stage;
  logic   pointer_stage;
  logic   compare_stage;
  logic   rank_stage;
  logic   tree_stage;
  logic   final_stage;
  logic   complete_stage;

  assign running        = slot_all_timebase.running;
  assign cycle          = slot_all_timebase.cycle;
  assign boundary_stage = running && slot_all_timebase.start;
  assign pointer_stage  = running && (cycle == CYCLE_POINTER);
  assign compare_stage  = running && (cycle == CYCLE_COMPARE);
  assign rank_stage     = running && (cycle == CYCLE_RANK);
  assign tree_stage     = running && (cycle == CYCLE_TREE);
  assign final_stage    = running && (cycle == CYCLE_FINAL);
  assign complete_stage = running && (cycle == CYCLE_COMPLETE);

  // ---------------------------------------------------------------------------
  // Rotating pointer and j, set at b(m)
  // ---------------------------------------------------------------------------
  logic                   started_q;
  port_t                  rotate_q;
  logic      [MC_J_W-1:0] iterations_q;
  port_vec_t              rotate_above_q;
  port_vec_t              rotate_after_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q    <= 1'b0;
      rotate_q     <= '0;
      iterations_q <= '0;
    end else if (boundary_stage) begin
      started_q <= 1'b1;
      if (started_q) begin
        rotate_q <= (rotate_q == port_t'(PORTS - 1)) ? '0 : rotate_q + 1'b1;
      end
      iterations_q <= (csr_all_cfg.mc_j > MC_J_W'(MC_J_MAX)) ? MC_J_W'(MC_J_MAX) : csr_all_cfg.mc_j;
    end
  end

  // Thermometers of the pointer: rp above input i, and input i after rp
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rotate_above_q <= '0;
      rotate_after_q <= '0;
    end else if (pointer_stage) begin
      for (int port = 0; port < PORTS; port++) begin
        rotate_above_q[port] <= rotate_q > port_t'(port);
        rotate_after_q[port] <= port_t'(port) > rotate_q;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Compare and rank (c3, c4)
  // ---------------------------------------------------------------------------
  logic [   PORTS-1:0][PORT_W-1:0] rank;
  logic [FANOUT_W-1:0]             valid_count;

  lx_mcsel_rank u_rank (
      .clk          (clk),
      .rst_n        (rst_n),
      .compare_stage(compare_stage),
      .rank_stage   (rank_stage),
      .request      (mcib_mcsel_request),
      .pointer_above(rotate_above_q),
      .rank         (rank),
      .valid_count  (valid_count)
  );

  // ---------------------------------------------------------------------------
  // Output pointer index (c4 to c6)
  // ---------------------------------------------------------------------------
  // The OPI is kept one-hot and turned into the mask of inputs after it, which
  // is the priority window of every round-robin encoder.
  port_vec_t              request_valid;
  logic      [MC_J_W-1:0] weighted_count;
  logic                   opi_from_rank_q;
  logic      [PORT_W-1:0] opi_rank_q;
  port_vec_t              opi_onehot_q;
  port_vec_t              opi_after_q;

  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      request_valid[port] = mcib_mcsel_request[port].valid;
    end
  end

  assign weighted_count = (MC_J_W'(valid_count) < iterations_q) ? MC_J_W'(valid_count) : iterations_q;

  function automatic port_vec_t after_onehot(input port_vec_t onehot);
    port_vec_t after;
    after = onehot << 1;
    for (int shift = 1; shift < PORTS; shift = shift << 1) begin
      after = after | (after << shift);
    end
    return after;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      opi_from_rank_q <= 1'b0;
      opi_rank_q      <= '0;
      opi_onehot_q    <= '0;
      opi_after_q     <= '0;
    end else begin
      if (rank_stage) begin
        opi_from_rank_q <= weighted_count != '0;
        opi_rank_q      <= PORT_W'(weighted_count - 1'b1);
      end
      if (tree_stage) begin
        for (int port = 0; port < PORTS; port++) begin
          opi_onehot_q[port] <= request_valid[port] && (rank[port] == opi_rank_q);
        end
      end
      if (final_stage) begin
        opi_after_q <= opi_from_rank_q ? after_onehot(opi_onehot_q) : rotate_after_q;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Per-output pick (c5 to c7)
  // ---------------------------------------------------------------------------
  for (genvar output_port = 0; output_port < PORTS; output_port++) begin : g_pick
    port_vec_t column;

    always_comb begin
      for (int input_port = 0; input_port < PORTS; input_port++) begin
        column[input_port] = mcib_mcsel_request[input_port].valid &&
            mcib_mcsel_request[input_port].request[output_port];
      end
    end

    lx_mcsel_pick u_pick (
        .clk           (clk),
        .rst_n         (rst_n),
        .tree_stage    (tree_stage),
        .final_stage   (final_stage),
        .complete_stage(complete_stage),
        .column        (column),
        .rank          (rank),
        .iterations    (iterations_q),
        .pointer_after (opi_after_q),
        .grant         (mcsel_merge_grant[output_port])
    );
  end

endmodule
