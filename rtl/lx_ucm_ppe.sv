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

  // ---------------------------------------------------------------------------
  // Lowest set bit, through a log-depth prefix OR
  // ---------------------------------------------------------------------------
  function automatic logic [SPAN-1:0] position_mask(input int unsigned index_bit);
    logic [SPAN-1:0] mask;
    for (int position = 0; position < SPAN; position++) begin
      mask[position] = ((position >> index_bit) & 1) == 1;
    end
    return mask;
  endfunction

  function automatic logic [SPAN-1:0] lowest_set(input logic [SPAN-1:0] vector);
    logic [SPAN-1:0] seen;
    seen = vector;
    for (int level = 0; level < INDEX_W; level++) begin
      seen = seen | (seen << (1 << level));
    end
    return vector & ~(seen << 1);
  endfunction

  function automatic logic [INDEX_W-1:0] encode(input logic [SPAN-1:0] onehot);
    logic [INDEX_W-1:0] index;
    for (int index_bit = 0; index_bit < INDEX_W; index_bit++) begin
      index[index_bit] = |(onehot & position_mask(index_bit));
    end
    return index;
  endfunction

  // ---------------------------------------------------------------------------
  // Double priority encoder
  // ---------------------------------------------------------------------------
  // The caller masks the upper half with its pointer
  logic [SPAN-1:0] upper_lowest;
  logic [SPAN-1:0] wrap_lowest;
  logic            upper_any;

  assign upper_lowest = lowest_set(SPAN'(request_upper));
  assign wrap_lowest  = lowest_set(SPAN'(request));
  assign upper_any    = |request_upper;

  assign grant_valid  = |request;
  assign grant_index  = upper_any ? encode(upper_lowest) : encode(wrap_lowest);
  assign grant_onehot = WIDTH'(upper_any ? upper_lowest : wrap_lowest);

endmodule
