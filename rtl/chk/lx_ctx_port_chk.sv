// =============================================================================
// lx_ctx_port_chk.sv : grant link sender assertions
// =============================================================================

module lx_ctx_port_chk
  import lx_pkg::*;
#(
    parameter int unsigned ENTRY_W = 2
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             build,
    input logic          [     ENTRY_W-1:0] build_entry,
    input offset_t                          slot_ctx_offset,
    input logic                             merge_all_live,
    // Only the unicast grants, the multicast sub-slots and the HOL flag are
    // checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input lx_in_grant_t                     merge_all_in_grant,
    input lx_mc_status_t                    mcib_ctx_status,
    /* verilator lint_on UNUSEDSIGNAL */
    input plane_t        [GRANT_BUFFER-1:0] ring_plane,
    input logic          [GRANT_BUFFER-1:0] entry_valid_q,
    input logic          [GRANT_BUFFER-1:0] entry_stamp_hit,
    input logic          [GRANT_BUFFER-1:0] entry_due_q,
    input logic          [     ENTRY_W-1:0] head_q,
    input logic                             head_pop,
    input logic                             send_active_q,
    input logic          [             2:0] send_index_q,
    input logic                             send_continue,
    input logic                             send_start,
    input word_t                            gnt_word_o,
    input logic                             late_event_q
);

  // Build to last word, with the largest offset. A start held back by the message before it
  // is no later, because builds are at least S - 1 > GRANT_WORDS cycles apart.
  localparam int unsigned LIFETIME_MAX = GRANT_LAUNCH_LATENCY + OFFSET_MAX + GRANT_WORDS;
  localparam int unsigned ENTRY_AGE_W = $clog2(LIFETIME_MAX + 2);
  localparam logic [2:0] CRC_INDEX = 3'(GRANT_WORDS - 1);

  // ---------------------------------------------------------------------------
  // Shadow CRC and fields of the message on the pin
  // ---------------------------------------------------------------------------
  logic [15:0] shadow_crc_q;
  logic [15:0] shadow_crc_d;
  logic        shadow_hol_q;
  logic        shadow_grant_q;
  logic        shadow_served_q;
  logic        continue_q;
  logic [ 2:0] index_q;

  assign shadow_crc_d = crc16_word((send_index_q == '0) ? CRC_INIT : shadow_crc_q, gnt_word_o);

  // Registered with reset rather than $past, so no attempt spans a reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      continue_q <= 1'b0;
      index_q    <= '0;
    end else begin
      continue_q <= send_continue;
      index_q    <= send_index_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_crc_q    <= CRC_INIT;
      shadow_hol_q    <= 1'b0;
      shadow_grant_q  <= 1'b0;
      shadow_served_q <= 1'b0;
    end else if (send_active_q) begin
      shadow_crc_q <= shadow_crc_d;
      if (send_index_q == 3'd2) begin
        shadow_hol_q   <= gnt_word_o[GRANT_WORD2_MC_HOL];
        shadow_grant_q <= gnt_word_o[GRANT_WORD2_MC_GRANT];
      end
      if (send_index_q == 3'd3) begin
        shadow_served_q <= |gnt_word_o;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Entry ages
  // ---------------------------------------------------------------------------
  logic [GRANT_BUFFER-1:0][ENTRY_AGE_W-1:0] entry_age_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_age_q <= '0;
    end else begin
      for (int entry = 0; entry < GRANT_BUFFER; entry++) begin
        if (!entry_valid_q[entry]) begin
          entry_age_q[entry] <= '0;
        end else if (entry_age_q[entry] != '1) begin
          entry_age_q[entry] <= entry_age_q[entry] + 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Buffer
  // ---------------------------------------------------------------------------
  no_overwrite :
  assert property (@(posedge clk) disable iff (!rst_n) build |-> !entry_valid_q[build_entry]);

  pop_of_valid_head :
  assert property (@(posedge clk) disable iff (!rst_n) head_pop |-> entry_valid_q[head_q]);

  start_of_valid_head :
  assert property (@(posedge clk) disable iff (!rst_n) send_start |-> entry_valid_q[head_q]);

  for (genvar entry = 0; entry < GRANT_BUFFER; entry++) begin : g_entry
    due_flag_of_valid_entry :
    assert property (@(posedge clk) disable iff (!rst_n)
        entry_due_q[entry] |-> entry_valid_q[entry]);

    lifetime_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        entry_age_q[entry] <= ENTRY_AGE_W'(LIFETIME_MAX));
  end

  // ---------------------------------------------------------------------------
  // Words on the pin
  // ---------------------------------------------------------------------------
  output_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(gnt_word_o));

  idle_between_messages :
  assert property (@(posedge clk) disable iff (!rst_n)
      !send_active_q |-> (gnt_word_o == IDLE_WORD));

  start_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      send_active_q && (send_index_q == '0) |-> (gnt_word_o[31:16] == GRANT_START_CODE));

  eight_words :
  assert property (@(posedge clk) disable iff (!rst_n)
      continue_q |-> send_active_q && (send_index_q == index_q + 3'd1));

  // The plane field holds the plane of matching 0 with PLANES > 1
  if (PLANES == 1) begin : g_single_plane
    word2_reserved :
    assert property (@(posedge clk) disable iff (!rst_n)
        send_active_q && (send_index_q == 3'd2) |-> (gnt_word_o[GRANT_WORD2_MC_SUBSLOT-1:0] == '0));

    no_plane :
    assert property (@(posedge clk) disable iff (!rst_n) ring_plane == '0);
  end else begin : g_planes
    word2_reserved :
    assert property (@(posedge clk) disable iff (!rst_n)
        send_active_q && (send_index_q == 3'd2)
        |-> (gnt_word_o[GRANT_WORD2_MC_SUBSLOT-1:GRANT_WORD2_PLANE+PLANE_W] == '0));

    word2_plane :
    assert property (@(posedge clk) disable iff (!rst_n)
        send_active_q && (send_index_q == 3'd2)
        |-> (gnt_word_o[GRANT_WORD2_PLANE+:PLANE_W] == ring_plane[head_q]));
  end

  no_mc_fields_without_hol :
  assert property (@(posedge clk) disable iff (!rst_n)
      send_active_q && (send_index_q == 3'd2) && !gnt_word_o[GRANT_WORD2_MC_HOL] |->
      (gnt_word_o[31:GRANT_WORD2_MC_EXPECTED_SEQ+MC_SEQ_W] == '0)
      && (gnt_word_o[GRANT_WORD2_MC_SUBSLOT+:SUBSLOTS] == '0));

  subslot_needs_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
      send_active_q && (send_index_q == 3'd2) && !gnt_word_o[GRANT_WORD2_MC_GRANT] |->
      (gnt_word_o[GRANT_WORD2_MC_SUBSLOT+:SUBSLOTS] == '0));

  no_second_unicast_fields_without_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      send_active_q && (send_index_q == 3'd2) && !gnt_word_o[GRANT_WORD2_UC_SECOND_VALID] |->
      (gnt_word_o[GRANT_WORD2_UC_SECOND_PORT+:WIRE_PORT_W] == '0)
      && (gnt_word_o[GRANT_WORD2_UC_SECOND_CLASS+:WIRE_CLASS_W] == '0));

  no_bitmaps_without_hol :
  assert property (@(posedge clk) disable iff (!rst_n)
      send_active_q && (send_index_q inside {3'd3, 3'd4, 3'd5, 3'd6}) && !shadow_hol_q |->
      (gnt_word_o == '0));

  grant_matches_served :
  assert property (@(posedge clk) disable iff (!rst_n)
      send_active_q && (send_index_q == 3'd4) |->
      (shadow_grant_q == (shadow_served_q || (gnt_word_o != '0))));

  crc_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      send_active_q && (send_index_q == CRC_INDEX) |->
      (gnt_word_o == {16'h0000, crc16_half(
      shadow_crc_q, 16'h0000
  )}));

  for (genvar bit_index = 0; bit_index < WIRE_BITMAP_W; bit_index++) begin : g_bitmap
    if (bit_index >= PORTS) begin : g_absent
      absent_port_zero :
      assert property (@(posedge clk) disable iff (!rst_n)
          send_active_q && (send_index_q inside {3'd3, 3'd4, 3'd5, 3'd6}) &&
          (send_index_q[0] == (bit_index >= WORD_W)) |->
          !gnt_word_o[bit_index%WORD_W]);
    end
  end

  // ---------------------------------------------------------------------------
  // Launch cycles
  // ---------------------------------------------------------------------------
  // Word 0 of an entry is due GRANT_LAUNCH_LATENCY + k cycles after its build.
  // Entries start in build order, each in its due cycle or, where the pin was
  // still busy in the cycle before, in the first cycle after a free one. Words 1
  // and 2 carry the fields given at the build.
  localparam int unsigned COUNTDOWN_W = OFFSET_W + 1;

  typedef struct packed {
    logic   valid;
    port_t  port;
    class_t cls;
  } unicast_t;

  logic     [GRANT_BUFFER-1:0]                  launch_pending_q;
  logic     [GRANT_BUFFER-1:0][COUNTDOWN_W-1:0] launch_countdown_q;
  offset_t  [GRANT_BUFFER-1:0]                  launch_offset_q;
  logic     [     ENTRY_W-1:0]                  launch_head_q;
  offset_t                                      launched_offset_q;
  logic     [GRANT_BUFFER-1:0]                  launch_restart_q;
  unicast_t [GRANT_BUFFER-1:0]                  launch_uc_q;
  unicast_t [GRANT_BUFFER-1:0]                  launch_second_q;
  logic     [GRANT_BUFFER-1:0][   SUBSLOTS-1:0] launch_subslot_q;
  logic                                         launched_restart_q;
  unicast_t                                     launched_uc_q;
  unicast_t                                     launched_second_q;
  logic     [    SUBSLOTS-1:0]                  launched_subslot_q;
  logic     [GRANT_BUFFER-1:0]                  launch_waited_q;
  logic                                         pin_free_q;
  logic                                         launch_due;
  logic                                         launch_start;
  logic                                         word0_on_pin;

  assign launch_due = launch_pending_q[launch_head_q] && (launch_countdown_q[launch_head_q] == '0);
  assign launch_start = launch_due && pin_free_q;
  assign word0_on_pin = send_active_q && (send_index_q == '0);

  // Free pin: idle or CRC word
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pin_free_q <= 1'b1;
    end else begin
      pin_free_q <= !send_active_q || (send_index_q == CRC_INDEX);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      launch_pending_q   <= '0;
      launch_countdown_q <= '0;
      launch_offset_q    <= '0;
      launch_head_q      <= '0;
      launched_offset_q  <= '0;
      launch_restart_q   <= '0;
      launch_uc_q        <= '0;
      launch_second_q    <= '0;
      launch_subslot_q   <= '0;
      launched_restart_q <= 1'b0;
      launched_uc_q      <= '0;
      launched_second_q  <= '0;
      launched_subslot_q <= '0;
      launch_waited_q    <= '0;
    end else begin
      for (int entry = 0; entry < GRANT_BUFFER; entry++) begin
        if (launch_pending_q[entry] && (launch_countdown_q[entry] != '0)) begin
          launch_countdown_q[entry] <= launch_countdown_q[entry] - 1'b1;
        end
        if (launch_pending_q[entry] && (launch_countdown_q[entry] == '0)
            && !(launch_start && (launch_head_q == ENTRY_W'(entry)))) begin
          launch_waited_q[entry] <= 1'b1;
        end
      end
      if (launch_start) begin
        launch_pending_q[launch_head_q] <= 1'b0;
        launch_head_q                   <= launch_head_q + 1'b1;
        launched_offset_q               <= launch_offset_q[launch_head_q];
        launched_restart_q              <= launch_restart_q[launch_head_q];
        launched_uc_q                   <= launch_uc_q[launch_head_q];
        launched_second_q               <= launch_second_q[launch_head_q];
        launched_subslot_q              <= launch_subslot_q[launch_head_q];
      end
      if (build) begin
        launch_pending_q[build_entry] <= 1'b1;
        launch_waited_q[build_entry] <= 1'b0;
        launch_countdown_q[build_entry] <= COUNTDOWN_W'(GRANT_LAUNCH_LATENCY - 1)
                                         + COUNTDOWN_W'(slot_ctx_offset);
        launch_offset_q[build_entry] <= slot_ctx_offset;
        launch_restart_q[build_entry] <= !merge_all_live;
        launch_uc_q[build_entry] <= '{
            valid: merge_all_in_grant.uc[0].valid,
            port: merge_all_in_grant.uc[0].port,
            cls: merge_all_in_grant.uc[0].cls
        };
        launch_second_q[build_entry] <= '{
            valid: merge_all_in_grant.uc[1].valid,
            port: merge_all_in_grant.uc[1].port,
            cls: merge_all_in_grant.uc[1].cls
        };
        launch_subslot_q[build_entry] <= mcib_ctx_status.hol_valid ?
            merge_all_in_grant.mc_subslot : '0;
      end
    end
  end

  launch_on_time :
  assert property (@(posedge clk) disable iff (!rst_n) word0_on_pin == launch_start);

  late_start_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      late_event_q == (launch_start && launch_waited_q[launch_head_q]));

  for (genvar entry = 0; entry < GRANT_BUFFER; entry++) begin : g_launch
    stamp_at_countdown_one :
    assert property (@(posedge clk) disable iff (!rst_n)
        launch_pending_q[entry] |->
        (entry_stamp_hit[entry] == (launch_countdown_q[entry] == COUNTDOWN_W'(1))));

    due_flag_after_stamp :
    assert property (@(posedge clk) disable iff (!rst_n)
        launch_pending_q[entry] |-> (entry_due_q[entry] == (launch_countdown_q[entry] == '0)));
  end

  message_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      send_active_q && (send_index_q == 3'd1) |->
      (gnt_word_o[GRANT_WORD1_OFFSET+:OFFSET_W] == launched_offset_q)
      && (gnt_word_o[GRANT_WORD1_RESTART] == launched_restart_q)
      && (gnt_word_o[GRANT_WORD1_UC_VALID] == launched_uc_q.valid)
      && (!launched_uc_q.valid
          || ((gnt_word_o[GRANT_WORD1_UC_PORT+:WIRE_PORT_W] == WIRE_PORT_W'(launched_uc_q.port))
              && (gnt_word_o[GRANT_WORD1_UC_CLASS+:WIRE_CLASS_W] == WIRE_CLASS_W'(launched_uc_q.cls)))));

  subslot_fields_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      send_active_q && (send_index_q == 3'd2) |->
      (gnt_word_o[GRANT_WORD2_MC_SUBSLOT+:SUBSLOTS] == launched_subslot_q)
      && (gnt_word_o[GRANT_WORD2_UC_SECOND_VALID] == launched_second_q.valid)
      && (!launched_second_q.valid
          || ((gnt_word_o[GRANT_WORD2_UC_SECOND_PORT+:WIRE_PORT_W]
               == WIRE_PORT_W'(launched_second_q.port))
              && (gnt_word_o[GRANT_WORD2_UC_SECOND_CLASS+:WIRE_CLASS_W]
                  == WIRE_CLASS_W'(launched_second_q.cls)))));

endmodule

bind lx_ctx_port lx_ctx_port_chk #(
    .ENTRY_W(ENTRY_W)
) u_lx_ctx_port_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .build             (build),
    .build_entry       (build_entry),
    .slot_ctx_offset   (slot_ctx_offset),
    .merge_all_live    (merge_all_live),
    .merge_all_in_grant(merge_all_in_grant),
    .mcib_ctx_status   (mcib_ctx_status),
    .ring_plane        (ring_plane),
    .entry_valid_q     (entry_valid_q),
    .entry_stamp_hit   (entry_stamp_hit),
    .entry_due_q       (entry_due_q),
    .head_q            (head_q),
    .head_pop          (head_pop),
    .send_active_q     (send_active_q),
    .send_index_q      (send_index_q),
    .send_continue     (send_continue),
    .send_start        (send_start),
    .gnt_word_o        (gnt_word_o),
    .late_event_q      (late_event_q)
);
