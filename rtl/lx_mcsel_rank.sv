// =============================================================================
// lx_mcsel_rank.sv : pairwise weight compare and input rank
// =============================================================================

module lx_mcsel_rank
  import lx_pkg::*;
(
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  logic           [STROBE_COPIES-1:0]             compare_stage,
    input  logic                                           rank_stage,
    input  lx_mc_request_t [        PORTS-1:0]             request,
    input  port_vec_t                                      pointer_above,
    output logic           [        PORTS-1:0][PORT_W-1:0] rank_q
);

  localparam int unsigned PAIRS = (PORTS * (PORTS - 1)) / 2;

  port_vec_t request_valid;

  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      request_valid[port] = request[port].valid;
    end
  end

  // ---------------------------------------------------------------------------
  // Pairwise compare (c2)
  // ---------------------------------------------------------------------------
  // Only pairs i < k are stored. On equal weights the lower input wins unless
  // the rotating pointer lies in (i, k], which is (i - rp) mod PORTS being less
  // than (k - rp) mod PORTS without a modulo.
  logic [PAIRS-1:0] lower_wins;
  logic [PAIRS-1:0] lower_wins_q;

  always_comb begin
    int pair;
    pair = 0;
    for (int lower = 0; lower < PORTS; lower++) begin
      for (int upper = lower + 1; upper < PORTS; upper++) begin
        lower_wins[pair] = (request[lower].weight > request[upper].weight) ||
            ((request[lower].weight == request[upper].weight) &&
             !(pointer_above[lower] && !pointer_above[upper]));
        pair++;
      end
    end
  end

  // The pairs of each lower input are stored together and load with the
  // compare strobe of that input's group.
  for (genvar lower = 0; lower < PORTS - 1; lower++) begin : g_compare
    localparam int unsigned FIRST = (lower * (2 * PORTS - lower - 1)) / 2;
    localparam int unsigned COUNT = PORTS - 1 - lower;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        lower_wins_q[FIRST+:COUNT] <= '0;
      end else if (compare_stage[lower/STROBE_GROUP]) begin
        lower_wins_q[FIRST+:COUNT] <= lower_wins[FIRST+:COUNT];
      end
    end
  end

  // The valid flags are taken at c2 as well, so that the rank count of c3
  // starts at flops of this unit and not at the request flops of lx_mcib,
  // whose valid also loads every pick column.
  port_vec_t compared_valid_q;

  for (genvar port = 0; port < PORTS; port++) begin : g_valid
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        compared_valid_q[port] <= 1'b0;
      end else if (compare_stage[port/STROBE_GROUP]) begin
        compared_valid_q[port] <= request_valid[port];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Rank (c3)
  // ---------------------------------------------------------------------------
  logic [PORTS-1:0][PORTS-1:0] beaten_by;

  always_comb begin
    int pair;
    pair      = 0;
    beaten_by = '0;
    for (int lower = 0; lower < PORTS; lower++) begin
      for (int upper = lower + 1; upper < PORTS; upper++) begin
        beaten_by[upper][lower] = lower_wins_q[pair] && compared_valid_q[lower];
        beaten_by[lower][upper] = !lower_wins_q[pair] && compared_valid_q[upper];
        pair++;
      end
    end
  end

  for (genvar port = 0; port < PORTS; port++) begin : g_rank
    logic [PORT_W-1:0] rank_d;

    lx_mc_popcount #(
        .WIDTH  (PORTS),
        .COUNT_W(PORT_W)
    ) u_rank_count (
        .bits (beaten_by[port]),
        .count(rank_d)
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rank_q[port] <= '0;
      end else if (rank_stage) begin
        rank_q[port] <= compared_valid_q[port] ? rank_d : '0;
      end
    end
  end

endmodule
