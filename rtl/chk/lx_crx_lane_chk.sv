// =============================================================================
// lx_crx_lane_chk.sv : receive lane assertions
// =============================================================================

module lx_crx_lane_chk
  import lx_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             timebase_running,
    input logic             timebase_running_q,
    input logic             timebase_running_last,
    input logic             timebase_quiet_q,
    input logic       [2:0] frame_q,
    input logic       [1:0] buffer_count_q,
    input logic             buffer_push,
    input logic             buffer_drop,
    input logic             buffer_slip,
    input logic             message_end,
    input logic             message_accept,
    input lx_update_t       message,
    input logic             awaiting_q,
    input lx_update_t       lane_update_q,
    input logic             lane_live_q,
    input logic             lane_phase_valid_q,
    input logic       [4:0] lane_event_q
);

  // Assertions are held off through a separate net, because a disable on the
  // asynchronous reset net itself counts as a synchronous use of it in lint.
  logic checks_off;

  assign checks_off = !rst_n;

  localparam logic [2:0] FRAME_LAST = 3'd5;
  localparam int unsigned CRC_ERROR = 0;
  localparam int unsigned LANE_DROP = 2;
  localparam int unsigned FIELD_ERROR = 4;

  // ---------------------------------------------------------------------------
  // Deframer
  // ---------------------------------------------------------------------------
  frame_in_range :
  assert property (@(posedge clk) disable iff (checks_off) frame_q <= FRAME_LAST);

  frame_idle_until_running :
  assert property (@(posedge clk) disable iff (checks_off) !timebase_running_q |-> frame_q == '0);

  // ---------------------------------------------------------------------------
  // Lane buffer
  // ---------------------------------------------------------------------------
  last_only_while_running :
  assert property (@(posedge clk) disable iff (checks_off)
      timebase_running_last |-> timebase_running);

  buffer_at_most_two :
  assert property (@(posedge clk) disable iff (checks_off) buffer_count_q <= 2'd2);

  empty_pop_gives_no_update :
  assert property (@(posedge clk) disable iff (checks_off)
      timebase_running_last && (buffer_count_q == '0) |=> !lane_update_q.valid);

  full_pop_gives_update :
  assert property (@(posedge clk) disable iff (checks_off)
      timebase_running_last && (buffer_count_q != '0) |=> lane_update_q.valid);

  accept_is_push_or_drop :
  assert property (@(posedge clk) disable iff (checks_off)
      message_accept |-> (buffer_push != buffer_drop));

  accept_only_at_message_end :
  assert property (@(posedge clk) disable iff (checks_off) message_accept |-> message_end);

  drop_needs_full_buffer :
  assert property (@(posedge clk) disable iff (checks_off)
      buffer_drop |-> (buffer_count_q == 2'd2) && !timebase_running_last);

  slip_and_drop_exclusive :
  assert property (@(posedge clk) disable iff (checks_off) !(buffer_slip && buffer_drop));

  // ---------------------------------------------------------------------------
  // Update record
  // ---------------------------------------------------------------------------
  update_only_while_running :
  assert property (@(posedge clk) disable iff (checks_off) lane_update_q.valid |-> timebase_running_q);

  update_stable_within_slot :
  assert property (@(posedge clk) disable iff (checks_off) !timebase_running_last |=> $stable(
      lane_update_q
  ));

  update_fields_in_range :
  assert property (@(posedge clk) disable iff (checks_off)
      lane_update_q.valid |->
      (!lane_update_q.inc[0].valid ||
       ((lane_update_q.inc[0].count != '0) && (32'(lane_update_q.inc[0].port) < PORTS) &&
        (32'(lane_update_q.inc[0].cls) < CLASSES))) &&
      (!lane_update_q.inc[1].valid ||
       ((lane_update_q.inc[1].count != '0) && (32'(lane_update_q.inc[1].port) < PORTS) &&
        (32'(lane_update_q.inc[1].cls) < CLASSES))) &&
      (!lane_update_q.refresh.valid ||
       ((32'(lane_update_q.refresh.port) < PORTS) && (32'(lane_update_q.refresh.cls) < CLASSES))) &&
      (!lane_update_q.announce.valid ||
       ((lane_update_q.announce.bitmap != '0) && (32'(lane_update_q.announce.cls) < CLASSES))));

  // ---------------------------------------------------------------------------
  // Restart, live and phase
  // ---------------------------------------------------------------------------
  no_accept_while_quiet :
  assert property (@(posedge clk) disable iff (checks_off) timebase_quiet_q |-> !message_accept);

  awaiting_through_quiet :
  assert property (@(posedge clk) disable iff (checks_off) timebase_quiet_q |-> awaiting_q);

  awaiting_never_returns :
  assert property (@(posedge clk) disable iff (checks_off) !awaiting_q |=> !awaiting_q);

  restart_update_once :
  assert property (@(posedge clk) disable iff (checks_off)
      lane_update_q.valid && lane_update_q.restart |-> !lane_live_q);

  restart_update_after_restart :
  assert property (@(posedge clk) disable iff (checks_off)
      lane_update_q.valid && lane_update_q.restart |-> !awaiting_q);

  live_never_falls :
  assert property (@(posedge clk) disable iff (checks_off) lane_live_q |=> lane_live_q);

  live_after_restart :
  assert property (@(posedge clk) disable iff (checks_off) lane_live_q |-> !awaiting_q);

  phase_valid_never_falls :
  assert property (@(posedge clk) disable iff (checks_off) lane_phase_valid_q |=> lane_phase_valid_q);

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------
  crc_error_alone :
  assert property (@(posedge clk) disable iff (checks_off)
      lane_event_q[CRC_ERROR] |-> (lane_event_q[4:1] == '0));

  field_error_not_dropped :
  assert property (@(posedge clk) disable iff (checks_off)
      lane_event_q[FIELD_ERROR] |-> !lane_event_q[LANE_DROP]);

  events_only_while_running :
  assert property (@(posedge clk) disable iff (checks_off)
      (lane_event_q != '0) |-> timebase_running_q);

  // ---------------------------------------------------------------------------
  // Lane buffer order
  // ---------------------------------------------------------------------------
  // A reference queue of the accepted messages, popped at the end of every
  // slot and filled after the pop of the same edge.
  localparam int unsigned LANE_SLIP = 3;

  lx_update_t [1:0] reference_q;
  logic       [1:0] reference_count_q;
  logic             reference_pop;
  logic       [1:0] reference_held;
  logic             reference_push;
  lx_update_t       expected_update_q;
  logic             expected_drop_q;
  logic             expected_slip_q;

  assign reference_pop  = timebase_running_last && (reference_count_q != '0);
  assign reference_held = reference_count_q - {1'b0, reference_pop};
  assign reference_push = message_accept && (reference_held != 2'd2);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reference_q       <= '0;
      reference_count_q <= '0;
      expected_update_q <= '0;
      expected_drop_q   <= 1'b0;
      expected_slip_q   <= 1'b0;
    end else begin
      reference_count_q <= reference_held + {1'b0, reference_push};
      if (reference_pop) begin
        reference_q[0] <= reference_q[1];
      end
      if (reference_push) begin
        reference_q[reference_held[0]] <= message;
      end
      if (timebase_running_last) begin
        expected_update_q <= reference_pop ? reference_q[0] : '0;
      end
      expected_drop_q <= message_accept && (reference_held == 2'd2);
      expected_slip_q <= message_accept && (reference_held == 2'd1);
    end
  end

  update_in_order :
  assert property (@(posedge clk) disable iff (checks_off) lane_update_q == expected_update_q);

  drop_counted :
  assert property (@(posedge clk) disable iff (checks_off)
      lane_event_q[LANE_DROP] == expected_drop_q);

  slip_counted :
  assert property (@(posedge clk) disable iff (checks_off)
      lane_event_q[LANE_SLIP] == expected_slip_q);

endmodule

bind lx_crx_lane lx_crx_lane_chk u_lx_crx_lane_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .timebase_running     (timebase_running),
    .timebase_running_q   (timebase_running_q),
    .timebase_running_last(timebase_running_last),
    .timebase_quiet_q     (timebase_quiet_q),
    .frame_q              (frame_q),
    .buffer_count_q       (buffer_count_q),
    .buffer_push          (buffer_push),
    .buffer_drop          (buffer_drop),
    .buffer_slip          (buffer_slip),
    .message_end          (message_end),
    .message_accept       (message_accept),
    .message              (message),
    .awaiting_q           (awaiting_q),
    .lane_update_q        (lane_update_q),
    .lane_live_q          (lane_live_q),
    .lane_phase_valid_q   (lane_phase_valid_q),
    .lane_event_q         (lane_event_q)
);
