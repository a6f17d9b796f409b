// =============================================================================
// fakeregfile_128x64.sv : simulation model of the ASAP7 register file
// =============================================================================

// The output goes to X on a cycle without a read, to expose any design that
// relies on the macro holding its output.

module fakeregfile_128x64 (
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 6:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  logic [63:0] memory_q[128];

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      memory_q[waddr_in] <= (wdata_in & wmask_in) | (memory_q[waddr_in] & ~wmask_in);
    end
  end

  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= memory_q[raddr_in];
    end else begin
      rdata_out <= 'x;
    end
  end

endmodule
