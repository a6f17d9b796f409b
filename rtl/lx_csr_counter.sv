// =============================================================================
// lx_csr_counter.sv : saturating event counter with pipelined popcount
// =============================================================================

module lx_csr_counter
  import lx_pkg::*;
#(
    parameter int unsigned EVENT_W = PORTS
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic  [EVENT_W-1:0] event_vec,
    input  logic                clear,
    output word_t               count,
    output logic                seen
);

  localparam int unsigned SUM_W = $clog2(EVENT_W + 1);

  // ---------------------------------------------------------------------------
  // Stage 1: capture events
  // ---------------------------------------------------------------------------
  logic [EVENT_W-1:0] event_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_q <= '0;
    end else begin
      event_q <= event_vec;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: popcount
  // ---------------------------------------------------------------------------
  logic [SUM_W-1:0] sum_d;
  logic [SUM_W-1:0] sum_q;

  always_comb begin
    sum_d = '0;
    for (int index = 0; index < EVENT_W; index++) begin
      sum_d = sum_d + SUM_W'(event_q[index]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_q <= '0;
    end else begin
      sum_q <= sum_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: saturating accumulate
  // ---------------------------------------------------------------------------
  logic [WORD_W:0] total;

  assign total = {1'b0, count} + (WORD_W + 1)'(sum_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= '0;
    end else if (clear) begin
      count <= '0;
    end else if (sum_q != '0) begin
      count <= total[WORD_W] ? '1 : total[WORD_W-1:0];
    end
  end

  assign seen = (sum_q != '0);

endmodule
