// =============================================================================
// lx_sync.sv : two-flop synchronizer
// =============================================================================

module lx_sync #(
    parameter int unsigned             WIDTH       = 1,
    parameter logic        [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [WIDTH-1:0] async_data,
    output logic [WIDTH-1:0] sync_data
);

  logic [WIDTH-1:0] first_q;
  logic [WIDTH-1:0] second_q;

  // Each bit is synchronized on its own, so a multi-bit value must be
  // Gray coded or held stable until both flops have settled.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_q  <= RESET_VALUE;
      second_q <= RESET_VALUE;
    end else begin
      first_q  <= async_data;
      second_q <= first_q;
    end
  end

  assign sync_data = second_q;

endmodule
