// =============================================================================
// lx_voq_bank.sv : VOQ counter bank of two inputs
// =============================================================================

module lx_voq_bank
  import lx_pkg::*;
#(
    parameter  int unsigned MEMBERS   = 2,
    localparam int unsigned DEPTH     = MEMBERS * PORTS,
    localparam int unsigned ADDRESS_W = $clog2(DEPTH),
    localparam int unsigned CLEAR_W   = PORT_W + 1
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    // Only running and cycle of the ahead view are decoded here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  lx_timebase_t                                slot_all_ahead,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                        clear_enable,
    input  logic         [CLEAR_W-1:0]                  clear_address,
    input  logic         [MEMBERS-1:0]                  grant_valid,
    input  lx_uc_match_t [MEMBERS-1:0][  MATCHINGS-1:0] grant_match,
    // Only the message valid, the increments and the refresh are used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  lx_update_t   [MEMBERS-1:0]                  member_update,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         [MEMBERS-1:0]                  refresh_accept,
    input  logic         [MEMBERS-1:0]                  refresh_clamp,
    input  logic         [MEMBERS-1:0][VOQ_COUNT_W-1:0] refresh_value,
    output voq_row_t     [MEMBERS-1:0]                  member_request_q,
    output voq_row_t     [MEMBERS-1:0]                  member_request_second_q,
    output logic         [MEMBERS-1:0]                  member_clamp_q
);

  // ---------------------------------------------------------------------------
  // Constants and types
  // ---------------------------------------------------------------------------
  // Operations of one input, in schedule order. A merged entry is written by
  // its last operation. The refresh comes last of the first four to give its
  // correction the longest time, and a second grant to the refreshed output
  // writes that entry after it. The second grant of a slot joins the first
  // grant's entry when both name one output and takes the fifth place
  // otherwise, so normal mode keeps the schedule of four.
  localparam int unsigned OP_GRANT = 0;
  localparam int unsigned OP_INC0 = 1;
  localparam int unsigned OP_INC1 = 2;
  localparam int unsigned OP_REFRESH = 3;
  localparam int unsigned OP_SECOND = 4;
  localparam int unsigned OPERATIONS = SPEEDUP_AVAILABLE ? OP_SECOND + 1 : OP_REFRESH + 1;
  localparam int unsigned OPERATION_INDEX_W = $clog2(OPERATIONS);
  localparam int unsigned RMW_SLOTS = 2 * OPERATIONS;
  localparam int unsigned DELTA_W = INCREMENT_W + 2;
  localparam int unsigned SUM_W = VOQ_COUNT_W + 2;
  localparam int unsigned WIDTH = CLASSES * VOQ_COUNT_W;

  // Builds without the mode need only min(count, 2) for their requests.
  localparam int unsigned LEVEL_MAX = SPEEDUP_AVAILABLE ? VOQ_LEVEL_MAX : 2;
  localparam int unsigned LEVEL_W = $clog2(LEVEL_MAX + 1);

  typedef logic signed [DELTA_W-1:0] delta_t;
  typedef logic [VOQ_COUNT_W-1:0] count_t;
  typedef logic [LEVEL_W-1:0] level_t;
  typedef logic [OPERATION_INDEX_W-1:0] operation_index_t;

  typedef struct packed {
    logic   valid;
    port_t  port;
    class_t cls;
  } operation_t;

  // Every grant takes one and the refresh adds nothing, so only the two
  // increment counts are kept with the operations. The twin is a second grant
  // to the output of the grant operation.
  typedef struct packed {
    operation_t [OPERATIONS-1:0] op;
    logic                        twin_valid;
    class_t                      twin_class;
    logic [1:0][INCREMENT_W-1:0] count;
  } member_ops_t;

  typedef struct packed {
    logic                 valid;
    logic                 leader;
    port_t                port;
    delta_t [CLASSES-1:0] delta;
    logic [CLASSES-1:0]   refresh;
  } entry_t;

  // ---------------------------------------------------------------------------
  // Stage strobes and schedule cycle
  // ---------------------------------------------------------------------------
  // Every bank decodes its own copies from the ahead view, so the timebase
  // loads a few flops per bank rather than the schedule logic.
  logic   capture_enable;
  logic   schedule_active_q;
  cycle_t cycle_q;

  lx_stage_strobe #(
      .COPIES(1),
      .CYCLE (0)
  ) u_capture_strobe (
      .clk           (clk),
      .rst_n         (rst_n),
      .slot_all_ahead(slot_all_ahead),
      .stage_q       (capture_enable)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      schedule_active_q <= 1'b0;
      cycle_q           <= '0;
    end else begin
      schedule_active_q <= slot_all_ahead.running && (slot_all_ahead.cycle < cycle_t'(RMW_SLOTS));
      cycle_q           <= slot_all_ahead.cycle;
    end
  end

  // ---------------------------------------------------------------------------
  // Operation capture
  // ---------------------------------------------------------------------------
  member_ops_t [MEMBERS-1:0] ops_d;
  member_ops_t [MEMBERS-1:0] ops_q;

  always_comb begin
    for (int member = 0; member < MEMBERS; member++) begin
      logic [MATCHINGS-1:0] granted;

      for (int grant = 0; grant < MATCHINGS; grant++) begin
        granted[grant] = grant_valid[member] && grant_match[member][grant].valid;
      end

      // Grants
      ops_d[member].op[OP_GRANT].valid = |granted;
      ops_d[member].op[OP_GRANT].port  = grant_match[member][0].port;
      ops_d[member].op[OP_GRANT].cls   = grant_match[member][0].cls;
      ops_d[member].twin_valid         = 1'b0;
      ops_d[member].twin_class         = '0;
      if (MATCHINGS > 1) begin
        if (!granted[0]) begin
          ops_d[member].op[OP_GRANT].port = grant_match[member][MATCHINGS-1].port;
          ops_d[member].op[OP_GRANT].cls  = grant_match[member][MATCHINGS-1].cls;
        end
        ops_d[member].twin_valid = (&granted)
                                && (grant_match[member][MATCHINGS-1].port == grant_match[member][0].port);
        ops_d[member].twin_class = grant_match[member][MATCHINGS-1].cls;
        // The last operation is OP_SECOND wherever a second grant exists, and
        // this form stays in range in builds of four operations.
        ops_d[member].op[OPERATIONS-1].valid = (&granted) && !ops_d[member].twin_valid;
        ops_d[member].op[OPERATIONS-1].port = grant_match[member][MATCHINGS-1].port;
        ops_d[member].op[OPERATIONS-1].cls = grant_match[member][MATCHINGS-1].cls;
      end

      // Increments
      for (int increment = 0; increment < 2; increment++) begin
        ops_d[member].op[OP_INC0+increment].valid = member_update[member].valid
                                                 && member_update[member].inc[increment].valid;
        ops_d[member].op[OP_INC0+increment].port = member_update[member].inc[increment].port;
        ops_d[member].op[OP_INC0+increment].cls = member_update[member].inc[increment].cls;
        ops_d[member].count[increment] = member_update[member].inc[increment].count;
      end

      // Refresh
      ops_d[member].op[OP_REFRESH].valid = refresh_accept[member];
      ops_d[member].op[OP_REFRESH].port  = member_update[member].refresh.port;
      ops_d[member].op[OP_REFRESH].cls   = member_update[member].refresh.cls;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ops_q <= '0;
    end else if (capture_enable) begin
      ops_q <= ops_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Read schedule
  // ---------------------------------------------------------------------------
  // Slot s reads operation s / 2 of member s % 2 in cycle s. Slot 0 reads in
  // the capture cycle and takes its operations straight from the inputs. Only
  // the scheduled operation is merged with the others of its entry, so one
  // merge serves every slot.
  logic             slot_member;
  operation_index_t slot_operation;
  logic             slot_present;
  member_ops_t      slot_ops;
  logic             slot_valid;
  port_t            slot_port;
  entry_t           slot_entry;

  assign slot_member = cycle_q[0];
  assign slot_operation = cycle_q[OPERATION_INDEX_W:1];
  assign slot_present = (MEMBERS > 1) || !slot_member;

  always_comb begin
    slot_ops = '0;
    if (slot_present) begin
      if (cycle_q == '0) begin
        slot_ops = ops_d[0];
      end else begin
        slot_ops = ops_q[slot_member];
      end
    end
  end

  always_comb begin
    slot_valid = 1'b0;
    slot_port  = '0;
    for (int op = 0; op < OPERATIONS; op++) begin
      if (slot_operation == operation_index_t'(op)) begin
        slot_valid = slot_ops.op[op].valid;
        slot_port  = slot_ops.op[op].port;
      end
    end
  end

  // Merge per entry
  always_comb begin
    delta_t amount;

    slot_entry        = '0;
    slot_entry.valid  = slot_valid;
    slot_entry.leader = slot_valid;
    slot_entry.port   = slot_port;
    for (int other = 0; other < OPERATIONS; other++) begin
      unique case (other)
        OP_GRANT, OP_SECOND: amount = -delta_t'(1);
        OP_INC0:             amount = delta_t'(slot_ops.count[0]);
        OP_INC1:             amount = delta_t'(slot_ops.count[1]);
        default:             amount = '0;
      endcase
      if (slot_ops.op[other].valid && (slot_ops.op[other].port == slot_port)) begin
        if (operation_index_t'(other) > slot_operation) begin
          slot_entry.leader = 1'b0;
        end
        for (int cls = 0; cls < CLASSES; cls++) begin
          if (slot_ops.op[other].cls == class_t'(cls)) begin
            slot_entry.delta[cls] = slot_entry.delta[cls] + amount;
            if (other == OP_REFRESH) begin
              slot_entry.refresh[cls] = 1'b1;
            end
          end
        end
      end
    end

    // Twin grant
    if (slot_ops.twin_valid && (slot_ops.op[OP_GRANT].port == slot_port)) begin
      for (int cls = 0; cls < CLASSES; cls++) begin
        if (slot_ops.twin_class == class_t'(cls)) begin
          slot_entry.delta[cls] = slot_entry.delta[cls] - delta_t'(1);
        end
      end
    end
  end

  function automatic logic [ADDRESS_W-1:0] entry_address(input port_t port, input logic member);
    if (MEMBERS > 1) begin
      return ADDRESS_W'({port, member});
    end else begin
      return ADDRESS_W'(port);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Write stage
  // ---------------------------------------------------------------------------
  logic                 write_valid_q;
  logic                 write_member_q;
  port_t                write_port_q;
  delta_t [CLASSES-1:0] write_delta_q;
  logic   [CLASSES-1:0] write_refresh_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_q <= 1'b0;
    end else begin
      write_valid_q <= schedule_active_q && slot_entry.valid && slot_entry.leader;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_member_q  <= 1'b0;
      write_port_q    <= '0;
      write_delta_q   <= '0;
      write_refresh_q <= '0;
    end else if (schedule_active_q) begin
      write_member_q  <= slot_member;
      write_port_q    <= slot_entry.port;
      write_delta_q   <= slot_entry.delta;
      write_refresh_q <= slot_entry.refresh;
    end
  end

  // ---------------------------------------------------------------------------
  // Counter RAM
  // ---------------------------------------------------------------------------
  logic                   read_enable;
  logic   [ADDRESS_W-1:0] read_address;
  logic   [    WIDTH-1:0] read_data;
  logic                   ram_write_enable;
  logic   [ADDRESS_W-1:0] ram_write_address;
  logic   [    WIDTH-1:0] ram_write_data;
  logic                   clear_write;
  count_t [  CLASSES-1:0] update_value;
  logic   [  CLASSES-1:0] update_clamp;

  assign read_enable = schedule_active_q && slot_entry.valid;
  assign read_address = entry_address(slot_entry.port, slot_member);

  assign ram_write_enable = clear_write || write_valid_q;
  assign ram_write_address = clear_enable ? ADDRESS_W'(clear_address) : entry_address(
      write_port_q, write_member_q
  );
  assign ram_write_data = clear_enable ? '0 : update_value;

  // A bank of one input holds half the addresses of the clear sweep.
  if (MEMBERS > 1) begin : g_clear_full
    assign clear_write = clear_enable;
  end else begin : g_clear_half
    assign clear_write = clear_enable && (clear_address < CLEAR_W'(DEPTH));
  end

  lx_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk          (clk),
      .read_enable  (read_enable),
      .read_address (read_address),
      .read_data    (read_data),
      .write_enable (ram_write_enable),
      .write_address(ram_write_address),
      .write_data   (ram_write_data)
  );

  // ---------------------------------------------------------------------------
  // Update and clamp
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int cls = 0; cls < CLASSES; cls++) begin
      logic signed [SUM_W-1:0] sum;
      sum = $signed({2'b00, read_data[cls*VOQ_COUNT_W+:VOQ_COUNT_W]}) + SUM_W'(write_delta_q[cls]);
      if (write_refresh_q[cls]) begin
        update_value[cls] = refresh_value[write_member_q];
        update_clamp[cls] = refresh_clamp[write_member_q];
      end else if (sum < 0) begin
        update_value[cls] = '0;
        update_clamp[cls] = 1'b1;
      end else if (sum > SUM_W'(VOQ_COUNT_MAX)) begin
        update_value[cls] = count_t'(VOQ_COUNT_MAX);
        update_clamp[cls] = 1'b1;
      end else begin
        update_value[cls] = sum[VOQ_COUNT_W-1:0];
        update_clamp[cls] = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Request levels
  // ---------------------------------------------------------------------------
  level_t [MEMBERS-1:0][PORTS-1:0][CLASSES-1:0] level_q;

  for (genvar member = 0; member < MEMBERS; member++) begin : g_member
    for (genvar port = 0; port < PORTS; port++) begin : g_port
      logic level_enable;

      assign level_enable = write_valid_q
                         && (write_member_q == 1'(member))
                         && (write_port_q == port_t'(port));

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          level_q[member][port] <= '0;
        end else if (level_enable) begin
          for (int cls = 0; cls < CLASSES; cls++) begin
            level_q[member][port][cls] <= (update_value[cls] > count_t'(LEVEL_MAX))
                                        ? level_t'(LEVEL_MAX) : level_t'(update_value[cls]);
          end
        end
      end
    end

    // Request capture
    voq_row_t [MATCHINGS-1:0]              grant_voq;
    level_t   [    PORTS-1:0][CLASSES-1:0] taken;
    voq_row_t                              request_next;

    always_comb begin
      grant_voq = '0;
      for (int grant = 0; grant < MATCHINGS; grant++) begin
        if (grant_valid[member] && grant_match[member][grant].valid) begin
          grant_voq[grant][grant_match[member][grant].port][grant_match[member][grant].cls] = 1'b1;
        end
      end
    end

    always_comb begin
      for (int port = 0; port < PORTS; port++) begin
        for (int cls = 0; cls < CLASSES; cls++) begin
          taken[port][cls] = '0;
          for (int grant = 0; grant < MATCHINGS; grant++) begin
            taken[port][cls] = taken[port][cls] + level_t'(grant_voq[grant][port][cls]);
          end
          request_next[port][cls] = level_q[member][port][cls] > taken[port][cls];
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        member_request_q[member] <= '0;
      end else if (capture_enable) begin
        member_request_q[member] <= request_next;
      end
    end

    // A level of two cannot tell three cells from two, so builds without the
    // mode hold the second request at zero.
    if (SPEEDUP_AVAILABLE) begin : g_second
      voq_row_t request_second_next;

      always_comb begin
        for (int port = 0; port < PORTS; port++) begin
          for (int cls = 0; cls < CLASSES; cls++) begin
            request_second_next[port][cls] = level_q[member][port][cls]
                                          > taken[port][cls] + level_t'(1);
          end
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          member_request_second_q[member] <= '0;
        end else if (capture_enable) begin
          member_request_second_q[member] <= request_second_next;
        end
      end
    end else begin : g_no_second
      assign member_request_second_q[member] = '0;
    end

    // Clamp event
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        member_clamp_q[member] <= 1'b0;
      end else begin
        member_clamp_q[member] <= write_valid_q
                               && (write_member_q == 1'(member))
                               && (|update_clamp);
      end
    end
  end

endmodule
