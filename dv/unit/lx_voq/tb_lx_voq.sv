// =============================================================================
// tb_lx_voq.sv : lx_voq unit testbench with counter model
// =============================================================================

module tb_lx_voq;
  import lx_pkg::*;

  // ---------------------------------------------------------------------------
  // Test length
  // ---------------------------------------------------------------------------
  localparam int SLOTS_PER_PHASE = 700;
  localparam int PHASES = 2;
  localparam int BANKS = (PORTS + 1) / 2;
  localparam int HOT_OUTPUTS = 3;
  localparam int GRANTS = SPEEDUP_AVAILABLE ? SUBSLOTS : 1;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic                                  clk;
  logic                                  rst_n;
  lx_timebase_t                          timebase;
  lx_timebase_t                          ahead;
  lx_update_t     [PORTS-1:0]            update;
  lx_match_info_t                        info;
  lx_in_grant_t   [PORTS-1:0]            in_grant;
  voq_row_t       [PORTS-1:0]            request;
  voq_row_t       [PORTS-1:0]            request_second;
  logic                                  init_busy;
  logic           [      1:0][PORTS-1:0] voq_event;

  lx_voq u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .slot_all_timebase (timebase),
      .slot_all_ahead    (ahead),
      .crx_all_update    (update),
      .merge_all_info    (info),
      .merge_all_in_grant(in_grant),
      .voq_ucm_request   (request),
      .voq_ucm_request_second(request_second),
      .voq_csr_init_busy (init_busy),
      .voq_csr_event     (voq_event)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Counter model
  // ---------------------------------------------------------------------------
  int count_model       [PORTS] [PORTS] [CLASSES];
  bit expect_request    [PORTS] [PORTS] [CLASSES];
  bit expect_second     [PORTS] [PORTS] [CLASSES];
  bit history_valid     [  256] [PORTS] [GRANTS];
  int history_output    [  256] [PORTS] [GRANTS];
  int history_class     [  256] [PORTS] [GRANTS];
  int drop_expected     [PORTS];
  int clamp_expected    [PORTS];
  int drop_seen         [PORTS];
  int clamp_seen        [PORTS];
  int clamp_prior       [PORTS];
  int errors;
  int clear_cycles;
  longint cycle_count;
  longint clamp_due[$];
  int clamp_due_input[$];
  int clamp_cycles_checked;
  int clamps_fifth;
  int debug_input = -1;
  int checks;
  int refreshes_used;
  int refreshes_dropped;
  int clamps_total;
  int merges_total;
  int pairs_same_voq;
  int pairs_same_output;
  int pairs_two_outputs;
  int second_alone;

  function automatic void model_clear();
    foreach (count_model[i, o, c]) count_model[i][o][c] = 0;
    foreach (expect_request[i, o, c]) expect_request[i][o][c] = 0;
    foreach (expect_second[i, o, c]) expect_second[i][o][c] = 0;
    foreach (history_valid[x, i, g]) history_valid[x][i][g] = 0;
  endfunction

  function automatic void fail(string text);
    errors++;
    if (errors <= 20) $display("ERROR t=%0t slot=%0d: %s", $time, timebase.slot, text);
  endfunction

  // Requests for M(m): counter after slot m - 1 less the grants of M(m - 1)
  function automatic void model_requests();
    for (int i = 0; i < PORTS; i++) begin
      for (int o = 0; o < PORTS; o++) begin
        for (int c = 0; c < CLASSES; c++) begin
          int granted;
          granted = 0;
          for (int g = 0; g < GRANTS; g++) begin
            if (info.valid && in_grant[i].uc[g].valid && (int'(in_grant[i].uc[g].port) == o)
                && (int'(in_grant[i].uc[g].cls) == c)) begin
              granted++;
            end
          end
          expect_request[i][o][c] = (count_model[i][o][c] - granted) >= 1;
          expect_second[i][o][c]  = SPEEDUP_AVAILABLE && ((count_model[i][o][c] - granted) >= 2);
        end
      end
    end
  endfunction

  // Updates of slot m with the grant of M(m - 1)
  function automatic void model_apply(int slot);
    for (int i = 0; i < PORTS; i++) begin
      int delta          [PORTS] [CLASSES];
      bit touched        [PORTS];
      int last_operation [PORTS];
      int grant_output;
      int second_output;
      bit refresh_use;
      int distance;
      int refresh_result;
      int operations;
      foreach (delta[o, c]) delta[o][c] = 0;
      foreach (touched[o]) touched[o] = 0;
      operations   = 0;
      grant_output = -1;
      if (debug_input == i) begin
        // Counts of output 2 for the classes of the build
        string counts;
        counts = "";
        for (int c = 0; c < CLASSES; c++) counts = {counts, $sformatf(" %0d", count_model[i][2][c])};
        $display(
            "DBG slot %0d in %0d: g v%0d %0d/%0d uv%0d inc0 %0d %0d/%0d +%0d inc1 %0d %0d/%0d +%0d ref %0d %0d/%0d =%0d ack %0d | o2:%s",
            slot, i, info.valid && in_grant[i].uc[0].valid, in_grant[i].uc[0].port, in_grant[i].uc[0].cls,
            update[i].valid, update[i].inc[0].valid, update[i].inc[0].port, update[i].inc[0].cls,
            update[i].inc[0].count, update[i].inc[1].valid, update[i].inc[1].port,
            update[i].inc[1].cls, update[i].inc[1].count, update[i].refresh.valid,
            update[i].refresh.port, update[i].refresh.cls, update[i].refresh.count,
            update[i].ack_tag, counts);
      end
      // Operation numbers k: 0 for the grants to the output of the first
      // present grant, 1 and 2 for the increments, 3 for the refresh used and
      // 4 for a second grant to another output.
      second_output = -1;
      for (int g = 0; g < GRANTS; g++) begin
        if (info.valid && in_grant[i].uc[g].valid) begin
          int o;
          o = int'(in_grant[i].uc[g].port);
          delta[o][in_grant[i].uc[g].cls] -= 1;
          touched[o] = 1;
          if (grant_output < 0) grant_output = o;
          else if (o != grant_output) second_output = o;
          operations++;
        end
      end
      if (grant_output >= 0) last_operation[grant_output] = 0;
      if (update[i].valid) begin
        for (int k = 0; k < 2; k++) begin
          if (update[i].inc[k].valid) begin
            delta[update[i].inc[k].port][update[i].inc[k].cls] += int'(update[i].inc[k].count);
            touched[update[i].inc[k].port] = 1;
            last_operation[update[i].inc[k].port] = 1 + k;
            operations++;
          end
        end
      end
      refresh_use = 0;
      refresh_result = 0;
      if (update[i].valid && update[i].refresh.valid) begin
        distance = (slot - 1 - int'(update[i].ack_tag)) & 8'hFF;
        if (distance > 16) begin
          drop_expected[i]++;
          refreshes_dropped++;
        end else begin
          int grants;
          grants = 0;
          for (int k = 0; k < distance; k++) begin
            int x;
            x = slot - 1 - k;
            for (int g = 0; g < GRANTS; g++) begin
              if (x >= 0 && history_valid[x&8'hFF][i][g]
                  && history_output[x&8'hFF][i][g] == int'(update[i].refresh.port)
                  && history_class[x&8'hFF][i][g] == int'(update[i].refresh.cls)) begin
                grants++;
              end
            end
          end
          refresh_use = 1;
          refresh_result = int'(update[i].refresh.count) - grants;
          touched[update[i].refresh.port] = 1;
          last_operation[update[i].refresh.port] = 3;
          refreshes_used++;
          operations++;
        end
      end
      if (second_output >= 0) last_operation[second_output] = 4;
      for (int o = 0; o < PORTS; o++) begin
        if (touched[o]) begin
          bit clamped;
          clamped = 0;
          for (int c = 0; c < CLASSES; c++) begin
            int value;
            value = count_model[i][o][c] + delta[o][c];
            if (refresh_use && int'(update[i].refresh.port) == o
                && int'(update[i].refresh.cls) == c) begin
              value = refresh_result;
            end
            if (value < 0) begin
              value   = 0;
              clamped = 1;
            end else if (value > 4095) begin
              value   = 4095;
              clamped = 1;
            end
            count_model[i][o][c] = value;
          end
          if (clamped) begin
            clamp_expected[i]++;
            clamps_total++;
            clamp_due.push_back(cycle_count + 2 + 2 * last_operation[o] + i % 2);
            clamp_due_input.push_back(i);
            if (last_operation[o] == 4) clamps_fifth++;
          end
          operations--;
        end
      end
      merges_total += operations;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  // Grants go only to requested VOQs, as the matcher's do. The second grant of
  // a VOQ needs its second request. A grant can still meet a counter that a
  // refresh has since lowered, which clamps.
  function automatic void pick_request(int i, int skip_output, int skip_class,
                                       output int chosen_output, output int chosen_class);
    int start_output;
    chosen_output = -1;
    chosen_class  = -1;
    start_output  = $urandom_range(0, PORTS - 1);
    for (int k = 0; k < PORTS && chosen_output < 0; k++) begin
      int o;
      o = (start_output + k) % PORTS;
      for (int c = CLASSES - 1; c >= 0 && chosen_output < 0; c--) begin
        if (expect_request[i][o][c] && !(o == skip_output && c == skip_class)) begin
          chosen_output = o;
          chosen_class  = c;
        end
      end
    end
  endfunction

  function automatic lx_uc_match_t grant_of(int chosen_output, int chosen_class);
    lx_uc_match_t match;
    match.valid = 1'b1;
    match.port  = port_t'(chosen_output);
    match.cls   = class_t'(chosen_class);
    match.first = 1'($urandom);
    return match;
  endfunction

  function automatic int pick_output();
    if ($urandom_range(0, 3) != 0) return $urandom_range(0, HOT_OUTPUTS - 1);
    return $urandom_range(0, PORTS - 1);
  endfunction

  function automatic lx_update_t random_update(int slot, bit legal);
    lx_update_t value;
    value = lx_update_t'({
      $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
    });
    if (!legal) return value;
    value.valid = ($urandom_range(0, 9) != 0);
    for (int k = 0; k < 2; k++) begin
      value.inc[k].valid = ($urandom_range(0, 2) != 0);
      value.inc[k].port  = port_t'(pick_output());
      value.inc[k].cls   = class_t'($urandom_range(0, CLASSES - 1));
      value.inc[k].count = INCREMENT_W'($urandom_range(1, 15));
    end
    if ($urandom_range(0, 3) == 0) begin
      value.inc[1].port = value.inc[0].port;
      value.inc[1].cls  = value.inc[0].cls;
    end
    value.refresh.valid = ($urandom_range(0, 1) != 0);
    value.refresh.port  = port_t'(pick_output());
    value.refresh.cls   = class_t'($urandom_range(0, CLASSES - 1));
    case ($urandom_range(
        0, 5
    ))
      0: value.refresh.count = VOQ_COUNT_W'($urandom_range(4080, 4095));
      1: value.refresh.count = VOQ_COUNT_W'($urandom_range(0, 3));
      default: value.refresh.count = VOQ_COUNT_W'($urandom_range(0, 60));
    endcase
    value.ack_tag = tag_t'(slot - 1 - $urandom_range(0, 20));
    return value;
  endfunction

  // ---------------------------------------------------------------------------
  // Timebase and checks
  // ---------------------------------------------------------------------------
  int length;
  int phase;
  int slots_run;
  int stopped_slots;
  bit reset_done;

  task automatic reset_pulse(int cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timebase       <= '0;
      timebase.start <= 1'b1;
      update         <= '0;
      info           <= '0;
      in_grant       <= '0;
      length        = SLOT_CYCLES;
      stopped_slots = 0;
      model_clear();
      // Events of a slot cut by the reset are not promised, so restart the tally
      clamp_due.delete();
      clamp_due_input.delete();
      for (int i = 0; i < PORTS; i++) begin
        drop_expected[i]  = drop_seen[i];
        clamp_expected[i] = clamp_seen[i];
        clamp_prior[i]    = clamp_seen[i];
      end
    end else begin
      int cycle;
      int slot;
      cycle = int'(timebase.cycle);
      slot  = int'(timebase.slot);

      if (init_busy) clear_cycles++;

      // Events
      for (int i = 0; i < PORTS; i++) begin
        drop_seen[i] += int'(voq_event[0][i]);
        clamp_seen[i] += int'(voq_event[1][i]);
      end

      // VOQ_CLAMP in cycle b(m) + 2 + 2k + (i mod 2)
      for (int i = 0; i < PORTS; i++) begin
        if (voq_event[1][i]) begin
          int found;
          found = -1;
          foreach (clamp_due[n]) begin
            if (found < 0 && clamp_due_input[n] == i && clamp_due[n] == cycle_count) found = n;
          end
          if (found < 0) begin
            fail($sformatf("input %0d VOQ_CLAMP in a cycle that the model does not expect", i));
          end else begin
            clamp_due.delete(found);
            clamp_due_input.delete(found);
            clamp_cycles_checked++;
          end
        end
      end
      for (int n = clamp_due.size() - 1; n >= 0; n--) begin
        if (clamp_due[n] < cycle_count) begin
          fail($sformatf("input %0d VOQ_CLAMP due in cycle %0d is missing", clamp_due_input[n],
                         clamp_due[n]));
          clamp_due.delete(n);
          clamp_due_input.delete(n);
        end
      end

      if (timebase.running) begin
        // c0: model request capture and updates of slot m
        if (cycle == 0) begin
          check_ram();
          model_requests();
          model_apply(slot);
        end

        // Requests from c1 to the slot end
        if (cycle >= 1) begin
          for (int i = 0; i < PORTS; i++) begin
            for (int o = 0; o < PORTS; o++) begin
              for (int c = 0; c < CLASSES; c++) begin
                if (request[i][o][c] !== expect_request[i][o][c]) begin
                  fail($sformatf(
                       "request %0d->%0d class %0d is %0b, model %0b at c%0d",
                       i,
                       o,
                       c,
                       request[i][o][c],
                       expect_request[i][o][c],
                       cycle
                       ));
                end
                if (request_second[i][o][c] !== expect_second[i][o][c]) begin
                  fail($sformatf(
                       "second request %0d->%0d class %0d is %0b, model %0b at c%0d",
                       i,
                       o,
                       c,
                       request_second[i][o][c],
                       expect_second[i][o][c],
                       cycle
                       ));
                end
              end
            end
          end
          checks++;
        end

        // Events: slot m - 1 clamps and slot m drops are complete at the end of c1
        if (cycle == 1) begin
          for (int i = 0; i < PORTS; i++) begin
            if (drop_seen[i] != drop_expected[i]) begin
              fail($sformatf(
                   "input %0d REFRESH_DROP %0d, model %0d", i, drop_seen[i], drop_expected[i]));
              drop_seen[i] = drop_expected[i];
            end
            if (clamp_seen[i] != clamp_prior[i]) begin
              fail($sformatf("input %0d VOQ_CLAMP %0d, model %0d", i, clamp_seen[i], clamp_prior[i]
                   ));
              clamp_seen[i] = clamp_prior[i];
            end
            clamp_prior[i] = clamp_expected[i];
          end
        end

        // Update inputs are only promised in c0, so scramble them afterwards
        if (cycle == 0) begin
          for (int i = 0; i < PORTS; i++) update[i] <= random_update(slot, 1'b0);
        end

        // Merge of M(m) at the edge ending c(S - 2)
        if (cycle == SLOT_CYCLES - 2) begin
          lx_match_info_t             next_info;
          lx_in_grant_t   [PORTS-1:0] next_grant;
          next_info           = '0;
          next_info.valid     = 1'b1;
          next_info.owns_slot = ($urandom_range(0, 15) != 0);
          next_info.slot      = slot_t'(slot);
          next_grant          = '0;
          for (int i = 0; i < PORTS; i++) begin
            next_grant[i].mc_served = port_vec_t'({$urandom, $urandom});
            for (int g = 0; g < GRANTS; g++) history_valid[slot&8'hFF][i][g] = 0;
            if (next_info.owns_slot && ($urandom_range(0, 9) < 8)) begin
              int first_output;
              int first_class;
              int second_output;
              int second_class;
              bit second_only;
              pick_request(i, -1, -1, first_output, first_class);
              second_output = -1;
              second_only   = 0;
              if (GRANTS > 1 && first_output >= 0) begin
                case ($urandom_range(0, 7))
                  0, 1, 2: begin
                    if (expect_second[i][first_output][first_class]) begin
                      second_output = first_output;
                      second_class  = first_class;
                    end
                  end
                  3: begin
                    for (int c = CLASSES - 1; c >= 0 && second_output < 0; c--) begin
                      if (c != first_class && expect_request[i][first_output][c]) begin
                        second_output = first_output;
                        second_class  = c;
                      end
                    end
                  end
                  4, 5: pick_request(i, first_output, first_class, second_output, second_class);
                  6: second_only = 1;
                  default: ;
                endcase
              end
              if (second_only) begin
                next_grant[i].uc[GRANTS-1] = grant_of(first_output, first_class);
                history_valid[slot&8'hFF][i][GRANTS-1] = 1;
                history_output[slot&8'hFF][i][GRANTS-1] = first_output;
                history_class[slot&8'hFF][i][GRANTS-1] = first_class;
                second_alone++;
              end else if (first_output >= 0) begin
                next_grant[i].uc[0] = grant_of(first_output, first_class);
                history_valid[slot&8'hFF][i][0] = 1;
                history_output[slot&8'hFF][i][0] = first_output;
                history_class[slot&8'hFF][i][0] = first_class;
                if (second_output >= 0) begin
                  next_grant[i].uc[1] = grant_of(second_output, second_class);
                  history_valid[slot&8'hFF][i][GRANTS-1] = 1;
                  history_output[slot&8'hFF][i][GRANTS-1] = second_output;
                  history_class[slot&8'hFF][i][GRANTS-1] = second_class;
                  if (second_output != first_output) pairs_two_outputs++;
                  else if (second_class != first_class) pairs_same_output++;
                  else pairs_same_voq++;
                end
              end
            end
          end
          info     <= next_info;
          in_grant <= next_grant;
        end
      end

      // Slot end
      if (cycle == length - 1) begin
        if (timebase.running) begin
          slots_run++;
        end
        timebase.cycle <= '0;
        timebase.start <= 1'b1;
        timebase.last  <= 1'b0;
        if (timebase.running) begin
          timebase.slot <= timebase.slot + 1'b1;
          for (int i = 0; i < PORTS; i++) update[i] <= random_update(slot + 1, 1'b1);
        end else if (!init_busy) begin
          stopped_slots++;
          if (stopped_slots >= 2) begin
            timebase.running <= 1'b1;
            timebase.slot    <= '0;
            for (int i = 0; i < PORTS; i++) update[i] <= random_update(0, 1'b1);
          end
        end
        if (timebase.running || stopped_slots >= 2) begin
          case ($urandom_range(
              0, 9
          ))
            0: length = SLOT_CYCLES - 1;
            1: length = SLOT_CYCLES + 1;
            default: length = SLOT_CYCLES;
          endcase
        end
      end else begin
        timebase.cycle <= timebase.cycle + 1'b1;
        timebase.start <= 1'b0;
        timebase.last  <= (cycle + 1 == length - 1);
      end

      cycle_count++;
    end
  end

  // Next-cycle view, as the timebase process below will load it
  always_comb begin
    ahead = timebase;
    if (int'(timebase.cycle) == length - 1) begin
      ahead.cycle = '0;
      ahead.start = 1'b1;
      ahead.last  = 1'b0;
      if (timebase.running) begin
        ahead.slot = timebase.slot + 1'b1;
      end else if (!init_busy && (stopped_slots + 1 >= 2)) begin
        ahead.running = 1'b1;
        ahead.slot    = '0;
      end
    end else begin
      ahead.cycle = timebase.cycle + 1'b1;
      ahead.start = 1'b0;
      ahead.last  = (int'(timebase.cycle) + 2 == length);
    end
  end

  // ---------------------------------------------------------------------------
  // Counter RAM against the model at the slot end
  // ---------------------------------------------------------------------------
  logic [CLASSES*VOQ_COUNT_W-1:0] ram_word[BANKS][2*PORTS];

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_peek
    localparam int MEMBERS = (2 * bank + 1 < PORTS) ? 2 : 1;
    always_comb begin
      for (int address = 0; address < MEMBERS * PORTS; address++) begin
        ram_word[bank][address] = u_dut.g_bank[bank].u_bank.u_ram.g_array.memory_q[address];
      end
    end
  end

  function automatic void check_ram();
    for (int i = 0; i < PORTS; i++) begin
      int bank;
      int members;
      int address;
      bank    = i / 2;
      members = (2 * bank + 1 < PORTS) ? 2 : 1;
      for (int o = 0; o < PORTS; o++) begin
        address = o * members + (i % 2);
        for (int c = 0; c < CLASSES; c++) begin
          int value;
          value = int'(ram_word[bank][address][c*VOQ_COUNT_W+:VOQ_COUNT_W]);
          if (value != count_model[i][o][c]) begin
            fail(
                $sformatf(
                "counter %0d->%0d class %0d is %0d, model %0d", i, o, c, value, count_model[i][o][c]
                ));
          end
        end
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle watchdog
  // ---------------------------------------------------------------------------
  // A stalled run, such as a RAM clear that never ends, fails at twice its
  // expected length instead of hanging.
  localparam int WATCHDOG_CYCLES = 2 * PHASES * ((SLOTS_PER_PHASE + 2) * SLOT_CYCLES + 2 * PORTS + 8);

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("0 passed, 1 failed (watchdog after %0d cycles)", WATCHDOG_CYCLES);
    $finish;
  end

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    errors = 0;
    cycle_count = 0;
    void'($value$plusargs("debug=%d", debug_input));
    checks = 0;
    rst_n  = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    for (phase = 0; phase < PHASES; phase++) begin
      slots_run    = 0;
      clear_cycles = 0;
      @(posedge clk);
      while (init_busy) @(posedge clk);
      @(posedge clk);
      if (clear_cycles != 2 * PORTS) begin
        fail($sformatf("clear took %0d cycles, expected %0d", clear_cycles, 2 * PORTS));
      end
      while (slots_run < SLOTS_PER_PHASE) @(posedge clk);

      // Reset in mid-slot under traffic
      repeat ($urandom_range(1, SLOT_CYCLES)) @(posedge clk);
      #0.5 rst_n = 1'b0;
      repeat (2) @(posedge clk);
      rst_n <= 1'b1;
    end

    $display(
        "lx_voq PORTS=%0d CLASSES=%0d S=%0d: %0d request checks, %0d refreshes used, %0d dropped, %0d clamped entries, %0d merged operations",
        PORTS, CLASSES, SLOT_CYCLES, checks, refreshes_used, refreshes_dropped, clamps_total,
        merges_total);
    $display(
        "lx_voq second grants: %0d to the same VOQ, %0d to the same output, %0d to another output, %0d alone, %0d clamp cycles checked, %0d at k = 4",
        pairs_same_voq, pairs_same_output, pairs_two_outputs, second_alone, clamp_cycles_checked,
        clamps_fifth);
    if (errors == 0) begin
      $display("1 passed, 0 failed");
    end else begin
      $display("0 passed, 1 failed (%0d errors)", errors);
    end
    $finish;
  end

endmodule
