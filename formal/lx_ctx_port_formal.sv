// =============================================================================
// lx_ctx_port_formal.sv : lx_ctx_port proof harness
// =============================================================================

// Each assertion below is also a concurrent assertion of a bound checker,
// which runs in simulation:
//   launch_on_time     launch_on_time of lx_ctx_port_chk
//   late_counted       late_start_counted of lx_ctx_port_chk
//   rule_on_stamp      no_late_launch of lx_ctx_chk
//   idle_between       idle_between_messages of lx_ctx_port_chk
//   message_in_order   message_in_order of lx_ctx_port_chk
//   subslot_in_order   subslot_fields_in_order of lx_ctx_port_chk
//   no_overwrite       no_overwrite of lx_ctx_port_chk
// The build strobe is a start strobe decoded from the ahead view, as lx_ctx
// makes it, and start_exact checks it against the timebase as
// start_matches_timebase of lx_ctx_chk does.
// The entry, age and sender assertions tie the buffer to the expected
// launches, so that the induction closes.

module lx_ctx_port_formal
  import lx_pkg::*;
(
    input logic                                   clk,
    input logic                                   free_choice,
    input logic                                   start_request,
    input logic          [              1:0]      length_choice,
    input offset_t                                offset_register,
    input logic                                   live,
    input logic          [REQUEST_SEQ_W-1:0]      echo_seq,
    input lx_in_grant_t                           in_grant,
    input lx_mc_status_t                          mc_status,
    input tag_t          [ GRANT_BUFFER-1:0]      ring_slot_tag,
    input tag_t          [ GRANT_BUFFER-1:0]      ring_data_tag,
    input logic          [ GRANT_BUFFER-1:0][7:0] ring_ds_base
);

  localparam int unsigned ENTRY_W = GRANT_ENTRY_W;
  localparam int unsigned STAMP_W = GRANT_STAMP_W;
  localparam int unsigned COUNTDOWN_W = STAMP_W + 1;
  localparam offset_t OFFSET_LIMIT = OFFSET_W'(OFFSET_MAX);
  localparam offset_t OFFSET_FALL = OFFSET_W'(OFFSET_STEP);
  localparam logic [COUNTDOWN_W-1:0] LATEST_START = COUNTDOWN_W'(GRANT_LAUNCH_LATENCY + OFFSET_MAX);
  localparam logic [COUNTDOWN_W-1:0] BUILD_SPACING = COUNTDOWN_W'(SLOT_CYCLES - 1);

  typedef struct packed {
    logic                   pending;
    logic                   waited;
    logic [COUNTDOWN_W-1:0] countdown;
    logic [COUNTDOWN_W-1:0] age;
    offset_t                offset;
    lx_uc_match_t           uc;
    lx_uc_match_t           uc_second;
    logic [SUBSLOTS-1:0]    mc_subslot;
    logic                   restart;
  } launch_t;

  logic         rst_n;
  lx_timebase_t timebase;
  lx_timebase_t ahead;
  word_t        gnt_word;
  logic         late_event;

  lx_formal_timebase u_timebase (
      .clk          (clk),
      .start_request(start_request),
      .length_choice(length_choice),
      .rst_n        (rst_n),
      .timebase     (timebase),
      .ahead        (ahead)
  );

  // ---------------------------------------------------------------------------
  // Environment choice
  // ---------------------------------------------------------------------------
  // Chosen in the reset cycle and held. With free_offset_q set the offset of
  // every build is free within its range, which the top never does, so that
  // messages can be due while the sender is busy.
  logic free_offset_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_offset_q <= free_choice;
    end
  end

  // ---------------------------------------------------------------------------
  // Build strobe, stamp timer and active offset
  // ---------------------------------------------------------------------------
  // A matching is built at every boundary of the running scheduler. The offset
  // takes a rise at once and falls by at most OFFSET_STEP per matching, as the
  // active launch offset does.
  logic                  start_q;
  logic                  build;
  logic    [ENTRY_W-1:0] build_entry_q;
  logic    [STAMP_W-1:0] timer_q;
  offset_t               offset_previous_q;
  offset_t               offset_target;
  offset_t               offset_floor;
  offset_t               offset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_q <= 1'b0;
    end else begin
      start_q <= ahead.running && ahead.start;
    end
  end

  assign build = start_q;
  assign offset_target = (offset_register > OFFSET_LIMIT) ? OFFSET_LIMIT : offset_register;
  assign offset_floor = (offset_previous_q > OFFSET_FALL) ? offset_previous_q - OFFSET_FALL : '0;
  assign offset = (free_offset_q || (offset_target > offset_floor)) ? offset_target : offset_floor;

  logic [COUNTDOWN_W-1:0] since_build_q;
  logic                   built_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_build_q <= '0;
      built_q       <= 1'b0;
    end else if (build) begin
      since_build_q <= COUNTDOWN_W'(1);
      built_q       <= 1'b1;
    end else if (since_build_q != '1) begin
      since_build_q <= since_build_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      build_entry_q     <= '0;
      timer_q           <= '0;
      offset_previous_q <= '0;
    end else begin
      timer_q <= timer_q + 1'b1;
      if (build) begin
        build_entry_q     <= build_entry_q + 1'b1;
        offset_previous_q <= offset;
      end
    end
  end

  lx_ctx_port #(
      .ENTRY_W(ENTRY_W),
      .STAMP_W(STAMP_W)
  ) u_port (
      .clk               (clk),
      .rst_n             (rst_n),
      .build             (build),
      .build_entry       (build_entry_q),
      .timer             (timer_q),
      .slot_ctx_offset   (offset),
      .merge_all_live    (live),
      .echo_seq          (echo_seq),
      .merge_all_in_grant(in_grant),
      .mcib_ctx_status   (mc_status),
      .ring_slot_tag     (ring_slot_tag),
      .ring_data_tag     (ring_data_tag),
      .ring_ds_base      (ring_ds_base),
      .ring_plane        ('0),
      .gnt_word_o        (gnt_word),
      .late_event_q      (late_event)
  );

  // ---------------------------------------------------------------------------
  // Expected launches
  // ---------------------------------------------------------------------------
  // Word 0 of the message built at b(m + 1) is due on the pin GRANT_LAUNCH_LATENCY
  // + k cycles later. It is sent then, or, where the pin was busy in the cycle
  // before, in the first cycle after a free one, and after every message built
  // before it. Each launch waits in the slot of the ring it was built in.
  launch_t [GRANT_BUFFER-1:0] launch_q;
  logic    [     ENTRY_W-1:0] launch_head_q;
  launch_t                    head;
  logic                       head_due;
  logic                       launch_start;
  logic                       pin_free_q;
  launch_t                    current_q;

  assign head         = launch_q[launch_head_q];
  assign head_due     = head.pending && (head.countdown == '0);
  assign launch_start = head_due && pin_free_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      launch_q      <= '0;
      launch_head_q <= '0;
      current_q     <= '0;
    end else begin
      for (int entry = 0; entry < GRANT_BUFFER; entry++) begin
        if (launch_q[entry].pending && (launch_q[entry].countdown != '0)) begin
          launch_q[entry].countdown <= launch_q[entry].countdown - 1'b1;
        end
        if (launch_q[entry].age != '1) begin
          launch_q[entry].age <= launch_q[entry].age + 1'b1;
        end
        if (launch_q[entry].pending && (launch_q[entry].countdown == '0)
            && !(launch_start && (launch_head_q == ENTRY_W'(entry)))) begin
          launch_q[entry].waited <= 1'b1;
        end
      end
      if (current_q.age != '1) begin
        current_q.age <= current_q.age + 1'b1;
      end
      if (launch_start) begin
        launch_q[launch_head_q].pending <= 1'b0;
        launch_head_q                   <= launch_head_q + 1'b1;
        current_q                       <= head;
        current_q.age                   <= head.age + 1'b1;
      end
      if (build) begin
        launch_q[build_entry_q].pending <= 1'b1;
        launch_q[build_entry_q].waited <= 1'b0;
        launch_q[build_entry_q].countdown <= COUNTDOWN_W'(GRANT_LAUNCH_LATENCY - 1)
                                           + COUNTDOWN_W'(offset);
        launch_q[build_entry_q].age <= COUNTDOWN_W'(1);
        launch_q[build_entry_q].offset <= offset;
        launch_q[build_entry_q].uc <= in_grant.uc[0];
        launch_q[build_entry_q].uc_second <= in_grant.uc[1];
        launch_q[build_entry_q].mc_subslot <= mc_status.hol_valid ? in_grant.mc_subslot : '0;
        launch_q[build_entry_q].restart <= !live;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pin observer
  // ---------------------------------------------------------------------------
  logic [2:0] frame_q;
  logic       start_seen;

  assign start_seen = (frame_q == '0) && (gnt_word[WORD_W-1:16] == GRANT_START_CODE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_q <= '0;
    end else if (start_seen || (frame_q != '0)) begin
      frame_q <= frame_q + 3'd1;
    end
  end

  // Free pin: idle or CRC word
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pin_free_q <= 1'b1;
    end else begin
      pin_free_q <= !start_seen && ((frame_q == '0) || (frame_q == 3'd7));
    end
  end

  // ---------------------------------------------------------------------------
  // Launch properties
  // ---------------------------------------------------------------------------
  always_comb begin
    if (rst_n) begin
      start_exact : assert (start_q == (timebase.running && timebase.start));
      launch_on_time : assert (start_seen == launch_start);
      late_counted : assert (late_event == (launch_start && head.waited));
      if (!free_offset_q) begin
        rule_on_stamp : assert (!head_due || pin_free_q);
      end
      if ((frame_q == '0) && !start_seen) begin
        idle_between : assert (gnt_word == IDLE_WORD);
      end
      if (frame_q == 3'd1) begin
        message_in_order :
        assert ((gnt_word[GRANT_WORD1_OFFSET+:OFFSET_W] == current_q.offset)
                && (gnt_word[GRANT_WORD1_RESTART] == current_q.restart)
                && (gnt_word[GRANT_WORD1_UC_VALID] == current_q.uc.valid)
                && (!current_q.uc.valid
                    || ((gnt_word[GRANT_WORD1_UC_PORT+:WIRE_PORT_W] == WIRE_PORT_W'(current_q.uc.port))
                        && (gnt_word[GRANT_WORD1_UC_CLASS+:WIRE_CLASS_W]
                            == WIRE_CLASS_W'(current_q.uc.cls)))));
      end
      if (frame_q == 3'd2) begin
        subslot_in_order :
        assert ((gnt_word[GRANT_WORD2_MC_SUBSLOT+:SUBSLOTS] == current_q.mc_subslot)
                && (gnt_word[GRANT_WORD2_UC_SECOND_VALID] == current_q.uc_second.valid)
                && (!current_q.uc_second.valid
                    || ((gnt_word[GRANT_WORD2_UC_SECOND_PORT+:WIRE_PORT_W]
                         == WIRE_PORT_W'(current_q.uc_second.port))
                        && (gnt_word[GRANT_WORD2_UC_SECOND_CLASS+:WIRE_CLASS_W]
                            == WIRE_CLASS_W'(current_q.uc_second.cls)))));
      end
      if (build) begin
        no_overwrite :
        assert (!u_port.entry_valid_q[build_entry_q] && !launch_q[build_entry_q].pending);
      end
    end
  end

  // A waiting launch sits in the ring slot of its entry, which holds its
  // fields and a stamp one cycle before the launch. The entry on the pin stays
  // valid from word 1 to word 6, and the sender follows the pin observer.
  logic               sending_entry;
  logic [ENTRY_W-1:0] sender_head;

  assign sending_entry = u_port.send_active_q && (u_port.send_index_q != 3'd0)
                      && (u_port.send_index_q != 3'd7);
  assign sender_head = launch_head_q - ENTRY_W'(sending_entry);

  always_comb begin
    if (rst_n) begin
      offset_bound : assert (offset_previous_q <= OFFSET_LIMIT);
      sender_follows_pin : assert (frame_q == (u_port.send_active_q ? u_port.send_index_q : 3'd0));
      sender_head_follows : assert (u_port.head_q == sender_head);
      if (sending_entry) begin
        sent_entry_matches :
        assert (u_port.entry_valid_q[sender_head] && !launch_q[sender_head].pending
                && (u_port.entry_q[sender_head].offset == current_q.offset)
                && (u_port.entry_q[sender_head].restart == current_q.restart)
                && (u_port.entry_q[sender_head].uc_valid == current_q.uc.valid)
                && (!current_q.uc.valid
                    || ((u_port.entry_q[sender_head].uc_port == current_q.uc.port)
                        && (u_port.entry_q[sender_head].uc_class == current_q.uc.cls)))
                && (u_port.entry_q[sender_head].mc_subslot == current_q.mc_subslot)
                && (u_port.entry_q[sender_head].uc_second.valid == current_q.uc_second.valid)
                && (!current_q.uc_second.valid
                    || ((u_port.entry_q[sender_head].uc_second.port == current_q.uc_second.port)
                        && (u_port.entry_q[sender_head].uc_second.cls
                            == current_q.uc_second.cls))));
      end
    end
  end

  // Waiting launches follow the head in ring order, each built at least S - 1
  // cycles after the one before it. Under the offset rule each is also due at
  // least one message length after the one before it, and the first one after
  // the message on the pin.
  logic [ENTRY_W:0] pending_count;

  always_comb begin
    pending_count = '0;
    for (int entry = 0; entry < GRANT_BUFFER; entry++) begin
      pending_count = pending_count + (ENTRY_W + 1)'(launch_q[entry].pending);
    end
  end

  always_comb begin
    if (rst_n) begin
      build_after_last : assert (build_entry_q == launch_head_q + ENTRY_W'(pending_count));
      launch_needs_build : assert (built_q || ((pending_count == '0) && (frame_q == '0)));
      built_while_running : assert (!built_q || timebase.running);
    end
    if (rst_n && built_q) begin
      if (timebase.start) begin
        one_slot_since_build : assert (since_build_q >= COUNTDOWN_W'(SLOT_CYCLES - 1));
      end else begin
        built_at_boundary : assert (since_build_q == COUNTDOWN_W'(timebase.cycle));
      end
      if (pending_count != '0) begin
        last_launch_age : assert (launch_q[build_entry_q-1'b1].age == since_build_q);
        last_launch_offset : assert (launch_q[build_entry_q-1'b1].offset == offset_previous_q);
      end else if (frame_q != '0) begin
        last_launch_sending_age : assert (current_q.age == since_build_q);
        if (!free_offset_q) begin
          last_launch_sending :
          assert (COUNTDOWN_W'(frame_q) + COUNTDOWN_W'(GRANT_LAUNCH_LATENCY)
                  + COUNTDOWN_W'(offset_previous_q) == since_build_q);
        end
      end else begin
        last_launch_sent :
        assert (since_build_q >= COUNTDOWN_W'(GRANT_LAUNCH_LATENCY + GRANT_WORDS)
                                 + COUNTDOWN_W'(offset_previous_q));
      end
    end

    // Builds are at least S - 1 > GRANT_WORDS cycles apart, so a message held back
    // by the one before it still starts by LATEST_START cycles after its build.
    if (rst_n && (frame_q != '0)) begin
      current_started_in_time : assert (current_q.age <= COUNTDOWN_W'(frame_q) + LATEST_START);
      if (head.pending) begin
        current_built_before_head : assert (current_q.age >= head.age + BUILD_SPACING);
        if (!free_offset_q) begin
          after_current :
          assert (head.countdown >= COUNTDOWN_W'(GRANT_WORDS) - COUNTDOWN_W'(frame_q));
        end
      end
    end
  end

  for (genvar position = 1; position < GRANT_BUFFER; position++) begin : g_position
    launch_t earlier;
    launch_t later;

    assign earlier = launch_q[launch_head_q+ENTRY_W'(position-1)];
    assign later   = launch_q[launch_head_q+ENTRY_W'(position)];

    always_comb begin
      if (rst_n && later.pending) begin
        launches_in_order : assert (earlier.pending);
        launches_built_apart : assert (earlier.age >= later.age + BUILD_SPACING);
        if (!free_offset_q) begin
          launches_spaced :
          assert (later.countdown >= earlier.countdown + COUNTDOWN_W'(GRANT_WORDS));
        end
      end
    end
  end

  for (genvar entry = 0; entry < GRANT_BUFFER; entry++) begin : g_entry
    launch_t launch;

    assign launch = launch_q[entry];

    always_comb begin
      if (rst_n && !(sending_entry && (sender_head == ENTRY_W'(entry)))) begin
        entry_valid_matches : assert (u_port.entry_valid_q[entry] == launch.pending);
      end
      if (rst_n && !u_port.entry_valid_q[entry]) begin
        due_only_if_valid : assert (!u_port.entry_due_q[entry]);
      end
      if (rst_n && !free_offset_q) begin
        rule_never_waits : assert (!launch.waited);
      end
      if (rst_n && launch.pending) begin
        countdown_bound :
        assert (launch.countdown <= COUNTDOWN_W'(GRANT_LAUNCH_LATENCY - 1 + OFFSET_MAX));
        age_bound : assert (launch.age <= LATEST_START);
        entry_offset_bound : assert (launch.offset <= OFFSET_LIMIT);
        due_flag_matches : assert (u_port.entry_due_q[entry] == (launch.countdown == '0));
        waited_only_when_due : assert (!launch.waited || (launch.countdown == '0));
        entry_matches :
        assert ((u_port.entry_q[entry].offset == launch.offset)
                && (u_port.entry_q[entry].restart == launch.restart)
                && (u_port.entry_q[entry].uc_valid == launch.uc.valid)
                && (!launch.uc.valid
                    || ((u_port.entry_q[entry].uc_port == launch.uc.port)
                        && (u_port.entry_q[entry].uc_class == launch.uc.cls)))
                && (u_port.entry_q[entry].mc_subslot == launch.mc_subslot)
                && (u_port.entry_q[entry].uc_second.valid == launch.uc_second.valid)
                && (!launch.uc_second.valid
                    || ((u_port.entry_q[entry].uc_second.port == launch.uc_second.port)
                        && (u_port.entry_q[entry].uc_second.cls == launch.uc_second.cls))));
        if (!free_offset_q) begin
          waiting_not_due : assert (launch.countdown != '0 || (launch_head_q == ENTRY_W'(entry)));
        end
      end
      if (rst_n && launch.pending && (launch.countdown != '0)) begin
        stamp_matches :
        assert (u_port.entry_q[entry].stamp == timer_q + STAMP_W'(launch.countdown - 1'b1));
        countdown_matches_age :
        assert (launch.countdown + launch.age
                == COUNTDOWN_W'(GRANT_LAUNCH_LATENCY) + COUNTDOWN_W'(launch.offset));
      end
      if (rst_n && launch.pending && (launch.countdown == '0)) begin
        overdue_age :
        assert (launch.age >= COUNTDOWN_W'(GRANT_LAUNCH_LATENCY) + COUNTDOWN_W'(launch.offset));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  // A message follows the previous one back to back after an offset fall, a
  // launch at the largest offset still waits when the next one is built, and,
  // with a free offset, a message starts after its stamp behind another.
  logic frame_end_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_end_q <= 1'b0;
    end else begin
      frame_end_q <= (frame_q == 3'd7);
    end
  end

  always_comb begin
    if (rst_n) begin
      offset_fall_back_to_back :
      cover (head_due && frame_end_q && (head.offset < current_q.offset));
      largest_offset_waits : cover (build && head.pending && (head.offset == OFFSET_LIMIT));
      late_start : cover (late_event);
    end
  end

endmodule
