// =============================================================================
// lx_ram_1r1w.sv : one-read one-write RAM wrapper
// =============================================================================

// A read and a write of one address in the same cycle return the old data.
// The array is not reset and reads X until it has been written.

module lx_ram_1r1w #(
    parameter  int unsigned DEPTH     = 128,
    parameter  int unsigned WIDTH     = 48,
    localparam int unsigned ADDRESS_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                 clk,
    input  logic                 read_enable,
    input  logic [ADDRESS_W-1:0] read_address,
    output logic [    WIDTH-1:0] read_data,
    input  logic                 write_enable,
    input  logic [ADDRESS_W-1:0] write_address,
    input  logic [    WIDTH-1:0] write_data
);

  // ---------------------------------------------------------------------------
  // Implementation select
  // ---------------------------------------------------------------------------
`ifdef LX_RAM_MACRO
  // A tile is smaller than the flops, write enables and read mux of any array
  // past about 600 bits, so arrays over 1,024 bits take tiles.
  localparam int unsigned MACRO_MIN_BITS = 1024;
  localparam bit MACRO_SELECTED = (DEPTH * WIDTH > MACRO_MIN_BITS);
`else
  localparam bit MACRO_SELECTED = 1'b0;
`endif

  // ---------------------------------------------------------------------------
  // Behavioural array
  // ---------------------------------------------------------------------------
  if (!MACRO_SELECTED) begin : g_array
    logic [WIDTH-1:0] memory_q   [DEPTH];
    logic [WIDTH-1:0] read_data_q;

    // Neither the array nor the read register is reset, like the macro tiles
    always_ff @(posedge clk) begin
      if (write_enable) begin
        memory_q[write_address] <= write_data;
      end
    end

    always_ff @(posedge clk) begin
      if (read_enable) begin
        read_data_q <= memory_q[read_address];
      end
    end

    assign read_data = read_data_q;
  end

`ifdef LX_RAM_MACRO
  // ---------------------------------------------------------------------------
  // ASAP7 register-file macro tiles
  // ---------------------------------------------------------------------------
  // The macro library times its output from the read clock alone, so a read
  // and a write of one address in one cycle are taken to return the old data.
  if (MACRO_SELECTED) begin : g_macro
    localparam int unsigned MACRO_DEPTH = 128;
    localparam int unsigned MACRO_WIDTH = 64;
    localparam int unsigned MACRO_ADDRESS_W = $clog2(MACRO_DEPTH);
    localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned WIDE_ADDRESS_W = ROW_W + MACRO_ADDRESS_W;
    localparam int unsigned PADDED_W = COLUMNS * MACRO_WIDTH;

    logic [WIDE_ADDRESS_W-1:0] read_wide_address;
    logic [WIDE_ADDRESS_W-1:0] write_wide_address;
    logic [         ROW_W-1:0] read_row;
    logic [         ROW_W-1:0] write_row;
    logic [      PADDED_W-1:0] write_padded_data;
    // Columns past WIDTH are padding and are never read back.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [      PADDED_W-1:0] row_data           [ROWS];
    /* verilator lint_on UNUSEDSIGNAL */
    logic [         WIDTH-1:0] macro_data;
    logic [         ROW_W-1:0] read_row_q;
    logic                      read_valid_q;
    logic [         WIDTH-1:0] held_data_q;

    // Address split
    assign read_wide_address  = WIDE_ADDRESS_W'(read_address);
    assign write_wide_address = WIDE_ADDRESS_W'(write_address);
    assign read_row           = read_wide_address[WIDE_ADDRESS_W-1-:ROW_W];
    assign write_row          = write_wide_address[WIDE_ADDRESS_W-1-:ROW_W];
    assign write_padded_data  = PADDED_W'(write_data);

    // Tile array
    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        fakeregfile_128x64 u_macro (
            .rclk     (clk),
            .ren_in   (read_enable && (read_row == ROW_W'(row))),
            .raddr_in (read_wide_address[MACRO_ADDRESS_W-1:0]),
            .rdata_out(row_data[row][column*MACRO_WIDTH+:MACRO_WIDTH]),
            .wclk     (clk),
            .wen_in   (write_enable && (write_row == ROW_W'(row))),
            .waddr_in (write_wide_address[MACRO_ADDRESS_W-1:0]),
            .wdata_in (write_padded_data[column*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in ({MACRO_WIDTH{1'b1}})
        );
      end
    end

    // Read row select, not reset because it steers only data
    always_ff @(posedge clk) begin
      if (read_enable) begin
        read_row_q <= read_row;
      end
    end

    assign macro_data = row_data[read_row_q][WIDTH-1:0];

    // Output hold
    // The macro output is not specified to hold after a cycle without a read,
    // so the last read word is kept in flops. The wrapper has no reset input.
    // The valid flop is loaded on every edge, so it is known from the first
    // clock of reset, and the held word is data.
    always_ff @(posedge clk) begin
      read_valid_q <= read_enable;
    end

    always_ff @(posedge clk) begin
      if (read_valid_q) begin
        held_data_q <= macro_data;
      end
    end

    assign read_data = read_valid_q ? macro_data : held_data_q;
  end
`endif

endmodule
