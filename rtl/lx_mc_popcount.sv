// =============================================================================
// lx_mc_popcount.sv : balanced population count tree
// =============================================================================

module lx_mc_popcount #(
    parameter int unsigned WIDTH   = 64,
    parameter int unsigned COUNT_W = 7
) (
    input  logic [  WIDTH-1:0] bits,
    output logic [COUNT_W-1:0] count
);

  localparam int unsigned LEVELS = (WIDTH > 1) ? $clog2(WIDTH) : 1;
  localparam int unsigned LEAVES = 1 << LEVELS;

  // ---------------------------------------------------------------------------
  // Pairwise adder tree
  // ---------------------------------------------------------------------------
  // The sums are kept COUNT_W wide and trimmed by synthesis, because the upper
  // bits of every level are known to be zero from the leaves.
  always_comb begin
    logic [LEAVES-1:0][COUNT_W-1:0] sums;
    sums = '0;
    for (int leaf = 0; leaf < WIDTH; leaf++) begin
      sums[leaf] = COUNT_W'(bits[leaf]);
    end
    for (int level = 1; level <= LEVELS; level++) begin
      for (int node = 0; node < (LEAVES >> level); node++) begin
        sums[node] = sums[2*node] + sums[2*node+1];
      end
    end
    count = sums[0];
  end

endmodule
