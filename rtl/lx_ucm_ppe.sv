// =============================================================================
// lx_ucm_ppe.sv : round-robin programmable priority encoder
// =============================================================================

module lx_ucm_ppe #(
    parameter  int unsigned WIDTH   = 64,
    localparam int unsigned INDEX_W = (WIDTH > 1) ? $clog2(WIDTH) : 1
) (
    input  logic [  WIDTH-1:0] request,
    input  logic [INDEX_W-1:0] pointer,
    output logic               grant_valid,
    output logic [INDEX_W-1:0] grant_index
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

  function automatic logic [INDEX_W-1:0] first_set(input logic [SPAN-1:0] vector);
    logic [   SPAN-1:0] seen;
    logic [   SPAN-1:0] lowest;
    logic [INDEX_W-1:0] index;
    seen = vector;
    for (int level = 0; level < INDEX_W; level++) begin
      seen = seen | (seen << (1 << level));
    end
    lowest = vector & ~(seen << 1);
    for (int index_bit = 0; index_bit < INDEX_W; index_bit++) begin
      index[index_bit] = |(lowest & position_mask(index_bit));
    end
    return index;
  endfunction

  // ---------------------------------------------------------------------------
  // Thermometer mask from the pointer
  // ---------------------------------------------------------------------------
  logic [SPAN-1:0] request_full;
  logic [SPAN-1:0] request_upper;

  assign request_full  = SPAN'(request);
  assign request_upper = request_full & ({SPAN{1'b1}} << pointer);

  // ---------------------------------------------------------------------------
  // Double priority encoder
  // ---------------------------------------------------------------------------
  logic [INDEX_W-1:0] upper_index;
  logic [INDEX_W-1:0] wrap_index;

  assign upper_index = first_set(request_upper);
  assign wrap_index  = first_set(request_full);
  assign grant_valid = |request_full;
  assign grant_index = (|request_upper) ? upper_index : wrap_index;

endmodule
