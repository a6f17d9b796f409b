// =============================================================================
// lx_voq_bank_chk.sv : VOQ bank schedule and flag assertions
// =============================================================================

module lx_voq_bank_chk
  import lx_pkg::*;
#(
    parameter int unsigned MEMBERS   = 2,
    parameter int unsigned DEPTH     = 2 * PORTS,
    parameter int unsigned ADDRESS_W = 7
) (
    input logic                         clk,
    input logic                         rst_n,
    // Only running, start and cycle of the timebase are checked.
    /* verilator lint_off UNUSEDSIGNAL */
    input lx_timebase_t                 slot_all_timebase,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                         clear_enable,
    input logic                         read_enable,
    input logic                         write_valid_q,
    input logic                         ram_write_enable,
    input logic         [ADDRESS_W-1:0] ram_write_address,
    input voq_row_t     [  MEMBERS-1:0] nonzero_q,
    input voq_row_t     [  MEMBERS-1:0] two_or_more_q
);

  localparam int unsigned LAST_WRITE = 8;

  // Entries written in the current slot
  logic [DEPTH-1:0] written_q;
  logic             repeated;

  assign repeated = write_valid_q && written_q[ram_write_address];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q <= '0;
    end else if (slot_all_timebase.start) begin
      written_q <= '0;
    end else if (write_valid_q) begin
      written_q[ram_write_address] <= 1'b1;
    end
  end

  // ---- Schedule -----------------------------------------------------------------
  a_read_window :
  assert property (@(posedge clk) disable iff (!rst_n)
                   read_enable |-> (slot_all_timebase.running
                                    && (slot_all_timebase.cycle < cycle_t'(LAST_WRITE))));

  a_write_window :
  assert property (@(posedge clk) disable iff (!rst_n)
                   write_valid_q |-> (slot_all_timebase.running
                                      && (slot_all_timebase.cycle >= cycle_t'(1))
                                      && (slot_all_timebase.cycle <= cycle_t'(LAST_WRITE))));

  a_write_by_deadline :
  assert property (@(posedge clk) disable iff (!rst_n)
                   write_valid_q |-> (slot_all_timebase.cycle <= cycle_t'(SLOT_CYCLES - 2)));

  a_clear_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
                   clear_enable |-> !write_valid_q && !read_enable);

  a_address_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ram_write_enable |-> (32'(ram_write_address) < DEPTH));

  a_one_write_per_entry :
  assert property (@(posedge clk) disable iff (!rst_n) !repeated);

  // ---- Flags --------------------------------------------------------------------
  a_flag_order :
  assert property (@(posedge clk) disable iff (!rst_n) (two_or_more_q & ~nonzero_q) == '0);

endmodule

bind lx_voq_bank lx_voq_bank_chk #(
    .MEMBERS  (MEMBERS),
    .DEPTH    (DEPTH),
    .ADDRESS_W(ADDRESS_W)
) u_lx_voq_bank_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .slot_all_timebase(slot_all_timebase),
    .clear_enable     (clear_enable),
    .read_enable      (read_enable),
    .write_valid_q    (write_valid_q),
    .ram_write_enable (ram_write_enable),
    .ram_write_address(ram_write_address),
    .nonzero_q        (nonzero_q),
    .two_or_more_q    (two_or_more_q)
);
