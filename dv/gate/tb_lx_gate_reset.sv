// =============================================================================
// tb_lx_gate_reset.sv : X-start reset check of the gate netlist
// =============================================================================

`timescale 1ns / 1ps

module tb_lx_gate_reset;

  import lx_pkg::*;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  // Every output is checked from CHECK_FROM rising edges after rst_n falls. One edge lets an
  // output flop without reset load its reset-state value, the second is margin.
  localparam int RESET_CYCLES = 16;
  localparam int CHECK_FROM = 2;
  localparam int INIT_CYCLES = 2 + 2 * PORTS + 1;
  localparam int IDLE_SLOTS = 8;
  localparam int RUN_CYCLES = RESET_CYCLES + INIT_CYCLES + IDLE_SLOTS * SLOT_CYCLES;
  localparam int MAX_REPORTS = 20;

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  logic                      clk = 1'b0;
  logic                      rst_n = 1'b0;
  logic                      slot_sync = 1'b0;
  logic [  PORTS*WORD_W-1:0] ctl_word = {PORTS{IDLE_WORD}};
  logic [  PORTS*WORD_W-1:0] gnt_word;
  logic [PORTS*WIRE_PORT_W-1:0] xcfg_select;
  logic [         PORTS-1:0] xcfg_parity;
  logic                      xcfg_valid;
  logic [        WORD_W-1:0] apb_prdata;
  logic                      apb_pready;
  logic                      apb_pslverr;
  logic                      irq;

  lx_top u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .slot_sync_i  (slot_sync),
      .ctl_word_i   (ctl_word),
      .gnt_word_o   (gnt_word),
      .xcfg_select_o(xcfg_select),
      .xcfg_parity_o(xcfg_parity),
      .xcfg_valid_o (xcfg_valid),
      .apb_psel_i   (1'b0),
      .apb_penable_i(1'b0),
      .apb_pwrite_i (1'b0),
      .apb_paddr_i  ({APB_ADDR_W{1'b0}}),
      .apb_pwdata_i ({WORD_W{1'b0}}),
      .apb_pstrb_i  (4'b0000),
      .apb_pprot_i  (3'b000),
      .apb_prdata_o (apb_prdata),
      .apb_pready_o (apb_pready),
      .apb_pslverr_o(apb_pslverr),
      .irq_o        (irq)
  );

  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Unknown bits
  // ---------------------------------------------------------------------------
  int cycle = 0;
  int errors = 0;
  int first_known = -1;
  bit cycle_known;

  function automatic string phase_name(int at_cycle);
    return (at_cycle <= RESET_CYCLES) ? "reset" : "after release";
  endfunction

  // Reports the lowest unknown bit of one output from CHECK_FROM on and counts it.
  task automatic check_port(input string name, input logic [PORTS*WORD_W-1:0] value,
                            input int width);
    for (int bit_index = 0; bit_index < width; bit_index++) begin
      if (value[bit_index] !== 1'b0 && value[bit_index] !== 1'b1) begin
        cycle_known = 1'b0;
        if (cycle < CHECK_FROM) return;
        errors++;
        if (errors <= MAX_REPORTS) begin
          $display("FAIL cycle %0d (%s): %s bit %0d is %b", cycle, phase_name(cycle), name,
                   bit_index, value[bit_index]);
        end
        return;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  // Outputs are sampled on the falling edge, half a cycle after the flops moved. The cycle
  // count is the number of rising edges since time 0, where rst_n is already low.
  initial begin
    $display("reset check: %0d ports, %0d-cycle slots, rst_n low for %0d cycles", PORTS,
             SLOT_CYCLES, RESET_CYCLES);
    $display("reset check: outputs checked from cycle %0d to %0d", CHECK_FROM, RUN_CYCLES);
    while (cycle < RUN_CYCLES) begin
      @(posedge clk);
      cycle++;
      @(negedge clk);
      cycle_known = 1'b1;
      check_port("gnt_word_o", gnt_word, PORTS * WORD_W);
      check_port("xcfg_select_o", xcfg_select, PORTS * WIRE_PORT_W);
      check_port("xcfg_parity_o", xcfg_parity, PORTS);
      check_port("xcfg_valid_o", xcfg_valid, 1);
      check_port("apb_prdata_o", apb_prdata, WORD_W);
      check_port("apb_pready_o", apb_pready, 1);
      check_port("apb_pslverr_o", apb_pslverr, 1);
      check_port("irq_o", irq, 1);
      if (first_known < 0 && cycle_known) first_known = cycle;
      if (cycle == RESET_CYCLES) rst_n = 1'b1;
    end

    if (first_known >= 0) begin
      $display("reset check: every output known from cycle %0d", first_known);
    end else begin
      $display("reset check: some output is unknown in every cycle");
    end
    if (errors > MAX_REPORTS)
      $display("reset check: %0d more unknown outputs not shown", errors - MAX_REPORTS);
    if (errors == 0) begin
      $display("reset check: PASS");
      $finish(0);
    end else begin
      $display("reset check: FAIL, %0d unknown outputs", errors);
      $fatal(1);
    end
  end

endmodule
