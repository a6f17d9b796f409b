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
    input  lx_timebase_t slot_all_ahead,
    input  lx_cfg_t                    csr_all_cfg,
    input  lx_cfg_t csr_all_cfg_ahead,
    /* verilator lint_on UNUSEDSIGNAL */
    input  lx_mc_request_t [PORTS-1:0] mcib_mcsel_request,
    output port_vec_t      [PORTS-1:0] mcsel_merge_grant
);

  // ---------------------------------------------------------------------------
  // Stage strobes
  // ---------------------------------------------------------------------------
  // Stages sit at fixed cycles. Where the merge comes after c8 the pick is
  // registered at the end of c8 and held until the merge at c(S - 2).
  localparam cycle_t CYCLE_POINTER = CYCLE_W'(1);
  localparam cycle_t CYCLE_COMPARE = CYCLE_W'(2);
  localparam cycle_t CYCLE_RANK = CYCLE_W'(3);
  localparam cycle_t CYCLE_TREE = CYCLE_W'(4);
  localparam cycle_t CYCLE_ROOT = CYCLE_W'(5);
  localparam cycle_t CYCLE_COUNT = CYCLE_W'(6);
  localparam cycle_t CYCLE_WINDOW = CYCLE_W'(7);
  localparam cycle_t CYCLE_PICK = CYCLE_W'(8);
  localparam bit GRANT_REGISTERED = MERGE_CYCLE > int'(CYCLE_PICK);

  logic   running;
  cycle_t cycle;
  logic   boundary_stage;
  logic   pointer_stage;
  logic   compare_stage;
  logic   rank_stage;
  logic   tree_stage;
  logic   root_stage;
  logic   count_stage;
  logic   window_stage;
  logic   pick_stage;

  assign running        = slot_all_timebase.running;
  assign cycle          = slot_all_timebase.cycle;
  assign boundary_stage = running && slot_all_timebase.start;
  assign pointer_stage  = running && (cycle == CYCLE_POINTER);
  assign compare_stage  = running && (cycle == CYCLE_COMPARE);
  assign rank_stage     = running && (cycle == CYCLE_RANK);
  assign tree_stage     = running && (cycle == CYCLE_TREE);
  assign root_stage     = running && (cycle == CYCLE_ROOT);
  assign count_stage    = running && (cycle == CYCLE_COUNT);
  assign window_stage   = running && (cycle == CYCLE_WINDOW);
  assign pick_stage     = running && (cycle == CYCLE_PICK);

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
  // Compare and rank (c2, c3)
  // ---------------------------------------------------------------------------
  logic [PORTS-1:0][PORT_W-1:0] rank;

  lx_mcsel_rank u_rank (
      .clk          (clk),
      .rst_n        (rst_n),
      .compare_stage(compare_stage),
      .rank_stage   (rank_stage),
      .request      (mcib_mcsel_request),
      .pointer_above(rotate_above_q),
      .rank         (rank)
  );

  // ---------------------------------------------------------------------------
  // Roots and pick per output (c4, c5, c7, c8)
  // ---------------------------------------------------------------------------
  port_vec_t                         request_valid;
  port_vec_t                         root_valid;
  logic      [PORTS-1:0][PORT_W-1:0] root_rank;
  port_vec_t                         rank_weighted;
  port_vec_t                         opi_after;

  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      request_valid[port] = mcib_mcsel_request[port].valid;
    end
  end

  for (genvar output_port = 0; output_port < PORTS; output_port++) begin : g_pick
    port_vec_t column;

    always_comb begin
      for (int input_port = 0; input_port < PORTS; input_port++) begin
        column[input_port] = mcib_mcsel_request[input_port].valid &&
            mcib_mcsel_request[input_port].request[output_port];
      end
    end

    lx_mcsel_pick #(
        .GRANT_REGISTERED(GRANT_REGISTERED)
    ) u_pick (
        .clk           (clk),
        .rst_n         (rst_n),
        .tree_stage    (tree_stage),
        .root_stage    (root_stage),
        .weighted_stage(window_stage),
        .pick_stage    (pick_stage),
        .column        (column),
        .rank          (rank),
        .rank_weighted (rank_weighted),
        .pointer_after (opi_after),
        .root_valid    (root_valid[output_port]),
        .root_rank     (root_rank[output_port]),
        .grant         (mcsel_merge_grant[output_port])
    );
  end

  // ---------------------------------------------------------------------------
  // Threshold and output pointer index (c5 to c7)
  // ---------------------------------------------------------------------------
  lx_mcsel_threshold u_threshold (
      .clk            (clk),
      .rst_n          (rst_n),
      .effective_stage(root_stage),
      .count_stage    (count_stage),
      .window_stage   (window_stage),
      .root_valid     (root_valid),
      .root_rank      (root_rank),
      .request_valid  (request_valid),
      .rank           (rank),
      .iterations     (iterations_q),
      .rotate_after   (rotate_after_q),
      .rank_weighted  (rank_weighted),
      .pointer_after  (opi_after)
  );

endmodule
