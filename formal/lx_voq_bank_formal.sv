// =============================================================================
// lx_voq_bank_formal.sv : lx_voq_bank proof harness
// =============================================================================

// Each assertion below is also a concurrent assertion of lx_voq_bank_chk,
// which runs in simulation:
//   write_value          a_write_value
//   read_not_written     a_read_not_written
//   one_write_per_entry  a_one_write_per_entry
//   touched_written      a_touched_written
//   capture_strobe       a_capture_strobe
//   schedule_strobe      a_schedule_strobe
//   cycle_copy           a_cycle_copy
// The RAM, level and request assertions compare the bank at each boundary with
// a reference of one entry. In simulation a_write_after_read,
// a_level_follows_write and the unit testbench stand for them.

module lx_voq_bank_formal
  import lx_pkg::*;
#(
    localparam int unsigned MEMBERS = 2,
    localparam int unsigned GRANTS  = SPEEDUP_AVAILABLE ? SUBSLOTS : 1
) (
    input logic                                        clk,
    input logic                                        start_request,
    input logic         [        1:0]                  length_choice,
    input logic         [MEMBERS-1:0]                  grant_valid,
    input lx_uc_match_t [MEMBERS-1:0][     GRANTS-1:0] grant_match,
    input lx_update_t   [MEMBERS-1:0]                  member_update,
    input logic         [MEMBERS-1:0]                  refresh_accept,
    input logic         [MEMBERS-1:0]                  refresh_clamp,
    input logic         [MEMBERS-1:0][VOQ_COUNT_W-1:0] refresh_value,
    input logic                                        watch_member,
    input port_t                                       watch_port
);

  localparam int unsigned DEPTH = MEMBERS * PORTS;
  localparam int unsigned ADDRESS_W = $clog2(DEPTH);
  localparam int unsigned CLEAR_W = PORT_W + 1;
  localparam int unsigned CLEAR_LAST = DEPTH - 1;
  localparam int unsigned SUM_W = VOQ_COUNT_W + 2;
  localparam int unsigned REFRESH_READY = 4;
  localparam int unsigned RMW_SLOTS = 2 * (3 + GRANTS);
  localparam int unsigned LEVEL_MAX = SPEEDUP_AVAILABLE ? VOQ_LEVEL_MAX : 2;
  localparam int unsigned LEVEL_W = SPEEDUP_AVAILABLE ? VOQ_LEVEL_W : 2;

  typedef logic [VOQ_COUNT_W-1:0] count_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic [LEVEL_W-1:0] level_t;

  logic                       rst_n;
  lx_timebase_t               timebase;
  lx_timebase_t               ahead;
  voq_row_t     [MEMBERS-1:0] request;
  voq_row_t     [MEMBERS-1:0] request_second;
  logic         [MEMBERS-1:0] clamp;

  lx_formal_timebase u_timebase (
      .clk          (clk),
      .start_request(start_request),
      .length_choice(length_choice),
      .rst_n        (rst_n),
      .timebase     (timebase),
      .ahead        (ahead)
  );

  // ---------------------------------------------------------------------------
  // Counter clear after reset
  // ---------------------------------------------------------------------------
  logic               init_busy_q;
  logic [CLEAR_W-1:0] clear_address_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_busy_q     <= 1'b1;
      clear_address_q <= '0;
    end else if (init_busy_q) begin
      init_busy_q     <= (clear_address_q != CLEAR_W'(CLEAR_LAST));
      clear_address_q <= clear_address_q + CLEAR_W'(1);
    end
  end

  lx_voq_bank #(
      .MEMBERS(MEMBERS)
  ) u_bank (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .slot_all_ahead         (ahead),
      .clear_enable           (init_busy_q),
      .clear_address          (clear_address_q),
      .grant_valid            (grant_valid),
      .grant_match            (grant_match),
      .member_update          (member_update),
      .refresh_accept         (refresh_accept),
      .refresh_clamp          (refresh_clamp),
      .refresh_value          (refresh_value),
      .member_request_q       (request),
      .member_request_second_q(request_second),
      .member_clamp_q         (clamp)
  );

  // ---------------------------------------------------------------------------
  // Input constraints
  // ---------------------------------------------------------------------------
  // The scheduler starts only after the clear, as in lx_voq. The corrected
  // refresh value of lx_voq_hist settles at c4 and holds to the next c4.
  logic [MEMBERS-1:0][VOQ_COUNT_W-1:0] refresh_value_q;
  logic [MEMBERS-1:0]                  refresh_clamp_q;
  logic                                refresh_settled;

  always_ff @(posedge clk) begin
    refresh_value_q <= refresh_value;
    refresh_clamp_q <= refresh_clamp;
  end

  assign refresh_settled = timebase.running && (timebase.cycle > CYCLE_W'(REFRESH_READY));

  always_comb begin
    if (rst_n && init_busy_q) begin
      assume (!start_request);
    end
    if (rst_n && refresh_settled) begin
      assume (refresh_value == refresh_value_q);
      assume (refresh_clamp == refresh_clamp_q);
    end
  end

  // ---------------------------------------------------------------------------
  // Watched entry
  // ---------------------------------------------------------------------------
  // The reference follows one entry, chosen freely and held, so the proof
  // covers every entry without a full counter array.
  logic                  watch_member_q;
  port_t                 watch_port_q;
  logic  [ADDRESS_W-1:0] watch_address;

  always_ff @(posedge clk) begin
    watch_member_q <= watch_member;
    watch_port_q   <= watch_port;
  end

  assign watch_address = ADDRESS_W'({watch_port, watch_member});

  always_comb begin
    if (rst_n) begin
      assume (watch_member == watch_member_q);
      assume (watch_port == watch_port_q);
      assume (32'(watch_port) < PORTS);
    end
  end

  // ---------------------------------------------------------------------------
  // Reference counters
  // ---------------------------------------------------------------------------
  // The changes of a slot are summed per counter at c0, apart from the bank's
  // merge, and the counters move at the end of the slot.
  logic                                capture;
  lx_update_t                          update;
  sum_t       [CLASSES-1:0]            delta;
  logic       [CLASSES-1:0]            refreshed;
  count_t     [CLASSES-1:0]            granted;
  logic       [MEMBERS-1:0][PORTS-1:0] touched;
  sum_t       [CLASSES-1:0]            delta_q;
  logic       [CLASSES-1:0]            refreshed_q;
  count_t     [CLASSES-1:0]            granted_q;
  logic       [MEMBERS-1:0][PORTS-1:0] touched_q;
  count_t     [CLASSES-1:0]            counter_q;
  count_t     [CLASSES-1:0]            counter_next;
  logic                                captured_q;

  assign capture = timebase.running && timebase.start;
  assign update  = member_update[watch_member];

  always_comb begin
    for (int cls = 0; cls < CLASSES; cls++) begin
      refreshed[cls] = refresh_accept[watch_member] && (update.refresh.port == watch_port)
                    && (update.refresh.cls == class_t'(cls));
      granted[cls] = '0;
      for (int grant = 0; grant < GRANTS; grant++) begin
        if (grant_valid[watch_member] && grant_match[watch_member][grant].valid
            && (grant_match[watch_member][grant].port == watch_port)
            && (grant_match[watch_member][grant].cls == class_t'(cls))) begin
          granted[cls] = granted[cls] + count_t'(1);
        end
      end
      delta[cls] = -sum_t'(granted[cls]);
      for (int index = 0; index < 2; index++) begin
        if (update.valid && update.inc[index].valid && (update.inc[index].port == watch_port)
            && (update.inc[index].cls == class_t'(cls))) begin
          delta[cls] = delta[cls] + sum_t'(update.inc[index].count);
        end
      end
    end
  end

  always_comb begin
    for (int member = 0; member < MEMBERS; member++) begin
      for (int port = 0; port < PORTS; port++) begin
        touched[member][port] = (refresh_accept[member]
                                 && (member_update[member].refresh.port == port_t'(port)))
            || (member_update[member].valid
                && ((member_update[member].inc[0].valid
                     && (member_update[member].inc[0].port == port_t'(port)))
                    || (member_update[member].inc[1].valid
                        && (member_update[member].inc[1].port == port_t'(port)))));
        for (int grant = 0; grant < GRANTS; grant++) begin
          if (grant_valid[member] && grant_match[member][grant].valid
              && (grant_match[member][grant].port == port_t'(port))) begin
            touched[member][port] = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delta_q     <= '0;
      refreshed_q <= '0;
      granted_q   <= '0;
      touched_q   <= '0;
      captured_q  <= 1'b0;
    end else if (capture) begin
      delta_q     <= delta;
      refreshed_q <= refreshed;
      granted_q   <= granted;
      touched_q   <= touched;
      captured_q  <= 1'b1;
    end
  end

  always_comb begin
    for (int cls = 0; cls < CLASSES; cls++) begin
      sum_t sum;
      sum = sum_t'(counter_q[cls]) + delta_q[cls];
      if (refreshed_q[cls]) begin
        counter_next[cls] = refresh_value[watch_member];
      end else if (sum < 0) begin
        counter_next[cls] = '0;
      end else if (sum > sum_t'(VOQ_COUNT_MAX)) begin
        counter_next[cls] = count_t'(VOQ_COUNT_MAX);
      end else begin
        counter_next[cls] = sum[VOQ_COUNT_W-1:0];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counter_q <= '0;
    end else if (timebase.running && timebase.last && captured_q) begin
      counter_q <= counter_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Bank internals
  // ---------------------------------------------------------------------------
  logic                       ram_write;
  logic       [ADDRESS_W-1:0] ram_write_address;
  logic       [ADDRESS_W-1:0] ram_read_address;
  logic                       ram_read;
  logic                       bank_write;
  count_t     [  CLASSES-1:0] write_data;
  count_t     [  CLASSES-1:0] ram_value;
  level_t     [  CLASSES-1:0] level;
  class_vec_t                 requested;
  class_vec_t                 requested_second;
  logic       [    DEPTH-1:0] written_q;
  logic       [    DEPTH-1:0] touched_entries;

  assign ram_write         = u_bank.ram_write_enable;
  assign ram_write_address = u_bank.ram_write_address;
  assign ram_read          = u_bank.read_enable;
  assign ram_read_address  = u_bank.read_address;
  assign bank_write        = u_bank.write_valid_q;
  assign write_data        = u_bank.ram_write_data;
  assign ram_value         = u_bank.u_ram.g_array.memory_q[watch_address];
  assign level             = u_bank.level_q[watch_member][watch_port];
  assign requested         = request[watch_member][watch_port];
  assign requested_second  = request_second[watch_member][watch_port];

  // RAM address of member m and port p is 2p + m
  always_comb begin
    for (int member = 0; member < MEMBERS; member++) begin
      for (int port = 0; port < PORTS; port++) begin
        touched_entries[2*port+member] = touched_q[member][port];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q <= '0;
    end else if (timebase.start) begin
      written_q <= '0;
    end else if (bank_write) begin
      written_q[ram_write_address] <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Read-modify-write properties
  // ---------------------------------------------------------------------------
  always_comb begin
    if (rst_n && bank_write) begin
      one_write_per_entry : assert (!written_q[ram_write_address]);
    end
    if (rst_n && bank_write && (ram_write_address == watch_address)) begin
      write_value : assert (write_data == counter_next);
    end
    if (rst_n && ram_read && ram_write) begin
      read_not_written : assert (ram_read_address != ram_write_address);
    end
    if (rst_n && timebase.running && timebase.last && captured_q) begin
      touched_written :
      assert ((written_q | (DEPTH'(bank_write) << ram_write_address)) == touched_entries);
    end
    if (rst_n) begin
      clear_stops_scheduler : assert (!(init_busy_q && timebase.running));
    end
  end

  // ---------------------------------------------------------------------------
  // Stage strobes
  // ---------------------------------------------------------------------------
  // The bank's own strobes and cycle copy equal the timebase decodes that they
  // replace, from the first cycle after reset on.
  always_comb begin
    if (rst_n) begin
      capture_strobe : assert (u_bank.capture_enable == capture);
      schedule_strobe :
      assert (u_bank.schedule_active_q
              == (timebase.running && (timebase.cycle < CYCLE_W'(RMW_SLOTS))));
      cycle_copy : assert (u_bank.cycle_q == timebase.cycle);
    end
  end

  // ---------------------------------------------------------------------------
  // Counters, flags and requests
  // ---------------------------------------------------------------------------
  // Between the clear and the first write of a slot the RAM holds exactly the
  // reference counters, and the levels follow them.
  logic quiet;

  assign quiet = !init_busy_q && (!timebase.running || timebase.start);

  for (genvar cls = 0; cls < CLASSES; cls++) begin : g_class
    level_t expected_level;
    logic   expected_request;
    logic   expected_second;

    assign expected_level = (counter_q[cls] > count_t'(LEVEL_MAX))
                          ? level_t'(LEVEL_MAX) : level_t'(counter_q[cls]);
    assign expected_request = counter_q[cls] > granted_q[cls];
    assign expected_second = SPEEDUP_AVAILABLE && (counter_q[cls] > granted_q[cls] + count_t'(1));

    always_comb begin
      if (rst_n && quiet) begin
        ram_matches : assert (ram_value[cls] == counter_q[cls]);
        level_matches : assert (level[cls] == expected_level);
      end
      if (rst_n && init_busy_q && (watch_address < ADDRESS_W'(clear_address_q))) begin
        cleared : assert (ram_value[cls] == '0);
      end
      if (rst_n && captured_q && !timebase.start) begin
        request_flag : assert (requested[cls] == expected_request);
        request_second_flag : assert (requested_second[cls] == expected_second);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  // One entry takes both increments, a grant and a refresh of another class in
  // one slot, and the same entry is updated again in the next slot.
  logic  busy_entry;
  logic  busy_entry_q;
  port_t busy_port_q;
  logic  repeat_entry;

  assign busy_entry = capture && member_update[1].valid && member_update[1].inc[0].valid
                   && member_update[1].inc[1].valid && refresh_accept[1]
                   && grant_valid[1] && grant_match[1][0].valid
                   && (member_update[1].inc[0].port == grant_match[1][0].port)
                   && (member_update[1].inc[1].port == grant_match[1][0].port)
                   && (member_update[1].refresh.port == grant_match[1][0].port)
                   && (member_update[1].refresh.cls != grant_match[1][0].cls);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_entry_q <= 1'b0;
      busy_port_q  <= '0;
    end else if (capture) begin
      busy_entry_q <= busy_entry;
      busy_port_q  <= grant_match[1][0].port;
    end
  end

  assign repeat_entry = capture && busy_entry_q && grant_valid[1] && grant_match[1][0].valid
                     && (grant_match[1][0].port == busy_port_q)
                     && (watch_member == 1'b1) && (watch_port == busy_port_q)
                     && (counter_q != '0);

  always_comb begin
    if (rst_n) begin
      merged_entry : cover (busy_entry);
      back_to_back : cover (repeat_entry);
      clamped : cover (|clamp);
    end
  end

  // Two grants to one VOQ, and a second grant that shares the refreshed entry
  // of another output, clamped at the fifth place of member 0.
  if (GRANTS > 1) begin : g_second_cover
    logic twin_grant;
    logic fifth_operation;

    assign twin_grant = capture && grant_valid[0] && grant_match[0][0].valid
                     && grant_match[0][GRANTS-1].valid
                     && (grant_match[0][0].port == grant_match[0][GRANTS-1].port)
                     && (grant_match[0][0].cls == grant_match[0][GRANTS-1].cls);
    assign fifth_operation = capture && grant_valid[1] && grant_match[1][0].valid
                          && grant_match[1][GRANTS-1].valid && refresh_accept[1]
                          && (grant_match[1][0].port != grant_match[1][GRANTS-1].port)
                          && (member_update[1].refresh.port == grant_match[1][GRANTS-1].port);

    always_comb begin
      if (rst_n) begin
        second_grant_merged : cover (twin_grant);
        second_grant_fifth : cover (fifth_operation);
        fifth_clamped : cover (clamp[0] && (timebase.cycle == CYCLE_W'(RMW_SLOTS)));
      end
    end
  end

endmodule
