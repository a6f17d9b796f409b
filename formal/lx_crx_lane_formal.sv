// =============================================================================
// lx_crx_lane_formal.sv : lx_crx_lane proof harness
// =============================================================================

// Each assertion below is also a concurrent assertion of lx_crx_lane_chk,
// which runs in simulation:
//   update_in_order  update_in_order
//   drop_counted     drop_counted
//   slip_counted     slip_counted
// The lane strobes are made as lx_crx makes them, from the ahead view, and
// checked against the timebase as in lx_crx_chk:
//   lane_running_exact  lane_running_matches_timebase
//   lane_last_exact     lane_last_matches_timebase
//   word_running_exact  word_running_matches_timebase
//   word_cycle_exact    word_cycle_matches_timebase
// The reference buffer pops on last alone, so the proof also covers the
// running gate on the lane pop.
// The CRC verdict is taken from the lane, because the CRC check is not what
// this proof is about and its XOR trees are slow to prove. The buffer,
// framing and restart assertions tie the lane state to the reference queue,
// so that the induction closes.

module lx_crx_lane_formal
  import lx_pkg::*;
(
    input logic        clk,
    input logic        start_request,
    input logic  [1:0] length_choice,
    input logic        send,
    input word_t       payload,
    input word_t       idle_word,
    input logic        quiet_end
);

  localparam int unsigned LAST_WORD = REQUEST_WORDS - 1;
  localparam int unsigned HALF_W = WORD_W / 2;
  localparam int unsigned LANE_DROP = 2;
  localparam int unsigned LANE_SLIP = 3;

  typedef struct packed {
    logic [REQUEST_SEQ_W-1:0] seq;
    logic                     restart;
  } identity_t;

  logic               rst_n;
  lx_timebase_t       timebase;
  lx_timebase_t       ahead;
  logic               running_q;
  cycle_t             cycle_q;
  logic               quiet_open_q;
  logic               quiet_q;
  word_t              ctl_word;
  lx_update_t         update;
  logic               live;
  cycle_t             phase;
  logic               phase_valid;
  logic         [4:0] events;

  lx_formal_timebase u_timebase (
      .clk          (clk),
      .start_request(start_request),
      .length_choice(length_choice),
      .rst_n        (rst_n),
      .timebase     (timebase),
      .ahead        (ahead)
  );

  // ---------------------------------------------------------------------------
  // Lane strobes, as lx_crx makes them
  // ---------------------------------------------------------------------------
  logic   lane_running_q;
  logic   lane_last_q;
  logic   word_running_q;
  cycle_t cycle_now_q;
  cycle_t word_cycle_q;

  lx_stage_strobe #(
      .COPIES (1),
      .CYCLE  (0),
      .AT_LAST(1'b1)
  ) u_lane_last (
      .clk           (clk),
      .rst_n         (rst_n),
      .slot_all_ahead(ahead),
      .stage_q       (lane_last_q)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_running_q <= 1'b0;
      word_running_q <= 1'b0;
      cycle_now_q    <= '0;
      word_cycle_q   <= '0;
    end else begin
      lane_running_q <= ahead.running;
      word_running_q <= lane_running_q;
      cycle_now_q    <= ahead.cycle;
      word_cycle_q   <= cycle_now_q;
    end
  end

  // Registered timebase, which the strobes must match. The quiet slots are
  // any number of slots from b(0), ended freely at a boundary.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q    <= 1'b0;
      cycle_q      <= '0;
      quiet_open_q <= 1'b1;
      quiet_q      <= 1'b0;
    end else begin
      running_q <= timebase.running;
      cycle_q   <= timebase.cycle;
      quiet_q   <= timebase.running && quiet_open_q;
      if (timebase.running && timebase.last && quiet_end) begin
        quiet_open_q <= 1'b0;
      end
    end
  end

  lx_crx_lane u_lane (
      .clk                  (clk),
      .rst_n                (rst_n),
      .timebase_running     (lane_running_q),
      .timebase_running_last(lane_last_q),
      .timebase_running_q   (word_running_q),
      .timebase_cycle_q     (word_cycle_q),
      .timebase_quiet_q     (quiet_q),
      .ctl_word_i           (ctl_word),
      .lane_update_q        (update),
      .lane_live_q          (live),
      .lane_phase_q         (phase),
      .lane_phase_valid_q   (phase_valid),
      .lane_event_q         (events)
  );

  always_comb begin
    if (rst_n) begin
      lane_running_exact : assert (lane_running_q == timebase.running);
      lane_last_exact : assert (lane_last_q == (timebase.running && timebase.last));
      word_running_exact : assert (word_running_q == running_q);
      word_cycle_exact : assert (word_cycle_q == cycle_q);
    end
  end

  // ---------------------------------------------------------------------------
  // Line card
  // ---------------------------------------------------------------------------
  // Messages leave only while the scheduler runs, back to back or with idle
  // words between them. Payload words are free, a start code and the CRC
  // field included.
  logic                     sending_q;
  logic [              2:0] index_q;
  logic                     message_start;
  logic                     sending;
  logic [              2:0] index;
  logic [REQUEST_SEQ_W-1:0] seq_q;
  logic                     restart_ack_q;

  assign message_start = send && timebase.running && (!sending_q || (index_q == 3'(LAST_WORD)));
  assign sending = message_start || (sending_q && (index_q != 3'(LAST_WORD)));
  assign index = message_start ? '0 : index_q + 3'd1;

  always_comb begin
    if (rst_n && !sending) begin
      assume (idle_word[WORD_W-1:HALF_W] != REQUEST_START_CODE);
    end
  end

  always_comb begin
    if (!sending) begin
      ctl_word = idle_word;
    end else if (index == '0) begin
      ctl_word = {REQUEST_START_CODE, payload[HALF_W-1:0]};
    end else begin
      ctl_word = payload;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sending_q <= 1'b0;
      index_q   <= '0;
    end else begin
      sending_q <= sending;
      index_q   <= sending ? index : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (sending && (index == '0)) begin
      seq_q <= ctl_word[TAG_W+:REQUEST_SEQ_W];
    end
    if (sending && (index == 3'd2)) begin
      restart_ack_q <= ctl_word[REQUEST_WORD2_RESTART];
    end
  end

  // ---------------------------------------------------------------------------
  // Reference lane buffer
  // ---------------------------------------------------------------------------
  // A message whose last word is on the link in cycle t meets the buffer at
  // the edge that ends t + 1, after the pop of that edge. It is ignored when
  // cycle t is in a quiet slot.
  logic                          arrival_q;
  logic                          good;
  logic      [REQUEST_SEQ_W-1:0] arrival_seq_q;
  logic                          arrival_ack_q;
  logic                          awaiting_q;
  logic      [              1:0] count_q;
  identity_t [              1:0] queue_q;
  logic                          accept;
  logic                          pop;
  logic      [              1:0] held;
  logic                          push;
  logic                          drop;
  logic                          slip;
  identity_t                     arriving;
  logic                          expected_valid_q;
  identity_t                     expected_q;
  logic                          drop_q;
  logic                          slip_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrival_q <= 1'b0;
    end else begin
      arrival_q <= sending && (index == 3'(LAST_WORD));
    end
  end

  assign good = u_lane.crc_good;

  always_ff @(posedge clk) begin
    arrival_seq_q <= seq_q;
    arrival_ack_q <= restart_ack_q;
  end

  assign accept           = arrival_q && good && !quiet_q && (!awaiting_q || arrival_ack_q);
  assign pop              = timebase.last && (count_q != '0);
  assign held             = count_q - {1'b0, pop};
  assign push             = accept && (held != 2'd2);
  assign drop             = accept && (held == 2'd2);
  assign slip             = accept && (held == 2'd1);
  assign arriving.seq     = arrival_seq_q;
  assign arriving.restart = awaiting_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awaiting_q <= 1'b1;
      count_q    <= '0;
      queue_q    <= '0;
    end else begin
      if (accept) begin
        awaiting_q <= 1'b0;
      end
      count_q <= held + {1'b0, push};
      if (pop) begin
        queue_q[0] <= queue_q[1];
      end
      if (push) begin
        queue_q[held[0]] <= arriving;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_valid_q <= 1'b0;
      expected_q       <= '0;
      drop_q           <= 1'b0;
      slip_q           <= 1'b0;
    end else begin
      if (timebase.last) begin
        expected_valid_q <= pop;
        expected_q       <= queue_q[0];
      end
      drop_q <= drop;
      slip_q <= slip;
    end
  end

  // ---------------------------------------------------------------------------
  // Lane properties
  // ---------------------------------------------------------------------------
  always_comb begin
    if (rst_n) begin
      update_in_order :
      assert ((update.valid == expected_valid_q)
                                && (!update.valid || ((update.seq == expected_q.seq)
                                                      && (update.restart == expected_q.restart))));
      drop_counted : assert (events[LANE_DROP] == drop_q);
      slip_counted : assert (events[LANE_SLIP] == slip_q);
    end
  end

  // Lane state against the line card and the reference. The deframer works
  // one cycle behind the link, on the registered word.
  logic [2:0] frame_expected;

  assign frame_expected = (sending_q && (index_q != '0)) ? index_q : '0;

  always_comb begin
    if (rst_n) begin
      frame_follows_link : assert (u_lane.frame_q == frame_expected);
      if (frame_expected != '0) begin
        seq_follows_link : assert (u_lane.seq_q == seq_q);
      end
      if (frame_expected >= 3'd3) begin
        ack_follows_link : assert (u_lane.restart_ack_q == restart_ack_q);
      end
      buffer_count : assert (u_lane.buffer_count_q == count_q);
      restart_state : assert (u_lane.awaiting_q == awaiting_q);
      if (count_q != '0) begin
        oldest_entry :
        assert (u_lane.entry_q[0].valid && (u_lane.entry_q[0].seq == queue_q[0].seq)
                               && (u_lane.entry_q[0].restart == queue_q[0].restart));
      end
      if (count_q == 2'd2) begin
        newest_entry :
        assert (u_lane.entry_q[1].valid && (u_lane.entry_q[1].seq == queue_q[1].seq)
                               && (u_lane.entry_q[1].restart == queue_q[1].restart));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  // A third message is dropped, a message slips, and a slot with no arrival
  // drains the buffer.
  logic arrived_in_slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrived_in_slot_q <= 1'b0;
    end else if (timebase.last) begin
      arrived_in_slot_q <= 1'b0;
    end else if (accept) begin
      arrived_in_slot_q <= 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      third_dropped : cover (drop && !awaiting_q);
      message_slipped : cover (slip);
      drained : cover (pop && (count_q == 2'd1) && !arrived_in_slot_q && !accept);
    end
  end

endmodule
