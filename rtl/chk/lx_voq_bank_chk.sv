// =============================================================================
// lx_voq_bank_chk.sv : VOQ bank schedule and flag assertions
// =============================================================================

module lx_voq_bank_chk
  import lx_pkg::*;
#(
    parameter  int unsigned MEMBERS   = 2,
    parameter  int unsigned DEPTH     = 2 * PORTS,
    parameter  int unsigned ADDRESS_W = 7,
    parameter  int unsigned WIDTH     = CLASSES * VOQ_COUNT_W,
    localparam int unsigned LEVEL_MAX = SPEEDUP_AVAILABLE ? VOQ_LEVEL_MAX : 2,
    localparam int unsigned LEVEL_W   = $clog2(LEVEL_MAX + 1)
) (
    input logic clk,
    input logic rst_n,
    input lx_timebase_t slot_all_ahead,
    input logic capture_enable,
    input logic schedule_active_q,
    input cycle_t cycle_q,
    input logic clear_enable,
    input logic [MEMBERS-1:0] grant_valid,
    // The first-iteration flag of the grant and the message fields other than
    // the increments and the refresh are not checked here.
    /* verilator lint_off UNUSEDSIGNAL */
    input lx_uc_match_t [MEMBERS-1:0][MATCHINGS-1:0] grant_match,
    input lx_update_t [MEMBERS-1:0] member_update,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [MEMBERS-1:0] refresh_accept,
    input logic [MEMBERS-1:0][VOQ_COUNT_W-1:0] refresh_value,
    input logic read_enable,
    input logic [ADDRESS_W-1:0] read_address,
    input logic [WIDTH-1:0] read_data,
    input logic write_valid_q,
    input logic write_member_q,
    input port_t write_port_q,
    input logic ram_write_enable,
    input logic [ADDRESS_W-1:0] ram_write_address,
    input logic [WIDTH-1:0] ram_write_data,
    input logic [MEMBERS-1:0][PORTS-1:0][CLASSES-1:0][LEVEL_W-1:0] level_q
);

  // Operation slots in schedule order
  localparam int unsigned OP_GRANT = 0;
  localparam int unsigned OP_INC0 = 1;
  localparam int unsigned OP_REFRESH = 3;
  localparam int unsigned OP_SECOND = 4;
  localparam int unsigned OPERATIONS = SPEEDUP_AVAILABLE ? OP_SECOND + 1 : OP_REFRESH + 1;
  localparam int unsigned LAST_WRITE = 2 * OPERATIONS;

  // Timebase seen by the bank
  // Its slot number and the armed flag are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  lx_timebase_t timebase_q;
  logic         armed_q;
  /* verilator lint_on UNUSEDSIGNAL */

  lx_chk_timebase u_timebase (
      .clk           (clk),
      .rst_n         (rst_n),
      .slot_all_ahead(slot_all_ahead),
      .timebase_q    (timebase_q),
      .armed_q       (armed_q)
  );

  // Entries written in the current slot
  logic [DEPTH-1:0] written_q;
  logic             repeated;

  assign repeated = write_valid_q && written_q[ram_write_address];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q <= '0;
    end else if (timebase_q.start) begin
      written_q <= '0;
    end else if (write_valid_q) begin
      written_q[ram_write_address] <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage strobes
  // ---------------------------------------------------------------------------
  a_capture_strobe :
  assert property (@(posedge clk) disable iff (!rst_n)
                   capture_enable == (timebase_q.running && timebase_q.start));

  a_schedule_strobe :
  assert property (@(posedge clk) disable iff (!rst_n)
                   schedule_active_q == (timebase_q.running
                                         && (timebase_q.cycle < cycle_t'(LAST_WRITE))));

  a_cycle_copy :
  assert property (@(posedge clk) disable iff (!rst_n) cycle_q == timebase_q.cycle);

  // ---------------------------------------------------------------------------
  // Schedule
  // ---------------------------------------------------------------------------
  a_read_window :
  assert property (@(posedge clk) disable iff (!rst_n)
                   read_enable |-> (timebase_q.running
                                    && (timebase_q.cycle < cycle_t'(LAST_WRITE))));

  a_write_window :
  assert property (@(posedge clk) disable iff (!rst_n)
                   write_valid_q |-> (timebase_q.running
                                      && (timebase_q.cycle >= cycle_t'(1))
                                      && (timebase_q.cycle <= cycle_t'(LAST_WRITE))));

  a_write_by_deadline :
  assert property (@(posedge clk) disable iff (!rst_n)
                   write_valid_q |-> (timebase_q.cycle <= cycle_t'(SLOT_CYCLES - 2)));

  a_clear_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
                   clear_enable |-> !write_valid_q && !read_enable);

  a_address_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ram_write_enable |-> (32'(ram_write_address) < DEPTH));

  a_one_write_per_entry :
  assert property (@(posedge clk) disable iff (!rst_n) !repeated);

  // ---------------------------------------------------------------------------
  // Levels
  // ---------------------------------------------------------------------------
  logic level_over;

  always_comb begin
    level_over = 1'b0;
    for (int member = 0; member < MEMBERS; member++) begin
      for (int port = 0; port < PORTS; port++) begin
        for (int cls = 0; cls < CLASSES; cls++) begin
          if (level_q[member][port][cls] > LEVEL_W'(LEVEL_MAX)) begin
            level_over = 1'b1;
          end
        end
      end
    end
  end

  a_level_range :
  assert property (@(posedge clk) disable iff (!rst_n) !level_over);

  // ---------------------------------------------------------------------------
  // Operations of the slot
  // ---------------------------------------------------------------------------
  // Kept from the bank inputs at c0 and summed per counter at each write,
  // apart from the bank's own merge. Every grant is an operation of its own.
  localparam int unsigned SUM_W = VOQ_COUNT_W + 3;

  typedef logic [VOQ_COUNT_W-1:0] count_t;
  typedef logic signed [SUM_W-1:0] sum_t;

  typedef struct packed {
    logic                   valid;
    port_t                  port;
    class_t                 cls;
    logic [INCREMENT_W-1:0] count;
    logic                   grant;
    logic                   refresh;
  } operation_t;

  operation_t [MEMBERS-1:0][OPERATIONS-1:0] operation_d;
  operation_t [MEMBERS-1:0][OPERATIONS-1:0] operation_q;
  logic                                     captured_q;
  logic                                     capture;

  assign capture = timebase_q.running && timebase_q.start;

  always_comb begin
    operation_d = '0;
    for (int member = 0; member < MEMBERS; member++) begin
      for (int grant = 0; grant < MATCHINGS; grant++) begin
        int index;
        index = (grant == 0) ? OP_GRANT : OP_SECOND;
        operation_d[member][index].valid = grant_valid[member] && grant_match[member][grant].valid;
        operation_d[member][index].port = grant_match[member][grant].port;
        operation_d[member][index].cls = grant_match[member][grant].cls;
        operation_d[member][index].grant = 1'b1;
      end
      for (int index = 0; index < 2; index++) begin
        operation_d[member][OP_INC0+index].valid = member_update[member].valid
                                                   && member_update[member].inc[index].valid;
        operation_d[member][OP_INC0+index].port = member_update[member].inc[index].port;
        operation_d[member][OP_INC0+index].cls = member_update[member].inc[index].cls;
        operation_d[member][OP_INC0+index].count = member_update[member].inc[index].count;
      end
      operation_d[member][OP_REFRESH].valid   = refresh_accept[member];
      operation_d[member][OP_REFRESH].port    = member_update[member].refresh.port;
      operation_d[member][OP_REFRESH].cls     = member_update[member].refresh.cls;
      operation_d[member][OP_REFRESH].refresh = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      operation_q <= '0;
      captured_q  <= 1'b0;
    end else if (capture) begin
      operation_q <= operation_d;
      captured_q  <= 1'b1;
    end
  end

  // Expected value of the entry being written
  operation_t [OPERATIONS-1:0] write_operations;
  count_t     [   CLASSES-1:0] expected_value;

  assign write_operations = operation_q[write_member_q];

  always_comb begin
    for (int cls = 0; cls < CLASSES; cls++) begin
      sum_t sum;
      logic refreshed;
      sum = sum_t'(read_data[cls*VOQ_COUNT_W+:VOQ_COUNT_W]);
      refreshed = 1'b0;
      for (int op = 0; op < OPERATIONS; op++) begin
        if (write_operations[op].valid && (write_operations[op].port == write_port_q)
            && (write_operations[op].cls == class_t'(cls))) begin
          refreshed = refreshed || write_operations[op].refresh;
          if (write_operations[op].grant) begin
            sum = sum - sum_t'(1);
          end else begin
            sum = sum + sum_t'(write_operations[op].count);
          end
        end
      end
      if (refreshed) begin
        expected_value[cls] = refresh_value[write_member_q];
      end else if (sum < 0) begin
        expected_value[cls] = '0;
      end else if (sum > sum_t'(VOQ_COUNT_MAX)) begin
        expected_value[cls] = count_t'(VOQ_COUNT_MAX);
      end else begin
        expected_value[cls] = sum[VOQ_COUNT_W-1:0];
      end
    end
  end

  // Entries that the slot touches, by RAM address
  logic [DEPTH-1:0] touched;

  always_comb begin
    touched = '0;
    for (int member = 0; member < MEMBERS; member++) begin
      for (int op = 0; op < OPERATIONS; op++) begin
        if (operation_q[member][op].valid) begin
          if (MEMBERS > 1) begin
            touched[ADDRESS_W'({operation_q[member][op].port, 1'(member)})] = 1'b1;
          end else begin
            touched[ADDRESS_W'(operation_q[member][op].port)] = 1'b1;
          end
        end
      end
    end
  end

  // Last read and last write
  logic                                read_q;
  logic   [ADDRESS_W-1:0]              read_address_q;
  logic                                write_q;
  logic                                write_member_last_q;
  port_t                               write_port_last_q;
  count_t [  CLASSES-1:0]              write_data_q;
  logic   [  CLASSES-1:0][LEVEL_W-1:0] written_level;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q              <= 1'b0;
      read_address_q      <= '0;
      write_q             <= 1'b0;
      write_member_last_q <= 1'b0;
      write_port_last_q   <= '0;
      write_data_q        <= '0;
    end else begin
      read_q              <= read_enable;
      read_address_q      <= read_address;
      write_q             <= write_valid_q;
      write_member_last_q <= write_member_q;
      write_port_last_q   <= write_port_q;
      write_data_q        <= ram_write_data;
    end
  end

  always_comb begin
    for (int cls = 0; cls < CLASSES; cls++) begin
      written_level[cls] = (write_data_q[cls] > count_t'(LEVEL_MAX))
                         ? LEVEL_W'(LEVEL_MAX) : LEVEL_W'(write_data_q[cls]);
    end
  end

  // ---------------------------------------------------------------------------
  // Read-modify-writes
  // ---------------------------------------------------------------------------
  a_read_not_written :
  assert property (@(posedge clk) disable iff (!rst_n)
                   read_enable && ram_write_enable |-> (read_address != ram_write_address));

  a_write_after_read :
  assert property (@(posedge clk) disable iff (!rst_n)
                   write_valid_q |-> read_q && (read_address_q == ram_write_address));

  a_write_value :
  assert property (@(posedge clk) disable iff (!rst_n)
                   write_valid_q && captured_q |-> (ram_write_data == expected_value));

  a_touched_written :
  assert property (@(posedge clk) disable iff (!rst_n)
                   timebase_q.running && timebase_q.last && captured_q |->
                   ((written_q | (DEPTH'(write_valid_q) << ram_write_address)) == touched));

  a_level_follows_write :
  assert property (@(posedge clk) disable iff (!rst_n)
                   write_q |-> (level_q[write_member_last_q][write_port_last_q] == written_level));

endmodule

bind lx_voq_bank lx_voq_bank_chk #(
    .MEMBERS  (MEMBERS),
    .DEPTH    (DEPTH),
    .ADDRESS_W(ADDRESS_W),
    .WIDTH    (WIDTH)
) u_lx_voq_bank_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .slot_all_ahead   (slot_all_ahead),
    .capture_enable   (capture_enable),
    .schedule_active_q(schedule_active_q),
    .cycle_q          (cycle_q),
    .clear_enable     (clear_enable),
    .grant_valid      (grant_valid),
    .grant_match      (grant_match),
    .member_update    (member_update),
    .refresh_accept   (refresh_accept),
    .refresh_value    (refresh_value),
    .read_enable      (read_enable),
    .read_address     (read_address),
    .read_data        (read_data),
    .write_valid_q    (write_valid_q),
    .write_member_q   (write_member_q),
    .write_port_q     (write_port_q),
    .ram_write_enable (ram_write_enable),
    .ram_write_address(ram_write_address),
    .ram_write_data   (ram_write_data),
    .level_q          (level_q)
);
