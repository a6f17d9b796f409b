// =============================================================================
// tb_lx_crx.sv : lx_crx unit testbench with a message-level model
// =============================================================================

module tb_lx_crx;
  import lx_pkg::*;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  localparam int S = SLOT_CYCLES;
  localparam int RUN_START = 3 * S + 5;
  localparam int DIRECT_SLOTS = 24;
  localparam int RANDOM_SLOTS = 160;
  localparam int MAX_SLOTS = DIRECT_SLOTS + RANDOM_SLOTS + 8;
  localparam int BURST = 5;
  localparam int CRC_ERROR = 0;
  localparam int SEQ_GAP = 1;
  localparam int LANE_DROP = 2;
  localparam int LANE_SLIP = 3;
  localparam int FIELD_ERROR = 4;

  // Wire fields of one request message
  typedef struct {
    bit [7:0]  seq;
    bit [7:0]  ack_tag;
    bit [5:0]  inc_port[2];
    bit [1:0]  inc_class[2];
    bit [3:0]  inc_count[2];
    bit [7:0]  free;
    bit        refresh_valid;
    bit [5:0]  refresh_port;
    bit [1:0]  refresh_class;
    bit [11:0] refresh_count;
    bit [7:0]  credit_tag;
    bit        restart_ack;
    bit [63:0] bitmap;
    bit        announce_valid;
    bit [3:0]  announce_seq;
    bit [1:0]  announce_class;
    bit        corrupt;
  } message_t;

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  logic                                clk = 1'b0;
  logic                                rst_n = 1'b0;
  lx_timebase_t                        timebase;
  lx_timebase_t                        ahead;
  word_t        [PORTS-1:0]            ctl_word;
  lx_update_t   [PORTS-1:0]            crx_all_update;
  port_vec_t                           crx_all_live;
  cycle_t       [PORTS-1:0]            crx_csr_phase;
  port_vec_t                           crx_csr_phase_valid;
  logic         [      4:0][PORTS-1:0] crx_csr_event;
  logic         [      7:0]            quiet_slots = '0;
  logic         [      7:0]            quiet_slots_ahead = '0;
  lx_cfg_t                             csr_all_cfg_ahead;

  always_comb begin
    csr_all_cfg_ahead             = CFG_RESET;
    csr_all_cfg_ahead.quiet_slots = quiet_slots_ahead;
  end

  lx_crx u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .slot_all_timebase  (timebase),
      .slot_all_ahead     (ahead),
      .csr_all_cfg_ahead  (csr_all_cfg_ahead),
      .ctl_word_i         (ctl_word),
      .crx_all_update     (crx_all_update),
      .crx_all_live       (crx_all_live),
      .crx_csr_phase      (crx_csr_phase),
      .crx_csr_phase_valid(crx_csr_phase_valid),
      .crx_csr_event      (crx_csr_event)
  );

  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Reference CRC, bit serial
  // ---------------------------------------------------------------------------
  function automatic bit [15:0] ref_crc_bits(input bit [15:0] crc, input bit [31:0] data,
                                             input int bits);
    bit feedback;
    for (int index = bits - 1; index >= 0; index--) begin
      feedback = crc[15] ^ data[index];
      crc = {crc[14:0], 1'b0};
      if (feedback) crc = crc ^ 16'h1021;
    end
    return crc;
  endfunction

  function automatic bit [15:0] ref_crc_message(input word_t words[6]);
    bit [15:0] crc = 16'hFFFF;
    for (int index = 0; index < 5; index++) crc = ref_crc_bits(crc, words[index], 32);
    return ref_crc_bits(crc, {16'h0, words[5][31:16]}, 16);
  endfunction

  // ---------------------------------------------------------------------------
  // Message encoding
  // ---------------------------------------------------------------------------
  function automatic void encode(input message_t message, output word_t words[6]);
    words[0] = {16'hFB5A, message.seq, message.ack_tag};
    words[1] = {
      message.inc_port[0],
      message.inc_class[0],
      message.inc_count[0],
      message.inc_port[1],
      message.inc_class[1],
      message.inc_count[1],
      message.free
    };
    words[2] = {
      message.refresh_valid,
      message.refresh_port,
      message.refresh_class,
      message.refresh_count,
      message.credit_tag,
      message.restart_ack,
      2'b00
    };
    words[3] = message.bitmap[63:32];
    words[4] = message.bitmap[31:0];
    words[5] = {message.announce_valid, message.announce_seq, message.announce_class, 9'h0, 16'h0};
    words[5][15:0] = ref_crc_message(words);
    if (message.corrupt) words[5][0] = !words[5][0];
  endfunction

  function automatic message_t random_message(input bit [7:0] seq);
    message_t message;
    message.seq = seq;
    message.ack_tag = 8'($urandom);
    for (int index = 0; index < 2; index++) begin
      message.inc_port[index]  = 6'($urandom_range(0, 63));
      message.inc_class[index] = 2'($urandom);
      message.inc_count[index] = ($urandom_range(0, 3) == 0) ? 4'd0 : 4'($urandom);
    end
    message.free          = 8'($urandom);
    message.refresh_valid = 1'($urandom);
    message.refresh_port  = 6'($urandom);
    message.refresh_class = 2'($urandom);
    message.refresh_count = 12'($urandom);
    message.credit_tag    = 8'($urandom);
    message.restart_ack   = ($urandom_range(0, 7) == 0);
    case ($urandom_range(
        0, 5
    ))
      0:       message.bitmap = '0;
      1:       message.bitmap = 64'(1) << $urandom_range(0, 63);
      default: message.bitmap = {$urandom, $urandom};
    endcase
    message.announce_valid = 1'($urandom);
    message.announce_seq   = 4'($urandom);
    message.announce_class = 2'($urandom);
    message.corrupt        = ($urandom_range(0, 29) == 0);
    return message;
  endfunction

  // ---------------------------------------------------------------------------
  // Word plan and timebase plan
  // ---------------------------------------------------------------------------
  word_t plan[longint];
  bit    stray_starts = 1'b0;
  int    busy_until[PORTS];
  int    slot_length[MAX_SLOTS];
  int    boundary[MAX_SLOTS];

  function automatic longint plan_key(input int cycle, input int lane);
    return longint'(cycle) * 128 + lane;
  endfunction

  // Place a message whose last word is in the given absolute cycle
  function automatic bit place(input int lane, input int last_cycle, input message_t message);
    word_t words[6];
    if (last_cycle - 5 <= busy_until[lane]) return 1'b0;
    encode(message, words);
    for (int index = 0; index < 6; index++) plan[plan_key(last_cycle-5+index, lane)] = words[index];
    busy_until[lane] = last_cycle;
    return 1'b1;
  endfunction

  function automatic word_t idle_word(input int lane);
    word_t word;
    if (lane % 3 != 0) return IDLE_WORD;
    word = $urandom;
    // In random runs lane 3 sees a stray start code now and then, which opens a false frame
    if (word[31:16] == 16'hFB5A || !stray_starts || lane != 3 || $urandom_range(0, 199) != 0) begin
      if (word[31:16] == 16'hFB5A) word[31:16] = 16'h0707;
    end else begin
      word[31:16] = 16'hFB5A;
    end
    return word;
  endfunction

  // ---------------------------------------------------------------------------
  // Reference model, one lane at a time
  // ---------------------------------------------------------------------------
  int               model_position     [PORTS];
  word_t            model_words        [PORTS] [6];
  bit               model_pending      [PORTS];
  word_t            model_pending_words[PORTS] [6];
  cycle_t           model_pending_cycle[PORTS];
  bit               model_awaiting     [PORTS];
  bit         [7:0] model_expected     [PORTS];
  lx_update_t       model_buffer       [PORTS] [$];
  lx_update_t       model_update       [PORTS];
  bit               model_live         [PORTS];
  cycle_t           model_phase        [PORTS];
  bit               model_phase_valid  [PORTS];
  bit         [4:0] model_event        [PORTS];
  bit               model_pending_quiet[PORTS];
  bit               model_started;
  bit               model_quiet_done;
  int               model_quiet_limit;

  function automatic void model_reset();
    model_started     = 1'b0;
    model_quiet_done  = 1'b0;
    model_quiet_limit = 0;
    for (int lane = 0; lane < PORTS; lane++) begin
      model_position[lane] = -1;
      model_pending[lane]  = 1'b0;
      model_awaiting[lane] = 1'b1;
      model_expected[lane] = 8'd0;
      model_buffer[lane].delete();
      model_update[lane]      = '0;
      model_live[lane]        = 1'b0;
      model_phase[lane]       = '0;
      model_phase_valid[lane] = 1'b0;
      model_event[lane]       = '0;
    end
  endfunction

  function automatic bit port_ok(input bit [5:0] port);
    return int'(port) < PORTS;
  endfunction

  function automatic bit class_ok(input bit [1:0] cls);
    return int'(cls) < CLASSES;
  endfunction

  // Decode a message into its update record, returning 1 when a field is bad
  function automatic bit decode(input word_t words[6], input bit restart,
                                output lx_update_t update);
    bit bad = 1'b0;
    bit [63:0] bitmap;
    update         = '0;
    update.valid   = 1'b1;
    update.restart = restart;
    update.seq     = words[0][15:8];
    update.ack_tag = words[0][7:0];
    for (int index = 0; index < 2; index++) begin
      bit [11:0] field = (index == 0) ? words[1][31:20] : words[1][19:8];
      if (field[3:0] != 0) begin
        if (port_ok(field[11:6]) && class_ok(field[5:4])) begin
          update.inc[index].valid = 1'b1;
          update.inc[index].port  = port_t'(field[11:6]);
          update.inc[index].cls   = class_t'(field[5:4]);
          update.inc[index].count = field[3:0];
        end else begin
          bad = 1'b1;
        end
      end
    end
    update.credit.free = words[1][7:0];
    update.credit.tag  = words[2][10:3];
    if (words[2][31]) begin
      if (port_ok(words[2][30:25]) && class_ok(words[2][24:23])) begin
        update.refresh.valid = 1'b1;
        update.refresh.port  = port_t'(words[2][30:25]);
        update.refresh.cls   = class_t'(words[2][24:23]);
        update.refresh.count = words[2][22:11];
      end else begin
        bad = 1'b1;
      end
    end
    bitmap = {words[3], words[4]};
    for (int port = PORTS; port < 64; port++) bitmap[port] = 1'b0;
    if (words[5][31]) begin
      if (class_ok(words[5][26:25]) && bitmap != 0) begin
        update.announce.valid  = 1'b1;
        update.announce.seq    = words[5][30:27];
        update.announce.cls    = class_t'(words[5][26:25]);
        update.announce.bitmap = port_vec_t'(bitmap);
      end else begin
        bad = 1'b1;
      end
    end
    return bad;
  endfunction

  // Quiet slots 0 to Q - 1, with Q taken at b(0)
  function automatic bit model_quiet(input lx_timebase_t tb);
    if (!tb.running) return 1'b0;
    if (!model_started) begin
      model_started     = 1'b1;
      model_quiet_limit = int'(quiet_slots);
    end
    if (!model_quiet_done && int'(tb.slot) < model_quiet_limit) return 1'b1;
    model_quiet_done = 1'b1;
    return 1'b0;
  endfunction

  // Model the clock edge that ends a cycle with the given inputs
  function automatic void model_edge(input lx_timebase_t tb, input word_t [PORTS-1:0] words);
    bit quiet = model_quiet(tb);
    for (int lane = 0; lane < PORTS; lane++) begin
      bit [4:0] events = '0;

      // Slot end
      if (tb.last) begin
        if (model_update[lane].valid && model_update[lane].restart) model_live[lane] = 1'b1;
        model_update[lane] = (model_buffer[lane].size() != 0) ? model_buffer[lane].pop_front() : '0;
      end

      // Message ended in the previous cycle
      if (model_pending[lane]) begin
        word_t w[6] = model_pending_words[lane];
        model_pending[lane] = 1'b0;
        if (ref_crc_message(w) != w[5][15:0]) begin
          events[CRC_ERROR] = 1'b1;
        end else begin
          model_phase[lane]       = model_pending_cycle[lane];
          model_phase_valid[lane] = 1'b1;
          if (!model_pending_quiet[lane] && (!model_awaiting[lane] || w[2][2])) begin
            bit restart = model_awaiting[lane];
            if (!restart && w[0][15:8] != model_expected[lane]) events[SEQ_GAP] = 1'b1;
            model_expected[lane] = w[0][15:8] + 8'd1;
            model_awaiting[lane] = 1'b0;
            if (model_buffer[lane].size() == 2) begin
              events[LANE_DROP] = 1'b1;
            end else begin
              lx_update_t update;
              if (model_buffer[lane].size() == 1) events[LANE_SLIP] = 1'b1;
              if (decode(w, restart, update)) events[FIELD_ERROR] = 1'b1;
              model_buffer[lane].push_back(update);
            end
          end
        end
      end
      model_event[lane] = events;

      // Deframe this cycle's word
      if (tb.running) begin
        if (model_position[lane] < 0) begin
          if (words[lane][31:16] == 16'hFB5A) begin
            model_words[lane][0] = words[lane];
            model_position[lane] = 1;
          end
        end else begin
          model_words[lane][model_position[lane]] = words[lane];
          model_position[lane]++;
          if (model_position[lane] == 6) begin
            model_pending[lane]       = 1'b1;
            model_pending_words[lane] = model_words[lane];
            model_pending_cycle[lane] = tb.cycle;
            model_pending_quiet[lane] = quiet;
            model_position[lane]      = -1;
          end
        end
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Result bookkeeping
  // ---------------------------------------------------------------------------
  int passed = 0;
  int failed = 0;
  int mismatches = 0;
  int event_total[5];
  int event_lane[PORTS][5];
  lx_update_t seen_update[longint];
  bit seen_live[longint];

  function automatic void check(input string name, input bit ok);
    if (ok) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s", name);
    end
  endfunction

  function automatic bit same_update(input lx_update_t dut, input lx_update_t expected);
    if (dut.valid != expected.valid) return 1'b0;
    if (!expected.valid) return 1'b1;
    if (dut.restart != expected.restart || dut.seq != expected.seq ||
        dut.ack_tag != expected.ack_tag || dut.credit != expected.credit)
      return 1'b0;
    for (int index = 0; index < 2; index++) begin
      if (dut.inc[index].valid != expected.inc[index].valid) return 1'b0;
      if (expected.inc[index].valid && dut.inc[index] != expected.inc[index]) return 1'b0;
    end
    if (dut.refresh.valid != expected.refresh.valid) return 1'b0;
    if (expected.refresh.valid && dut.refresh != expected.refresh) return 1'b0;
    if (dut.announce.valid != expected.announce.valid) return 1'b0;
    if (expected.announce.valid && dut.announce != expected.announce) return 1'b0;
    return 1'b1;
  endfunction

  function automatic void compare(input int cycle, input int slot, input bit boundary_cycle);
    for (int lane = 0; lane < PORTS; lane++) begin
      bit [4:0] dut_events;
      for (int index = 0; index < 5; index++) dut_events[index] = crx_csr_event[index][lane];
      if (!same_update(
              crx_all_update[lane], model_update[lane]
          ) || crx_all_live[lane] != model_live[lane] ||
              crx_csr_phase_valid[lane] != model_phase_valid[lane] ||
              (model_phase_valid[lane] && crx_csr_phase[lane] != model_phase[lane]) ||
              dut_events != model_event[lane]) begin
        mismatches++;
        if (mismatches <= 10) begin
          $display(
              "MISMATCH cycle %0d lane %0d: update %h/%h live %b/%b phase %0d,%b/%0d,%b ev %b/%b",
              cycle, lane, crx_all_update[lane], model_update[lane], crx_all_live[lane],
              model_live[lane], crx_csr_phase[lane], crx_csr_phase_valid[lane], model_phase[lane],
              model_phase_valid[lane], dut_events, model_event[lane]);
        end
      end
      for (int index = 0; index < 5; index++) begin
        event_total[index] += int'(dut_events[index]);
        event_lane[lane][index] += int'(dut_events[index]);
      end
      if (boundary_cycle) begin
        seen_update[plan_key(slot, lane)] = crx_all_update[lane];
        seen_live[plan_key(slot, lane)]   = crx_all_live[lane];
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Directed plan
  // ---------------------------------------------------------------------------
  // Directed lanes: 0 normal, 1 sequence gap, 2 CRC error, 3 slip, 4 drop,
  // 5 field checks, 6 cut-off, 7 start code in data and back to back.
  function automatic message_t plain(input int lane, input int number);
    message_t message;
    message                = random_message(8'(number));
    message.seq            = 8'(100 + lane + number);
    message.restart_ack    = 1'b0;
    message.corrupt        = 1'b0;
    message.inc_port[0]    = 6'(lane % PORTS);
    message.inc_class[0]   = 2'(CLASSES - 1);
    message.inc_count[0]   = 4'd3;
    message.inc_count[1]   = 4'd0;
    message.refresh_valid  = 1'b0;
    message.announce_valid = 1'b0;
    return message;
  endfunction

  int place_failures;

  function automatic void plan_directed();
    message_t message;
    int       mid = S / 2 - 1;
    plan.delete();
    place_failures = 0;
    for (int index = 0; index < MAX_SLOTS; index++) begin
      slot_length[index] = S;
      boundary[index] = RUN_START + index * S;
    end
    for (int lane = 0; lane < PORTS; lane++) busy_until[lane] = -100;

    for (int lane = 0; lane < PORTS; lane++) begin
      // Before running: a restart message that must be ignored
      message = plain(lane, 0);
      message.restart_ack = 1'b1;
      place_failures += int'(!place(lane, RUN_START - 8, message));

      // Slot 1: no restart_ack, ignored but CRC-good
      place_failures += int'(!place(lane, boundary[1] + mid, plain(lane, 0)));

      // Slot 2: restart message
      message = plain(lane, 0);
      message.restart_ack = 1'b1;
      place_failures += int'(!place(lane, boundary[2] + mid, message));

      // Slot 3: repeated acknowledge, handled normally
      message = plain(lane, 1);
      message.restart_ack = 1'b1;
      place_failures += int'(!place(lane, boundary[3] + mid, message));

      // Slots 4 to 19: one message per slot, then lane specific cases
      for (int slot = 4; slot < 20; slot++) begin
        int number = slot - 2;
        message = plain(lane, number);
        if (lane == 1 && slot >= 6) message.seq = 8'(100 + lane + number + 1);
        if (lane == 2 && slot == 6) message.corrupt = 1'b1;
        if (lane == 5 && slot == 6) begin
          message.announce_valid = 1'b1;
          message.bitmap         = '0;
        end
        if (lane == 5 && slot == 7) begin
          message.announce_valid = 1'b1;
          message.announce_class = 2'(CLASSES - 1);
          message.bitmap         = 64'h8000_0000_0000_0002;
        end
        if (lane == 5 && slot == 8) begin
          message.inc_port[0]    = 6'(PORTS - 1);
          message.inc_port[1]    = 6'(63);
          message.inc_count[1]   = 4'd5;
          message.refresh_valid  = 1'b1;
          message.refresh_port   = 6'(63);
          message.refresh_class  = 2'(3);
          message.announce_valid = 1'b1;
          message.announce_class = 2'(3);
          message.bitmap         = 64'h0000_0000_0000_0001;
        end
        if (lane == 6 && slot == 8) begin
          // Last word three cycles before b(9), then two before b(11)
          place_failures += int'(!place(lane, boundary[9] - 3, message));
          continue;
        end
        if (lane == 6 && slot == 10) begin
          place_failures += int'(!place(lane, boundary[11] - 2, message));
          continue;
        end
        if (lane == 6 && (slot == 9 || slot == 11)) continue;
        if (lane == 7 && slot == 6) message.bitmap = 64'hFB5A_0000_FB5A_0001;
        if (lane == 3 && slot == 8) begin
          message_t extra = plain(lane, number);
          extra.seq = 8'(message.seq + 1);
          place_failures += int'(!place(lane, boundary[slot], message));
          place_failures += int'(!place(lane, boundary[slot] + S - 4, extra));
          continue;
        end
        if (lane == 3 && slot == 9) continue;
        // Lane 4 sends a burst of back-to-back messages, then drains
        if (lane == 4 && slot == 8) begin
          for (int index = 0; index < BURST; index++) begin
            message_t burst = plain(lane, number + index);
            place_failures += int'(!place(lane, boundary[slot] + 6 * index, burst));
          end
          continue;
        end
        if (lane == 4 && slot > 8 && slot < 16) continue;
        if (lane == 7 && slot == 8) begin
          message_t second = plain(lane, number);
          second.seq = 8'(message.seq + 1);
          place_failures += int'(!place(lane, boundary[slot] + 1, message));
          place_failures += int'(!place(lane, boundary[slot] + 7, second));
          continue;
        end
        if (lane == 7 && slot == 9) continue;
        place_failures += int'(!place(lane, boundary[slot] + mid, message));
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Random plan
  // ---------------------------------------------------------------------------
  int random_placed;

  function automatic void plan_random(input int first_slot, input int slots);
    bit [7:0] seq[PORTS];
    random_placed = 0;
    for (int lane = 0; lane < PORTS; lane++) seq[lane] = 8'($urandom);
    for (int slot = first_slot; slot < first_slot + slots; slot++) begin
      for (int lane = 0; lane < PORTS; lane++) begin
        int       count = 1;
        message_t message;
        // Every fourth lane sends many double slots to reach LANE_DROP
        if (lane % 4 == 1) begin
          case ($urandom_range(
              0, 9
          ))
            0:       count = 0;
            1, 2, 3: count = 2;
            default: count = 1;
          endcase
        end else begin
          case ($urandom_range(
              0, 19
          ))
            0:       count = 0;
            1:       count = 2;
            default: count = 1;
          endcase
        end
        for (int index = 0; index < count; index++) begin
          int phase = (count == 1) ? $urandom_range(0, S - 4) : (index == 0 ? 0 : S - 4);
          message = random_message(seq[lane]);
          seq[lane] += ($urandom_range(0, 29) == 0) ? 8'd2 : 8'd1;
          random_placed += place(lane, boundary[slot] + phase, message);
        end
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Checks on the directed episode
  // ---------------------------------------------------------------------------
  function automatic bit upd_has(input int slot, input int lane, input int seq);
    longint key = plan_key(slot, lane);
    return seen_update.exists(key) && seen_update[key].valid && seen_update[key].seq == 8'(seq);
  endfunction

  function automatic void check_directed();
    bit ok;
    int mid_lane = (PORTS > 8) ? 8 : 0;

    // Nothing before the restart message is applied
    ok = 1'b1;
    for (int lane = 0; lane < PORTS; lane++) begin
      for (int slot = 1; slot < 3; slot++) begin
        if (!seen_update.exists(plan_key(slot, lane)) || seen_update[plan_key(slot, lane)].valid)
          ok = 1'b0;
      end
    end
    check("ignored_before_restart", ok);

    // Restart record in slot 3, live from b(4)
    ok = 1'b1;
    for (int lane = 0; lane < PORTS; lane++) begin
      if (!upd_has(3, lane, 100 + lane) || !seen_update[plan_key(3, lane)].restart) ok = 1'b0;
      if (seen_live[plan_key(3, lane)] || !seen_live[plan_key(4, lane)]) ok = 1'b0;
      if (!upd_has(4, lane, 101 + lane) || seen_update[plan_key(4, lane)].restart) ok = 1'b0;
    end
    check("restart_record_and_live", ok);

    // Normal lane: slot s message applied in s + 1
    ok = 1'b1;
    for (int slot = 5; slot < 21; slot++) ok &= upd_has(slot, mid_lane, 100 + mid_lane + slot - 3);
    check("one_message_per_slot", ok && event_lane[mid_lane][SEQ_GAP] == 0);

    check("seq_gap_once", event_lane[1][SEQ_GAP] == 1 && upd_has(7, 1, 100 + 1 + 4 + 1));
    check("crc_error_discards", event_lane[2][CRC_ERROR] == 1 && !seen_update[plan_key(7, 2
          )].valid);
    check("slip_applies_late",
          event_lane[3][LANE_SLIP] == 1 && event_lane[3][LANE_DROP] == 0 && upd_has(
          9, 3, 100 + 3 + 6) && upd_has(10, 3, 100 + 3 + 7) && upd_has(11, 3, 100 + 3 + 8));
    // Burst: buffered messages leave one per slot in order, the rest are dropped
    begin
      int drops = event_lane[4][LANE_DROP];
      int next = 0;
      ok = drops >= 1 && event_lane[4][LANE_SLIP] >= 1;
      for (int slot = 9; slot < 9 + BURST - drops; slot++) begin
        bit found = 1'b0;
        while (next < BURST && !found) begin
          found = upd_has(slot, 4, 100 + 4 + 6 + next);
          next++;
        end
        ok &= found;
      end
      ok &= !seen_update[plan_key(9+BURST-drops, 4)].valid;
      check("burst_drops_third_message", ok);
    end

    // Field checks on lane 5
    ok = !seen_update[plan_key(7, 5)].announce.valid;
    ok &= seen_update[plan_key(
        8, 5
    )].announce.valid && seen_update[plan_key(
        8, 5
    )].announce.bitmap == port_vec_t'((PORTS == 64) ? 64'h8000_0000_0000_0002 : 64'h2);
    ok &= seen_update[plan_key(
        9, 5
    )].inc[0].valid && seen_update[plan_key(
        9, 5
    )].inc[0].port == port_t'(PORTS - 1);
    ok &= seen_update[plan_key(9, 5)].inc[1].valid == (PORTS == 64 && CLASSES == 4);
    ok &= seen_update[plan_key(9, 5)].refresh.valid == (PORTS == 64 && CLASSES == 4);
    ok &= seen_update[plan_key(9, 5)].announce.valid == (CLASSES == 4);
    check("field_checks",
          ok && event_lane[5][FIELD_ERROR] == ((PORTS == 64 && CLASSES == 4) ? 1 : 2));

    check("cutoff_edges", upd_has(9, 6, 100 + 6 + 6) && !seen_update[plan_key(10, 6
          )].valid && !seen_update[plan_key(11, 6)].valid && upd_has(12, 6, 100 + 6 + 8
          ) && event_lane[6][LANE_SLIP] == 0);
    check("start_code_in_data", upd_has(7, 7, 100 + 7 + 4
          ) && event_lane[7][CRC_ERROR] == 0 && upd_has(9, 7, 100 + 7 + 6) && upd_has(
          10, 7, 100 + 7 + 7) && event_lane[7][LANE_SLIP] == 1);
  endfunction

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    timebase = '0;
    ahead    = '0;
    ctl_word = '0;

    // CRC check value of "123456789"
    begin
      bit [15:0] crc = 16'hFFFF;
      byte text[9] = '{"1", "2", "3", "4", "5", "6", "7", "8", "9"};
      foreach (text[index]) crc = ref_crc_bits(crc, {24'h0, text[index]}, 8);
      check("crc_check_value", crc == 16'h29B1);
    end

    // Directed episode at nominal slot length, without quiet slots
    quiet_slots = 8'd0;
    plan_directed();
    run_episode(DIRECT_SLOTS);
    check("directed_model_match", mismatches == 0);
    check("directed_plan_placed", place_failures == 0);
    check_directed();

    // Random traffic with slewed slots and three quiet slots, cut by a reset in mid-message
    stray_starts = 1'b1;
    quiet_slots  = 8'd3;
    prepare_random(RANDOM_SLOTS / 2);
    run_episode(RANDOM_SLOTS / 2);
    check("random_model_match", mismatches == 0);
    check("quiet_slots_give_no_update", quiet_updates(3) == 0 && quiet_phases() > 0);
    check("random_events_seen",
          event_total[CRC_ERROR] > 0 && event_total[SEQ_GAP] > 0 && event_total[LANE_SLIP] > 0 &&
          event_total[LANE_DROP] > 0 && event_total[FIELD_ERROR] > 0 &&
          random_placed > RANDOM_SLOTS * PORTS / 4);

    // Second random run after the reset. The quiet value falls to 0 in slot 1, which must not
    // shorten the quiet slots latched at b(0).
    quiet_slots         = 8'd2;
    quiet_change_cycle  = RUN_START + S + 2;
    quiet_changed_value = 8'd0;
    prepare_random(RANDOM_SLOTS / 2);
    run_episode(RANDOM_SLOTS / 2);
    check("reset_mid_traffic_model_match", mismatches == 0);
    check("quiet_slots_latched_at_start", quiet_updates(2) == 0);

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  // Slot lengths, restart messages and random traffic
  function automatic void prepare_random(input int slots);
    message_t message;
    for (int index = 0; index < MAX_SLOTS; index++) begin
      slot_length[index] = S;
      if (index > 4 && index < slots - 4) begin
        case ($urandom_range(
            0, 7
        ))
          0:       slot_length[index] = S - 1;
          1:       slot_length[index] = S + 1;
          default: slot_length[index] = S;
        endcase
      end
      boundary[index] = (index == 0) ? RUN_START : boundary[index-1] + slot_length[index-1];
    end
    for (int lane = 0; lane < PORTS; lane++) busy_until[lane] = -100;
    plan.delete();
    for (int lane = 0; lane < PORTS; lane++) begin
      message = random_message(8'($urandom));
      message.restart_ack = 1'b1;
      message.corrupt = 1'b0;
      void'(place(lane, boundary[1] + $urandom_range(0, S - 4), message));
    end
    plan_random(2, slots - 3);
    // A message that runs past the end, cut by the next reset
    for (int lane = 0; lane < PORTS; lane++) begin
      void'(place(lane, boundary[slots] + 2 - (lane % 4), random_message(8'($urandom))));
    end
  endfunction

  // Updates of slots 1 to quiet, which only messages of quiet slots could fill
  function automatic int quiet_updates(input int quiet);
    int count = 0;
    for (int slot = 1; slot <= quiet; slot++) begin
      for (int lane = 0; lane < PORTS; lane++) begin
        if (seen_update.exists(plan_key(slot, lane)) && seen_update[plan_key(slot, lane)].valid)
          count++;
      end
    end
    return count;
  endfunction

  // Lanes whose phase was set while the lanes were quiet
  bit quiet_phase_seen[PORTS];

  function automatic int quiet_phases();
    int count = 0;
    for (int lane = 0; lane < PORTS; lane++) count += int'(quiet_phase_seen[lane]);
    return count;
  endfunction

  int         quiet_change_cycle = -1;
  logic [7:0] quiet_changed_value = '0;

  // Timebase of one cycle. A stopped slot is S cycles long, and the sync pulse
  // cuts it short before RUN_START.
  function automatic lx_timebase_t timebase_view(input bit running, input int cycle_in_slot,
                                                 input int length, input int slot, input int cycle);
    lx_timebase_t view;
    view.running = running;
    view.start = running && cycle_in_slot == 0;
    view.cycle = cycle_t'(cycle_in_slot);
    view.slot = slot_t'(slot);
    view.last    = running ? (cycle_in_slot == length - 1) :
        (cycle_in_slot == S - 1 || cycle == RUN_START - 1);
    return view;
  endfunction

  // Timebase state of the next cycle
  function automatic void advance(input int cycle, inout bit running, inout int cycle_in_slot,
                                  inout int length, inout int slot);
    if (timebase_view(running, cycle_in_slot, length, slot, cycle).last) begin
      cycle_in_slot = 0;
      if (running) begin
        slot++;
        length = slot_length[slot];
      end
    end else begin
      cycle_in_slot++;
    end
    if (cycle + 1 == RUN_START) begin
      running       = 1'b1;
      cycle_in_slot = 0;
      slot          = 0;
      length        = slot_length[0];
    end
  endfunction

  // Drive the timebase of one cycle with its ahead view, and step the state.
  // As from lx_slot, the pulse that starts the scheduler is not announced ahead.
  function automatic void drive_timebase(input int cycle, inout bit running,
                                         inout int cycle_in_slot, inout int length, inout int slot);
    timebase = timebase_view(running, cycle_in_slot, length, slot, cycle);
    advance(cycle, running, cycle_in_slot, length, slot);
    ahead = timebase_view(running, cycle_in_slot, length, slot, cycle + 1);
    if (!running) ahead.last = (cycle_in_slot == S - 1);
  endfunction

  // Reset is asserted at a negative edge, so it can cut a message in half.
  task automatic run_episode(input int slots);
    bit running = 1'b0;
    int cycle_in_slot = 0;
    int length = S;
    int slot = 0;
    int slot_now;

    @(negedge clk);
    rst_n = 1'b0;
    quiet_slots_ahead = quiet_slots;
    model_reset();
    mismatches = 0;
    seen_update.delete();
    seen_live.delete();
    foreach (quiet_phase_seen[lane]) quiet_phase_seen[lane] = 1'b0;
    for (int index = 0; index < 5; index++) event_total[index] = 0;
    foreach (event_lane[lane, index]) event_lane[lane][index] = 0;
    for (int index = 0; index < 3; index++) begin
      @(negedge clk);
      for (int lane = 0; lane < PORTS; lane++) begin
        if (crx_all_update[lane].valid || crx_all_live[lane] || crx_csr_phase_valid[lane])
          mismatches++;
      end
    end
    rst_n = 1'b1;

    for (int cycle = 0; cycle < boundary[slots]; cycle++) begin
      slot_now = slot;
      drive_timebase(cycle, running, cycle_in_slot, length, slot);
      for (int lane = 0; lane < PORTS; lane++) begin
        ctl_word[lane] = plan.exists(plan_key(cycle, lane)) ? plan[plan_key(cycle, lane)] :
            idle_word(lane);
      end
      if (cycle == quiet_change_cycle) quiet_slots = quiet_changed_value;
      quiet_slots_ahead = (cycle + 1 == quiet_change_cycle) ? quiet_changed_value : quiet_slots;
      model_edge(timebase, ctl_word);

      @(negedge clk);
      if (timebase.running && slot_now < model_quiet_limit) begin
        for (int lane = 0; lane < PORTS; lane++)
        quiet_phase_seen[lane] |= crx_csr_phase_valid[lane];
      end
      compare(cycle, slot_now + (timebase.last ? 1 : 0), timebase.running && timebase.last);
    end

    // The timebase runs on through the cycle before the next reset
    drive_timebase(boundary[slots], running, cycle_in_slot, length, slot);
  endtask

endmodule
