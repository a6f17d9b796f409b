// =============================================================================
// lx_formal_timebase.sv : free slot timebase and reset for proofs
// =============================================================================

module lx_formal_timebase
  import lx_pkg::*;
(
    input  logic               clk,
    input  logic               start_request,
    input  logic         [1:0] length_choice,
    output logic               rst_n,
    output lx_timebase_t       timebase,
    output lx_timebase_t       ahead
);

  // ---------------------------------------------------------------------------
  // Reset for the first cycle only
  // ---------------------------------------------------------------------------
  // The initial value is the formal tool's first state, never a design value.
  logic reset_done_q = 1'b0;

  always_ff @(posedge clk) begin
    reset_done_q <= 1'b1;
  end

  assign rst_n = reset_done_q;

  // ---------------------------------------------------------------------------
  // Slot counter
  // ---------------------------------------------------------------------------
  // A stopped slot may be cut short by the sync pulse that starts the
  // scheduler. A running slot is S - 1, S or S + 1 cycles long.
  localparam int unsigned LONGEST = SLOT_CYCLES + 1;

  cycle_t cycle_q;
  cycle_t length_q;
  logic   running_q;
  slot_t  slot_q;
  cycle_t length_next;
  logic   boundary_next;

  always_comb begin
    unique case (length_choice)
      2'd0:    length_next = CYCLE_W'(SLOT_CYCLES - 1);
      2'd1:    length_next = CYCLE_W'(SLOT_CYCLES + 1);
      default: length_next = CYCLE_W'(SLOT_CYCLES);
    endcase
  end

  assign boundary_next = (cycle_q == length_q - 1'b1) || (!running_q && start_request);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q   <= '0;
      length_q  <= CYCLE_W'(SLOT_CYCLES);
      running_q <= 1'b0;
      slot_q    <= '0;
    end else if (boundary_next) begin
      cycle_q   <= '0;
      length_q  <= (running_q || start_request) ? length_next : CYCLE_W'(SLOT_CYCLES);
      running_q <= running_q || start_request;
      slot_q    <= running_q ? slot_q + 1'b1 : '0;
    end else begin
      cycle_q <= cycle_q + 1'b1;
    end
  end

  assign timebase.running = running_q;
  assign timebase.start   = (cycle_q == '0);
  assign timebase.last    = boundary_next;
  assign timebase.cycle   = cycle_q;
  assign timebase.slot    = slot_q;

  // Next-cycle view; its last holds while the next cycle runs
  cycle_t length_ahead;

  assign length_ahead  = !boundary_next ? length_q
                       : (running_q || start_request) ? length_next : CYCLE_W'(SLOT_CYCLES);
  assign ahead.running = boundary_next ? (running_q || start_request) : running_q;
  assign ahead.start = boundary_next;
  assign ahead.cycle = boundary_next ? '0 : cycle_q + 1'b1;
  assign ahead.last = (ahead.cycle == length_ahead - 1'b1);
  assign ahead.slot = !boundary_next ? slot_q : running_q ? slot_q + 1'b1 : '0;

  // ---------------------------------------------------------------------------
  // Timebase invariants
  // ---------------------------------------------------------------------------
  // These hold by construction and strengthen the induction step.
  always_comb begin
    if (rst_n) begin
      assert (cycle_q < length_q);
      assert (length_q >= CYCLE_W'(SLOT_CYCLES - 1));
      assert (length_q <= CYCLE_W'(LONGEST));
      assert (running_q || (length_q == CYCLE_W'(SLOT_CYCLES)));
    end
  end

endmodule
