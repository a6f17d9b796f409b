// =============================================================================
// lx_crx_lane.sv : one control link receive lane
// =============================================================================

module lx_crx_lane
  import lx_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         timebase_running,
    input  logic                         timebase_running_last,
    input  logic                         timebase_running_q,
    input  cycle_t                       timebase_cycle_q,
    input  logic                         timebase_quiet_q,
    input  word_t                        ctl_word_i,
    output lx_update_t                   lane_update_q,
    output logic                         lane_live_q,
    output cycle_t                       lane_phase_q,
    output logic                         lane_phase_valid_q,
    output logic       [LANE_EVENTS-1:0] lane_event_q
);

  // ---------------------------------------------------------------------------
  // Wire formats
  // ---------------------------------------------------------------------------
  localparam int unsigned WIRE_INC_W = WIRE_PORT_W + WIRE_CLASS_W + INCREMENT_W;
  localparam int unsigned HALF_W = WORD_W / 2;
  localparam int unsigned BUFFER_DEPTH = 2;

  typedef struct packed {
    logic [WIRE_PORT_W-1:0]  port;
    logic [WIRE_CLASS_W-1:0] cls;
    logic [INCREMENT_W-1:0]  count;
  } wire_inc_t;

  typedef struct packed {
    logic                    valid;
    logic [WIRE_PORT_W-1:0]  port;
    logic [WIRE_CLASS_W-1:0] cls;
    logic [VOQ_COUNT_W-1:0]  count;
  } wire_refresh_t;

  typedef enum logic [2:0] {
    FRAME_HUNT  = 3'd0,
    FRAME_WORD1 = 3'd1,
    FRAME_WORD2 = 3'd2,
    FRAME_WORD3 = 3'd3,
    FRAME_WORD4 = 3'd4,
    FRAME_WORD5 = 3'd5
  } frame_e;

  // Bitmap bits of existing outputs, split by wire word
  localparam logic [WIRE_BITMAP_W-1:0] BITMAP_PORT_MASK =
      (PORTS >= WIRE_BITMAP_W) ? '1 : (WIRE_BITMAP_W'(1) << PORTS) - WIRE_BITMAP_W'(1);
  localparam word_t BITMAP_HIGH_MASK = BITMAP_PORT_MASK[WIRE_BITMAP_W-1:WORD_W];
  localparam word_t BITMAP_LOW_MASK = BITMAP_PORT_MASK[WORD_W-1:0];

  // ---------------------------------------------------------------------------
  // CRC matrices
  // ---------------------------------------------------------------------------
  // Row j of each matrix selects the state and data bits whose exclusive OR is
  // CRC bit j. They are taken from the package functions at elaboration so that
  // every CRC bit is a balanced XOR tree rather than a 32-step shift chain.
  function automatic logic [15:0][15:0] crc_state_rows(input int unsigned data_bits);
    logic [15:0][15:0] rows;
    logic [15:0]       column;
    rows = '0;
    for (int state_bit = 0; state_bit < 16; state_bit++) begin
      if (data_bits == WORD_W) begin
        column = crc16_word(16'(1 << state_bit), '0);
      end else begin
        column = crc16_half(16'(1 << state_bit), '0);
      end
      for (int crc_bit = 0; crc_bit < 16; crc_bit++) begin
        rows[crc_bit][state_bit] = column[crc_bit];
      end
    end
    return rows;
  endfunction

  function automatic logic [15:0][WORD_W-1:0] crc_word_rows();
    logic [15:0][WORD_W-1:0] rows;
    logic [15:0]             column;
    rows = '0;
    for (int data_bit = 0; data_bit < WORD_W; data_bit++) begin
      column = crc16_word('0, word_t'(1) << data_bit);
      for (int crc_bit = 0; crc_bit < 16; crc_bit++) begin
        rows[crc_bit][data_bit] = column[crc_bit];
      end
    end
    return rows;
  endfunction

  function automatic logic [15:0][HALF_W-1:0] crc_half_rows();
    logic [15:0][HALF_W-1:0] rows;
    logic [15:0]             column;
    rows = '0;
    for (int data_bit = 0; data_bit < HALF_W; data_bit++) begin
      column = crc16_half('0, 16'(1 << data_bit));
      for (int crc_bit = 0; crc_bit < 16; crc_bit++) begin
        rows[crc_bit][data_bit] = column[crc_bit];
      end
    end
    return rows;
  endfunction

  localparam logic [15:0][15:0] CRC_WORD_STATE_ROWS = crc_state_rows(WORD_W);
  localparam logic [15:0][15:0] CRC_HALF_STATE_ROWS = crc_state_rows(HALF_W);
  localparam logic [15:0][WORD_W-1:0] CRC_WORD_DATA_ROWS = crc_word_rows();
  localparam logic [15:0][HALF_W-1:0] CRC_HALF_DATA_ROWS = crc_half_rows();

  // ---------------------------------------------------------------------------
  // Field checks
  // ---------------------------------------------------------------------------
  function automatic logic port_good(input logic [WIRE_PORT_W-1:0] port);
    return 32'(port) < PORTS;
  endfunction

  function automatic logic class_good(input logic [WIRE_CLASS_W-1:0] cls);
    return 32'(cls) < CLASSES;
  endfunction

  // ---------------------------------------------------------------------------
  // Link word register
  // ---------------------------------------------------------------------------
  word_t word_q;

  // Not reset, because the deframer reads it only while timebase_running_q is set
  always_ff @(posedge clk) begin
    if (timebase_running) begin
      word_q <= ctl_word_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Deframer
  // ---------------------------------------------------------------------------
  frame_e frame_q;
  frame_e frame_d;
  logic   start_word;
  logic   message_end;

  assign start_word  = timebase_running_q && (frame_q == FRAME_HUNT) &&
      (word_q[WORD_W-1:HALF_W] == REQUEST_START_CODE);
  assign message_end = timebase_running_q && (frame_q == FRAME_WORD5);

  always_comb begin
    frame_d = frame_q;
    if (timebase_running_q) begin
      case (frame_q)
        FRAME_HUNT:  frame_d = start_word ? FRAME_WORD1 : FRAME_HUNT;
        FRAME_WORD1: frame_d = FRAME_WORD2;
        FRAME_WORD2: frame_d = FRAME_WORD3;
        FRAME_WORD3: frame_d = FRAME_WORD4;
        FRAME_WORD4: frame_d = FRAME_WORD5;
        default:     frame_d = FRAME_HUNT;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_q <= FRAME_HUNT;
    end else if (timebase_running_q) begin
      frame_q <= frame_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Running CRC
  // ---------------------------------------------------------------------------
  logic [15:0] crc_q;
  logic [15:0] crc_seed;
  logic [15:0] crc_word_d;
  logic        crc_load;

  assign crc_seed = (frame_q == FRAME_HUNT) ? CRC_INIT : crc_q;
  assign crc_load = start_word || (timebase_running_q && (frame_q != FRAME_HUNT) &&
                                   (frame_q != FRAME_WORD5));

  always_comb begin
    for (int crc_bit = 0; crc_bit < 16; crc_bit++) begin
      crc_word_d[crc_bit] = (^(crc_seed & CRC_WORD_STATE_ROWS[crc_bit])) ^
          (^(word_q & CRC_WORD_DATA_ROWS[crc_bit]));
    end
  end

  // Not reset, because the start word seeds it before any other word reads it
  always_ff @(posedge clk) begin
    if (crc_load) begin
      crc_q <= crc_word_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Field capture, words 0 to 4
  // ---------------------------------------------------------------------------
  wire_inc_t     [              1:0] wire_inc;
  logic          [              1:0] inc_good;
  wire_refresh_t                     wire_refresh;
  logic                              refresh_good;
  logic                              load_word0;
  logic                              load_word1;
  logic                              load_word2;
  logic                              load_word3;
  logic                              load_word4;

  logic          [REQUEST_SEQ_W-1:0] seq_q;
  tag_t                              ack_tag_q;
  lx_increment_t [              1:0] inc_q;
  logic          [              1:0] inc_bad_q;
  logic          [     CREDIT_W-1:0] credit_free_q;
  lx_refresh_t                       refresh_q;
  logic                              refresh_bad_q;
  tag_t                              credit_tag_q;
  logic                              restart_ack_q;
  port_vec_t                         bitmap_q;
  logic                              bitmap_any_q;

  assign load_word0 = start_word;
  assign load_word1 = timebase_running_q && (frame_q == FRAME_WORD1);
  assign load_word2 = timebase_running_q && (frame_q == FRAME_WORD2);
  assign load_word3 = timebase_running_q && (frame_q == FRAME_WORD3);
  assign load_word4 = timebase_running_q && (frame_q == FRAME_WORD4);

  assign wire_inc[0] = word_q[REQUEST_WORD1_INCREMENT0_LSB+:WIRE_INC_W];
  assign wire_inc[1] = word_q[REQUEST_WORD1_INCREMENT1_LSB+:WIRE_INC_W];

  assign wire_refresh.valid = word_q[REQUEST_WORD2_REFRESH_VALID];
  assign wire_refresh.port = word_q[REQUEST_WORD2_REFRESH_PORT+:WIRE_PORT_W];
  assign wire_refresh.cls = word_q[REQUEST_WORD2_REFRESH_CLASS+:WIRE_CLASS_W];
  assign wire_refresh.count = word_q[REQUEST_WORD2_REFRESH_COUNT+:VOQ_COUNT_W];

  // Port and class checks
  for (genvar index = 0; index < 2; index++) begin : g_inc_good
    assign inc_good[index] = port_good(wire_inc[index].port) && class_good(wire_inc[index].cls);
  end

  assign refresh_good = port_good(wire_refresh.port) && class_good(wire_refresh.cls);

  // Message fields are not reset, because the frame passes words 0 to 4 before
  // message_end reads them.

  // Word 0
  always_ff @(posedge clk) begin
    if (load_word0) begin
      seq_q     <= word_q[TAG_W+:REQUEST_SEQ_W];
      ack_tag_q <= word_q[TAG_W-1:0];
    end
  end

  // Word 1, with a bad increment cleared to count 0
  always_ff @(posedge clk) begin
    if (load_word1) begin
      for (int index = 0; index < 2; index++) begin
        inc_q[index].valid <= (wire_inc[index].count != '0) && inc_good[index];
        inc_q[index].port  <= port_t'(wire_inc[index].port);
        inc_q[index].cls   <= class_t'(wire_inc[index].cls);
        inc_q[index].count <= inc_good[index] ? wire_inc[index].count : '0;
      end
      credit_free_q <= word_q[REQUEST_WORD1_FREE_LSB+:CREDIT_W];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inc_bad_q <= '0;
    end else if (load_word1) begin
      for (int index = 0; index < 2; index++) begin
        inc_bad_q[index] <= (wire_inc[index].count != '0) && !inc_good[index];
      end
    end
  end

  // Word 2
  always_ff @(posedge clk) begin
    if (load_word2) begin
      refresh_q.valid <= wire_refresh.valid && refresh_good;
      refresh_q.port  <= port_t'(wire_refresh.port);
      refresh_q.cls   <= class_t'(wire_refresh.cls);
      refresh_q.count <= wire_refresh.count;
      credit_tag_q    <= word_q[REQUEST_WORD2_CREDIT_TAG+:TAG_W];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refresh_bad_q <= 1'b0;
      restart_ack_q <= 1'b0;
    end else if (load_word2) begin
      refresh_bad_q <= wire_refresh.valid && !refresh_good;
      restart_ack_q <= word_q[REQUEST_WORD2_RESTART];
    end
  end

  // Words 3 and 4, bits below PORTS only
  always_ff @(posedge clk) begin
    for (int port = 0; port < PORTS; port++) begin
      if ((port >= WORD_W) ? load_word3 : load_word4) begin
        bitmap_q[port] <= word_q[port%WORD_W];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bitmap_any_q <= 1'b0;
    end else if (load_word3) begin
      bitmap_any_q <= |(word_q & BITMAP_HIGH_MASK);
    end else if (load_word4) begin
      bitmap_any_q <= bitmap_any_q || (|(word_q & BITMAP_LOW_MASK));
    end
  end

  // ---------------------------------------------------------------------------
  // Message check, word 5
  // ---------------------------------------------------------------------------
  logic       [             15:0] crc_half_d;
  logic                           crc_good;
  logic                           message_good;
  logic                           message_accept;
  logic                           announce_present;
  logic                           announce_good;
  logic                           field_bad;
  logic                           awaiting_q;
  logic       [REQUEST_SEQ_W-1:0] expected_q;
  lx_update_t                     message;

  always_comb begin
    for (int crc_bit = 0; crc_bit < 16; crc_bit++) begin
      crc_half_d[crc_bit] = (^(crc_q & CRC_HALF_STATE_ROWS[crc_bit])) ^
          (^(word_q[WORD_W-1:HALF_W] & CRC_HALF_DATA_ROWS[crc_bit]));
    end
  end

  assign crc_good = (crc_half_d == word_q[HALF_W-1:0]);
  assign message_good = message_end && crc_good;
  assign message_accept = message_good && !timebase_quiet_q && (!awaiting_q || restart_ack_q);

  assign announce_present = word_q[REQUEST_WORD5_MC_VALID];
  assign announce_good = announce_present && bitmap_any_q && class_good(
      word_q[REQUEST_WORD5_MC_CLASS+:WIRE_CLASS_W]
  );
  assign field_bad = (|inc_bad_q) || refresh_bad_q || (announce_present && !announce_good);

  always_comb begin
    message                 = '0;
    message.valid           = 1'b1;
    message.restart         = awaiting_q;
    message.seq             = seq_q;
    message.ack_tag         = ack_tag_q;
    message.inc             = inc_q;
    message.refresh         = refresh_q;
    message.credit.free     = credit_free_q;
    message.credit.tag      = credit_tag_q;
    message.announce.valid  = announce_good;
    message.announce.seq    = word_q[REQUEST_WORD5_MC_SEQ+:MC_SEQ_W];
    message.announce.cls    = class_t'(word_q[REQUEST_WORD5_MC_CLASS+:WIRE_CLASS_W]);
    message.announce.bitmap = bitmap_q;
  end

  // ---------------------------------------------------------------------------
  // Restart and sequence state
  // ---------------------------------------------------------------------------
  logic seq_gap;

  assign seq_gap = message_accept && !awaiting_q && (seq_q != expected_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awaiting_q <= 1'b1;
      expected_q <= '0;
    end else if (message_accept) begin
      awaiting_q <= 1'b0;
      expected_q <= seq_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Lane buffer
  // ---------------------------------------------------------------------------
  // A push at the pop edge sees the buffer after the pop, so a message that
  // ends two cycles before the boundary still enters an empty buffer.
  lx_update_t [BUFFER_DEPTH-1:0] entry_q;
  logic       [             1:0] buffer_count_q;
  logic       [             1:0] buffer_held;
  logic                          buffer_pop;
  logic                          buffer_push;
  logic                          buffer_drop;
  logic                          buffer_slip;

  assign buffer_pop  = timebase_running_last && (buffer_count_q != '0);
  assign buffer_held = buffer_count_q - {1'b0, buffer_pop};
  assign buffer_push = message_accept && (buffer_held != 2'd2);
  assign buffer_drop = message_accept && (buffer_held == 2'd2);
  assign buffer_slip = message_accept && (buffer_held == 2'd1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buffer_count_q <= '0;
    end else if (buffer_pop || buffer_push) begin
      buffer_count_q <= buffer_held + {1'b0, buffer_push};
    end
  end

  // Entries are not reset, because buffer_count_q qualifies them
  always_ff @(posedge clk) begin
    if (buffer_pop && (buffer_count_q == 2'd2)) begin
      entry_q[0] <= entry_q[1];
    end else if (buffer_push && (buffer_held == 2'd0)) begin
      entry_q[0] <= message;
    end
  end

  always_ff @(posedge clk) begin
    if (buffer_push && (buffer_held == 2'd1)) begin
      entry_q[1] <= message;
    end
  end

  // ---------------------------------------------------------------------------
  // Slot update and live flag
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_update_q <= '0;
    end else if (timebase_running_last) begin
      lane_update_q <= buffer_pop ? entry_q[0] : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_live_q <= 1'b0;
    end else if (timebase_running_last && lane_update_q.valid && lane_update_q.restart) begin
      lane_live_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Lane phase
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_phase_q       <= '0;
      lane_phase_valid_q <= 1'b0;
    end else if (message_good) begin
      lane_phase_q       <= timebase_cycle_q;
      lane_phase_valid_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_event_q <= '0;
    end else begin
      lane_event_q[int'(CRC_ERROR_EVENT)]   <= message_end && !crc_good;
      lane_event_q[int'(SEQ_GAP_EVENT)]     <= seq_gap;
      lane_event_q[int'(LANE_DROP_EVENT)]   <= buffer_drop;
      lane_event_q[int'(LANE_SLIP_EVENT)]   <= buffer_slip;
      lane_event_q[int'(FIELD_ERROR_EVENT)] <= buffer_push && field_bad;
    end
  end

endmodule
