// =============================================================================
// lx_stage_strobe.sv : registered stage strobe copies
// =============================================================================

module lx_stage_strobe
  import lx_pkg::*;
#(
    parameter int unsigned COPIES  = 1,
    parameter int unsigned CYCLE   = 0,
    parameter bit          AT_LAST = 1'b0
) (
    input  logic                      clk,
    input  logic                      rst_n,
    // Only running, last and cycle are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  lx_timebase_t              slot_all_ahead,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic         [COPIES-1:0] stage_q
);

  logic stage_next;

  assign stage_next = slot_all_ahead.running
                    && (AT_LAST ? slot_all_ahead.last : (slot_all_ahead.cycle == cycle_t'(CYCLE)));

  // Each copy is kept, so synthesis does not merge the flops of a group back
  // into one driver.
  for (genvar copy = 0; copy < COPIES; copy++) begin : g_copy
    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stage_q[copy] <= 1'b0;
      end else begin
        stage_q[copy] <= stage_next;
      end
    end
  end

endmodule
