// =============================================================================
// lx_ucm_ppe.sv : round-robin programmable priority encoder
// =============================================================================

module lx_ucm_ppe #(
    parameter  int unsigned WIDTH   = 64,
    localparam int unsigned INDEX_W = (WIDTH > 1) ? $clog2(WIDTH) : 1
) (
    input  logic [  WIDTH-1:0] request,
    input  logic [  WIDTH-1:0] request_upper,
    output logic               grant_valid,
    output logic [INDEX_W-1:0] grant_index,
    output logic [  WIDTH-1:0] grant_onehot
);

  localparam int unsigned SPAN = 1 << INDEX_W;

  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [SPAN-1:0] span_t;

  // ---------------------------------------------------------------------------
  // Tree of subtree valid bits
  // ---------------------------------------------------------------------------
  // Level k holds one bit per aligned block of 2^k positions. A binary tree
  // keeps every net at a fanout of two, where a flat prefix OR left synthesis
  // with wide buffer trees.
  function automatic span_t [INDEX_W:0] block_valid(input span_t vector);
    span_t [INDEX_W:0] valid;
    valid    = '0;
    valid[0] = vector;
    for (int level = 1; level <= INDEX_W; level++) begin
      for (int node = 0; node < (SPAN >> level); node++) begin
        valid[level][node] = valid[level-1][2*node] | valid[level-1][2*node+1];
      end
    end
    return valid;
  endfunction

  // Index of the lowest set bit, chosen pairwise up the tree
  function automatic index_t first_index(input span_t [INDEX_W:0] valid);
    index_t [SPAN-1:0] index;
    index = '0;
    for (int level = 0; level < INDEX_W; level++) begin
      for (int node = 0; node < (SPAN >> (level + 1)); node++) begin
        index[node] = valid[level][2*node] ? index[2*node]
                                           : (index[2*node+1] | index_t'(1 << level));
      end
    end
    return index[0];
  endfunction

  // A position is the lowest set bit when no block to its left is set
  function automatic span_t first_onehot(input span_t [INDEX_W:0] valid);
    span_t onehot;
    for (int position = 0; position < SPAN; position++) begin
      onehot[position] = valid[0][position];
      for (int level = 0; level < INDEX_W; level++) begin
        if (((position >> level) & 1) == 1) begin
          onehot[position] = onehot[position] && !valid[level][(position>>level)-1];
        end
      end
    end
    return onehot;
  endfunction

  // ---------------------------------------------------------------------------
  // Double priority encoder
  // ---------------------------------------------------------------------------
  // The caller masks the upper half with its pointer, so that the thermometer
  // decode runs beside the class select instead of after it.
  span_t [INDEX_W:0] upper_valid;
  span_t [INDEX_W:0] wrap_valid;
  logic              upper_any;

  assign upper_valid  = block_valid(SPAN'(request_upper));
  assign wrap_valid   = block_valid(SPAN'(request));
  assign upper_any    = upper_valid[INDEX_W][0];

  assign grant_valid  = wrap_valid[INDEX_W][0];
  assign grant_index  = upper_any ? first_index(upper_valid) : first_index(wrap_valid);
  assign grant_onehot = WIDTH'(upper_any ? first_onehot(upper_valid) : first_onehot(wrap_valid));

endmodule
