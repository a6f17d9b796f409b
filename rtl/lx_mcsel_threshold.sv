// =============================================================================
// lx_mcsel_threshold.sv : effective ranks, threshold and OPI window
// =============================================================================

module lx_mcsel_threshold
  import lx_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               effective_stage,
    input  logic                               count_stage,
    input  logic                               window_stage,
    input  port_vec_t                          root_valid,
    input  logic      [ PORTS-1:0][PORT_W-1:0] root_rank,
    input  port_vec_t                          request_valid,
    input  logic      [ PORTS-1:0][PORT_W-1:0] rank,
    input  logic      [MC_J_W-1:0]             iterations,
    input  port_vec_t                          rotate_after,
    output port_vec_t                          rank_weighted,
    output port_vec_t                          pointer_after
);

  localparam int unsigned BLOCK = 8;
  localparam int unsigned BLOCKS = (PORTS + BLOCK - 1) / BLOCK;
  localparam int unsigned LOCAL_W = $clog2(BLOCK + 1);
  localparam int unsigned RANKS = 1 << PORT_W;

  // ---------------------------------------------------------------------------
  // Effective ranks (c5)
  // ---------------------------------------------------------------------------
  port_vec_t effective;
  port_vec_t effective_q;

  // Ranks at the root of an output
  always_comb begin
    effective = '0;
    for (int rank_value = 0; rank_value < PORTS; rank_value++) begin
      for (int output_port = 0; output_port < PORTS; output_port++) begin
        effective[rank_value] = effective[rank_value] ||
            (root_valid[output_port] && (root_rank[output_port] == PORT_W'(rank_value)));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      effective_q <= '0;
    end else if (effective_stage) begin
      effective_q <= effective;
    end
  end

  // ---------------------------------------------------------------------------
  // Effective ranks ahead of each rank (c6)
  // ---------------------------------------------------------------------------
  logic      [BLOCKS*BLOCK-1:0]                           effective_padded;
  logic      [      BLOCKS-1:0][LOCAL_W-1:0]              block_total;
  logic      [      BLOCKS-1:0][ MC_J_W-1:0]              block_before;
  logic      [      BLOCKS-1:0][  BLOCK-1:0][LOCAL_W-1:0] local_before;
  logic      [      MC_J_W-1:0]                           effective_total;
  logic      [       PORTS-1:0]                           weighted_d;
  logic                                                   weighted_end;
  port_vec_t                                              threshold_d;
  port_vec_t                                              threshold_q;

  assign effective_padded = (BLOCKS * BLOCK)'(effective_q);

  // Counts are formed in blocks of eight and offset by the blocks below, which
  // keeps the stage two small adds deep instead of a 64-bit prefix chain.
  always_comb begin
    for (int block = 0; block < BLOCKS; block++) begin
      logic [LOCAL_W-1:0] count;
      count = '0;
      for (int position = 0; position < BLOCK; position++) begin
        local_before[block][position] = count;
        count = count + LOCAL_W'(effective_padded[block*BLOCK+position]);
      end
      block_total[block] = count;
    end

    for (int block = 0; block < BLOCKS; block++) begin
      block_before[block] = '0;
      for (int below = 0; below < block; below++) begin
        block_before[block] = block_before[block] + MC_J_W'(block_total[below]);
      end
    end

    effective_total = block_before[BLOCKS-1] + MC_J_W'(block_total[BLOCKS-1]);
    weighted_end    = effective_total < iterations;

    for (int rank_value = 0; rank_value < PORTS; rank_value++) begin
      weighted_d[rank_value] = (block_before[rank_value/BLOCK] +
          MC_J_W'(local_before[rank_value/BLOCK][rank_value%BLOCK])) < iterations;
    end
  end

  // Last weighted rank T
  always_comb begin
    for (int rank_value = 0; rank_value < PORTS; rank_value++) begin
      if (rank_value == PORTS - 1) begin
        threshold_d[rank_value] = weighted_d[rank_value] && !weighted_end;
      end else begin
        threshold_d[rank_value] = weighted_d[rank_value] && !weighted_d[rank_value+1];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rank_weighted <= '0;
      threshold_q   <= '0;
    end else if (count_stage) begin
      rank_weighted <= weighted_d;
      threshold_q   <= threshold_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Output pointer index and its window (c7)
  // ---------------------------------------------------------------------------
  logic      [PORTS-1:0][PORT_W-1:0] window_rank_q;
  logic      [RANKS-1:0]             threshold_padded;
  port_vec_t                         opi_onehot;

  // The ranks are copied at c6 so that the window starts at its own flops and
  // not at the rank register, which also loads every pick tree. The copy uses
  // the count enable because one with the rank enable would be merged back.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_rank_q <= '0;
    end else if (count_stage) begin
      window_rank_q <= rank;
    end
  end

  assign threshold_padded = RANKS'(threshold_q);

  // One-hot OPI
  always_comb begin
    for (int input_port = 0; input_port < PORTS; input_port++) begin
      opi_onehot[input_port] = request_valid[input_port] &&
          threshold_padded[window_rank_q[input_port]];
    end
  end

  // Window after the OPI or rp
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pointer_after <= '0;
    end else if (window_stage) begin
      pointer_after <= (threshold_q != '0) ? above_lowest(opi_onehot) : rotate_after;
    end
  end

endmodule
