// =============================================================================
// lx_chk_timebase.sv : timebase rebuilt from the ahead view
// =============================================================================

module lx_chk_timebase
  import lx_pkg::*;
(
    input  logic         clk,
    input  logic         rst_n,
    input  lx_timebase_t slot_all_ahead,
    output lx_timebase_t timebase_q,
    output logic         armed_q
);

  // The first cycle after reset holds the reset state, not the ahead view.
  // lx_slot_chk ties the ahead view to the timebase itself.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timebase_q <= TIMEBASE_RESET;
      armed_q    <= 1'b0;
    end else begin
      timebase_q <= slot_all_ahead;
      armed_q    <= 1'b1;
    end
  end

endmodule
