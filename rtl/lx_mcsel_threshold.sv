// =============================================================================
// lx_mcsel_threshold.sv : effective ranks, threshold and OPI window
// =============================================================================

module lx_mcsel_threshold
  import lx_pkg::*;
#(
    parameter int unsigned ROOTS             = PORTS,
    parameter bit          WINDOW_REGISTERED = 1'b1
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               effective_stage,
    input  logic                               count_stage,
    // The window strobe is not needed where the window is not registered
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                               window_stage,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      [ ROOTS-1:0]             root_valid,
    input  logic      [ ROOTS-1:0][PORT_W-1:0] root_rank,
    input  port_vec_t                          request_valid,
    input  logic      [ PORTS-1:0][PORT_W-1:0] rank,
    input  logic      [MC_J_W-1:0]             iterations,
    input  port_vec_t                          rotate_after,
    output port_vec_t                          rank_weighted_q,
    output port_vec_t                          pointer_after
);

  localparam int unsigned BLOCK = 8;
  localparam int unsigned BLOCKS = (PORTS + BLOCK - 1) / BLOCK;
  localparam int unsigned LOCAL_W = $clog2(BLOCK);
  localparam int unsigned SUM_W = MC_J_W + 1;
  localparam int unsigned PAIRS = BLOCKS * BLOCK / 2;
  localparam int unsigned RANKS = 1 << PORT_W;
  // Where the window is registered each group of inputs looks up T in a copy
  // of its own, because one register would drive every lookup through a long
  // buffer chain. At S = 10 T selects one holder index, so one copy serves.
  localparam int unsigned THRESHOLD_COPIES = WINDOW_REGISTERED ? STROBE_COPIES : 1;

  // ---------------------------------------------------------------------------
  // Effective ranks (c5, c6 at S >= 12)
  // ---------------------------------------------------------------------------
  port_vec_t                         effective;
  port_vec_t                         effective_q;
  logic      [BLOCKS*BLOCK-1:0]      effective_padded;
  logic      [       PAIRS-1:0][1:0] pair_total;
  logic      [       PAIRS-1:0][1:0] pair_total_q;
  logic      [       SUM_W-1:0]      count_offset_q;

  // Ranks at the root of an output
  always_comb begin
    effective = '0;
    for (int rank_value = 0; rank_value < PORTS; rank_value++) begin
      for (int root = 0; root < ROOTS; root++) begin
        effective[rank_value] = effective[rank_value] ||
            (root_valid[root] && (root_rank[root] == PORT_W'(rank_value)));
      end
    end
  end

  // Effective ranks are also counted in pairs, which halves the later sums
  assign effective_padded = (BLOCKS * BLOCK)'(effective);

  always_comb begin
    for (int pair = 0; pair < PAIRS; pair++) begin
      pair_total[pair] = {1'b0, effective_padded[2*pair]} + {1'b0, effective_padded[2*pair+1]};
    end
  end

  // The count of effective ranks is offset by 2^MC_J_W - j, so that a count
  // below j is a sum whose top bit is clear and no compare with j is needed.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      effective_q    <= '0;
      pair_total_q   <= '0;
      count_offset_q <= SUM_W'(1 << MC_J_W);
    end else if (effective_stage) begin
      effective_q    <= effective;
      pair_total_q   <= pair_total;
      count_offset_q <= SUM_W'(1 << MC_J_W) - SUM_W'(iterations);
    end
  end

  // ---------------------------------------------------------------------------
  // Weighted ranks and threshold (c6, c7 at S >= 12)
  // ---------------------------------------------------------------------------
  logic      [    BLOCKS*BLOCK-1:0]                         counted_padded;
  logic      [            BLOCKS:0][SUM_W-1:0]              block_base;
  logic      [          BLOCKS-1:0][BLOCK-1:0][LOCAL_W-1:0] local_before;
  logic      [      BLOCKS*BLOCK:0]                         weighted_all;
  port_vec_t                                                weighted_d;
  port_vec_t                                                threshold_d;
  port_vec_t [THRESHOLD_COPIES-1:0]                         threshold_q;

  // Rank BLOCK * block + position is weighted when the offset count of the
  // blocks below plus the local count stays under 2^MC_J_W. The local count
  // is at most BLOCK - 1, so only the low bits of the base are added to it.
  function automatic logic under_limit(input logic [SUM_W-1:0] base,
                                       input logic [LOCAL_W-1:0] local_count);
    return !base[SUM_W-1] && !((&base[SUM_W-2:LOCAL_W]) && (local_count > ~base[LOCAL_W-1:0]));
  endfunction

  assign counted_padded = (BLOCKS * BLOCK)'(effective_q);

  // Each sum is written from its top operand down, so that no two sums share
  // a partial sum and each one maps to its own carry-save tree.
  always_comb begin
    for (int block = 0; block <= BLOCKS; block++) begin
      logic [SUM_W-1:0] sum;
      sum = '0;
      for (int below = block * BLOCK / 2 - 1; below >= 0; below--) begin
        sum = sum + SUM_W'(pair_total_q[below]);
      end
      block_base[block] = sum + count_offset_q;
    end

    for (int block = 0; block < BLOCKS; block++) begin
      for (int position = 0; position < BLOCK; position++) begin
        logic [LOCAL_W-1:0] count;
        count = '0;
        for (int earlier = position - 1; earlier >= 0; earlier--) begin
          count = count + LOCAL_W'(counted_padded[block*BLOCK+earlier]);
        end
        local_before[block][position] = count;
      end
    end

    for (int block = 0; block < BLOCKS; block++) begin
      for (int position = 0; position < BLOCK; position++) begin
        weighted_all[block*BLOCK+position] =
            under_limit(block_base[block], local_before[block][position]);
      end
    end
    weighted_all[BLOCKS*BLOCK] = !block_base[BLOCKS][SUM_W-1];
  end

  // Last weighted rank T
  always_comb begin
    for (int rank_value = 0; rank_value < PORTS; rank_value++) begin
      weighted_d[rank_value]  = weighted_all[rank_value];
      threshold_d[rank_value] = weighted_all[rank_value] && !weighted_all[rank_value+1];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rank_weighted_q <= '0;
    end else if (count_stage) begin
      rank_weighted_q <= weighted_d;
    end
  end

  // Threshold copies
  for (genvar group = 0; group < THRESHOLD_COPIES; group++) begin : g_threshold
    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        threshold_q[group] <= '0;
      end else if (count_stage) begin
        threshold_q[group] <= threshold_d;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Output pointer index and its window (c7, c8 at S >= 12)
  // ---------------------------------------------------------------------------
  // The OPI is the valid requester whose rank is T. Valid requesters hold
  // distinct ranks and T is the rank of a root, so exactly one holds it.
  // Without T the window is the one after rp.
  if (WINDOW_REGISTERED) begin : g_window_register
    logic      [           PORTS-1:0][PORT_W-1:0] window_rank_q;
    logic      [THRESHOLD_COPIES-1:0][ RANKS-1:0] threshold_padded;
    port_vec_t                                    opi_onehot;
    port_vec_t                                    window;
    port_vec_t                                    pointer_after_q;

    // The ranks are copied with the threshold so that the window starts at
    // its own flops and not at the rank register, which also loads every pick
    // tree. The copy uses the count enable because one with the rank enable
    // would be merged back.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        window_rank_q <= '0;
      end else if (count_stage) begin
        window_rank_q <= rank;
      end
    end

    always_comb begin
      for (int group = 0; group < THRESHOLD_COPIES; group++) begin
        threshold_padded[group] = RANKS'(threshold_q[group]);
      end
    end

    // One-hot OPI
    always_comb begin
      for (int input_port = 0; input_port < PORTS; input_port++) begin
        opi_onehot[input_port] = request_valid[input_port] &&
            threshold_padded[input_port/STROBE_GROUP][window_rank_q[input_port]];
      end
    end

    assign window = (threshold_q[0] != '0) ? above_lowest(opi_onehot) : rotate_after;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pointer_after_q <= '0;
      end else if (window_stage) begin
        pointer_after_q <= window;
      end
    end

    assign pointer_after = pointer_after_q;
  end else begin : g_window_direct
    // At S = 10 the round-robin search runs on the window in c7, so the
    // window leaves unregistered and starts at flops alone. The valid
    // requester of every rank is found in c6, beside the count of T, and c7
    // only selects the holder of T and decodes its index.
    logic      [PORTS-1:0][PORT_W-1:0] holder_d;
    logic      [PORTS-1:0][PORT_W-1:0] holder_q;
    port_t                             opi;
    port_vec_t                         opi_above;

    always_comb begin
      for (int rank_value = 0; rank_value < PORTS; rank_value++) begin
        holder_d[rank_value] = '0;
        for (int input_port = 0; input_port < PORTS; input_port++) begin
          holder_d[rank_value] = holder_d[rank_value] | ({PORT_W{request_valid[input_port] &&
              (rank[input_port] == PORT_W'(rank_value))}} & PORT_W'(input_port));
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        holder_q <= '0;
      end else if (count_stage) begin
        holder_q <= holder_d;
      end
    end

    always_comb begin
      opi = '0;
      for (int rank_value = 0; rank_value < PORTS; rank_value++) begin
        opi = opi | ({PORT_W{threshold_q[0][rank_value]}} & holder_q[rank_value]);
      end
      for (int input_port = 0; input_port < PORTS; input_port++) begin
        opi_above[input_port] = port_t'(input_port) > opi;
      end
    end

    assign pointer_after = (threshold_q[0] != '0) ? opi_above : rotate_after;
  end

endmodule
