// =============================================================================
// tb_lx_ctx_port.sv : late grant launches, sub-slot fields and LAUNCH_LATE
// =============================================================================

module tb_lx_ctx_port;
  import lx_pkg::*;

  // ---------------------------------------------------------------------------
  // Test length and offset plan
  // ---------------------------------------------------------------------------
  localparam int STEADY_SLOTS = 8;
  localparam int FALL_SLOTS = 12;
  localparam int QUIET_SLOTS = 6;
  localparam int BUILD_SLOTS = STEADY_SLOTS + FALL_SLOTS;
  localparam int QUEUE_DEPTH = 64;
  localparam int COUNT_LATENCY = 3;
  localparam int WATCHDOG_CYCLES = 20000;

  // ---------------------------------------------------------------------------
  // DUT: one sender per port and the register block
  // ---------------------------------------------------------------------------
  logic                                                     clk;
  logic                                                     rst_n;
  logic                                                     build;
  logic          [GRANT_ENTRY_W-1:0]                        build_entry_q;
  logic          [GRANT_STAMP_W-1:0]                        timer_q;
  offset_t       [        PORTS-1:0]                        offset;
  lx_in_grant_t  [        PORTS-1:0]                        in_grant;
  lx_mc_status_t [        PORTS-1:0]                        mc_status;
  tag_t          [ GRANT_BUFFER-1:0]                        ring_slot_tag;
  tag_t          [ GRANT_BUFFER-1:0]                        ring_data_tag;
  logic          [ GRANT_BUFFER-1:0][DATA_SLOT_DELAY_W-1:0] ring_ds_base;
  plane_t        [ GRANT_BUFFER-1:0]                        ring_plane;
  word_t         [        PORTS-1:0]                        gnt_word;
  port_vec_t                                                late_event;

  lx_timebase_t                                             timebase;
  logic                                                     apb_psel;
  logic                                                     apb_penable;
  logic                                                     apb_pwrite;
  logic          [   APB_ADDR_W-1:0]                        apb_paddr;
  logic          [             31:0]                        apb_pwdata;
  logic          [             31:0]                        apb_prdata;
  logic                                                     apb_pready;
  logic                                                     apb_pslverr;
  logic                                                     irq;
  lx_cfg_t                                                  cfg_ahead;

  for (genvar port = 0; port < PORTS; port++) begin : g_port
    lx_ctx_port u_port (
        .clk               (clk),
        .rst_n             (rst_n),
        .build             (build),
        .build_entry       (build_entry_q),
        .timer             (timer_q),
        .slot_ctx_offset   (offset[port]),
        .merge_all_live    (1'b1),
        .echo_seq          (REQUEST_SEQ_W'(port)),
        .merge_all_in_grant(in_grant[port]),
        .mcib_ctx_status   (mc_status[port]),
        .ring_slot_tag     (ring_slot_tag),
        .ring_data_tag     (ring_data_tag),
        .ring_ds_base      (ring_ds_base),
        .ring_plane        (ring_plane),
        .gnt_word_o        (gnt_word[port]),
        .late_event_q      (late_event[port])
    );
  end

  lx_csr u_csr (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .slot_all_timebase       (timebase),
      .slot_csr_wait_sync      (1'b0),
      .slot_csr_sync_lost      (1'b0),
      .slot_csr_slewing        (1'b0),
      .voq_csr_init_busy       (1'b0),
      .apb_psel_i              (apb_psel),
      .apb_penable_i           (apb_penable),
      .apb_pwrite_i            (apb_pwrite),
      .apb_paddr_i             (apb_paddr),
      .apb_pwdata_i            (apb_pwdata),
      .apb_pstrb_i             (4'hF),
      .apb_pprot_i             (3'd0),
      .crx_csr_event           ('0),
      .voq_csr_event           ('0),
      .cred_csr_event          ('0),
      .mcib_csr_event          ('0),
      .slot_csr_resync_event   (1'b0),
      .slot_csr_sync_loss_event(1'b0),
      .ctx_csr_event           (late_event),
      .crx_csr_phase           ('0),
      .crx_csr_phase_valid     ('0),
      .merge_all_info          ('0),
      .merge_all_out_grant     ('0),
      .csr_all_cfg_ahead       (cfg_ahead),
      .apb_prdata_o            (apb_prdata),
      .apb_pready_o            (apb_pready),
      .apb_pslverr_o           (apb_pslverr),
      .irq_o                   (irq)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  assign ring_slot_tag = '0;
  assign ring_data_tag = '0;
  assign ring_ds_base  = '0;
  assign ring_plane    = '0;

  // ---------------------------------------------------------------------------
  // Slot timebase, build strobe and stamp timer
  // ---------------------------------------------------------------------------
  logic   running;
  int     cycle_in_slot;
  int     slot_index;
  longint now;

  assign build = running && (cycle_in_slot == 0) && (slot_index < BUILD_SLOTS);

  always_comb begin
    timebase         = '0;
    timebase.running = running;
    timebase.start   = (cycle_in_slot == 0);
    timebase.last    = (cycle_in_slot == SLOT_CYCLES - 1);
    timebase.cycle   = cycle_t'(cycle_in_slot);
    timebase.slot    = slot_t'(slot_index);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_in_slot <= 0;
      slot_index    <= 0;
      timer_q       <= '0;
      build_entry_q <= '0;
      now           <= 0;
    end else begin
      now     <= now + 1;
      timer_q <= timer_q + 1'b1;
      if (build) begin
        build_entry_q <= build_entry_q + 1'b1;
      end
      if (running) begin
        cycle_in_slot <= (cycle_in_slot == SLOT_CYCLES - 1) ? 0 : cycle_in_slot + 1;
        if (cycle_in_slot == SLOT_CYCLES - 1) begin
          slot_index <= slot_index + 1;
        end
      end
    end
  end

  // Even ports drop from the largest offset to 0 in one slot, against the
  // offset rule, so that their next messages are due while the sender is
  // busy. Odd ports keep the rule and never start late.
  function automatic offset_t planned_offset(int port, int slot);
    if (slot < STEADY_SLOTS) begin
      return offset_t'((3 * port + 1) % (OFFSET_MAX + 1));
    end
    if (port % 2 == 0) begin
      return (slot == STEADY_SLOTS) ? offset_t'(OFFSET_MAX) : offset_t'(port % 3);
    end
    return offset_t'((3 * port + 1) % (OFFSET_MAX + 1));
  endfunction

  // Sub-slot 1 fields as in speedup mode. Port and class of an invalid second
  // grant are driven nonzero, because the message must clear them.
  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      offset[port]                 = planned_offset(port, slot_index);
      in_grant[port]               = '0;
      in_grant[port].uc[0].valid   = slot_index[0];
      in_grant[port].uc[0].port    = port_t'((port + slot_index) % PORTS);
      in_grant[port].uc[1].valid   = ((port + slot_index) % 3) != 0;
      in_grant[port].uc[1].port    = port_t'((3 * port + slot_index + 1) % PORTS);
      in_grant[port].uc[1].cls     = class_t'((port + slot_index) % CLASSES);
      mc_status[port]              = '0;
      mc_status[port].expected_seq = MC_SEQ_W'(slot_index);
      mc_status[port].hol_valid    = ((port + 2 * slot_index) % 4) != 0;
      if (mc_status[port].hol_valid && ((port + slot_index) % 5) != 0) begin
        in_grant[port].mc_served  = port_vec_t'(1) << ((port + slot_index) % PORTS);
        in_grant[port].mc_subslot = SUBSLOTS'(1 + (port + slot_index) % 3);
      end
    end
  end

  // Sub-slot 1 and reserved bits of word 2
  function automatic logic [31:0] expected_word2(lx_in_grant_t grant, lx_mc_status_t status);
    logic [31:0] word;
    word = '0;
    if (grant.uc[1].valid) begin
      word[GRANT_WORD2_UC_SECOND_VALID]               = 1'b1;
      word[GRANT_WORD2_UC_SECOND_PORT+:WIRE_PORT_W]   = WIRE_PORT_W'(grant.uc[1].port);
      word[GRANT_WORD2_UC_SECOND_CLASS+:WIRE_CLASS_W] = WIRE_CLASS_W'(grant.uc[1].cls);
    end
    if (status.hol_valid) begin
      word[GRANT_WORD2_MC_SUBSLOT+:SUBSLOTS] = grant.mc_subslot;
    end
    return word;
  endfunction

  localparam logic [31:0] WORD2_LOW_MASK = 32'h0007_FFFF;

  // ---------------------------------------------------------------------------
  // Launch model
  // ---------------------------------------------------------------------------
  // Word 0 is due GRANT_LAUNCH_LATENCY + k cycles after the build, and no sooner
  // than one message after the previous word 0 of the port.
  longint        expected_start[PORTS] [QUEUE_DEPTH];
  bit            expected_late [PORTS] [QUEUE_DEPTH];
  logic   [31:0] expected_word [PORTS] [QUEUE_DEPTH];
  logic   [31:0] sending_word  [PORTS];
  int            queue_head    [PORTS];
  int            queue_tail    [PORTS];
  longint        last_start    [PORTS];
  int            frame         [PORTS];
  int            late_expected;
  int            late_seen;
  int            messages_seen;
  int            builds_seen;
  int            errors;
  int            checks;

  function automatic void fail(string text);
    errors++;
    if (errors <= 20) $display("ERROR cycle=%0d slot=%0d: %s", now, slot_index, text);
  endfunction

  always @(posedge clk) begin
    if (rst_n && build) begin
      builds_seen++;
      for (int port = 0; port < PORTS; port++) begin
        longint due;
        longint start;
        due   = now + GRANT_LAUNCH_LATENCY + longint'(offset[port]);
        start = due;
        if (last_start[port] >= 0 && last_start[port] + GRANT_WORDS > start) begin
          start = last_start[port] + GRANT_WORDS;
        end
        last_start[port] = start;
        expected_start[port][queue_tail[port]%QUEUE_DEPTH] = start;
        expected_late[port][queue_tail[port]%QUEUE_DEPTH] = (start > due);
        expected_word[port][queue_tail[port]%QUEUE_DEPTH] =
            expected_word2(in_grant[port], mc_status[port]);
        queue_tail[port]++;
        if (start > due) begin
          late_expected++;
        end
      end
    end
  end

  // Pin observer and event check
  always @(posedge clk) begin
    if (rst_n) begin
      for (int port = 0; port < PORTS; port++) begin
        logic start_seen;
        logic late_now;
        start_seen = (frame[port] == 0) && (gnt_word[port][31:16] == GRANT_START_CODE);
        late_now   = 1'b0;
        if (start_seen) begin
          messages_seen++;
          if (queue_head[port] == queue_tail[port]) begin
            fail($sformatf("port %0d: message with no build", port));
          end else begin
            longint expected;
            expected = expected_start[port][queue_head[port]%QUEUE_DEPTH];
            late_now = expected_late[port][queue_head[port]%QUEUE_DEPTH];
            sending_word[port] = expected_word[port][queue_head[port]%QUEUE_DEPTH];
            checks++;
            if (expected != now) begin
              fail($sformatf("port %0d: word 0 in cycle %0d, expected %0d", port, now, expected));
            end
            queue_head[port]++;
          end
        end else if (frame[port] == 0 && gnt_word[port] != IDLE_WORD) begin
          fail($sformatf("port %0d: %08x between messages", port, gnt_word[port]));
        end else if (frame[port] == 2) begin
          checks++;
          if ((gnt_word[port] & WORD2_LOW_MASK) != sending_word[port]) begin
            fail($sformatf(
                 "port %0d: word 2 bits 18:0 %05x, expected %05x",
                 port,
                 gnt_word[port] & WORD2_LOW_MASK,
                 sending_word[port]
                 ));
          end
        end
        if (queue_head[port] != queue_tail[port]
            && expected_start[port][queue_head[port]%QUEUE_DEPTH] < now) begin
          fail($sformatf(
               "port %0d: no word 0 in cycle %0d",
               port,
               expected_start[port][queue_head[port]%QUEUE_DEPTH]
               ));
          queue_head[port]++;
        end
        if (late_event[port] != late_now) begin
          fail($sformatf(
               "port %0d: LAUNCH_LATE raised %0d, expected %0d", port, late_event[port], late_now));
        end
        if (late_event[port]) begin
          late_seen++;
        end
        frame[port] = (start_seen || frame[port] != 0) ? (frame[port] + 1) % GRANT_WORDS : 0;
      end
    end
  end

  // Counter and status bit follow each count COUNT_LATENCY cycles later
  int raised_history[COUNT_LATENCY+1];
  int counted;
  bit count_checked;

  always @(posedge clk) begin
    if (rst_n && count_checked) begin
      int raised;
      raised = $countones(late_event);
      for (int index = COUNT_LATENCY; index > 0; index--) begin
        raised_history[index] = raised_history[index-1];
      end
      raised_history[0] = raised;
      counted += raised_history[COUNT_LATENCY];
      if (u_csr.counter_value[LAUNCH_LATE_EVENT] != 32'(counted)) begin
        fail($sformatf(
             "COUNTER[12] holds %0d, expected %0d", u_csr.counter_value[LAUNCH_LATE_EVENT], counted
             ));
      end
      if (raised_history[COUNT_LATENCY] != 0 && !u_csr.int_status_q[LAUNCH_LATE_EVENT]) begin
        fail("INT_STATUS bit 12 clear three cycles after LAUNCH_LATE");
      end
    end
  end

  // ---------------------------------------------------------------------------
  // APB
  // ---------------------------------------------------------------------------
  // Driven and sampled on the falling edge, away from the register updates
  task automatic apb_transfer(input logic write, input logic [APB_ADDR_W-1:0] addr,
                              input logic [31:0] data, output logic [31:0] read_data);
    @(negedge clk);
    apb_psel    = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite  = write;
    apb_paddr   = addr;
    apb_pwdata  = data;
    @(negedge clk);
    apb_penable = 1'b1;
    while (!apb_pready) @(negedge clk);
    read_data = apb_prdata;
    if (apb_pslverr) begin
      fail($sformatf("PSLVERR at 0x%03x", addr));
    end
    @(negedge clk);
    apb_psel    = 1'b0;
    apb_penable = 1'b0;
  endtask

  task automatic expect_read(input logic [APB_ADDR_W-1:0] addr, input logic [31:0] expected,
                             input string name);
    logic [31:0] value;
    apb_transfer(1'b0, addr, '0, value);
    checks++;
    if (value != expected) begin
      fail($sformatf("%s reads %08x, expected %08x", name, value, expected));
    end
  endtask

  localparam logic [APB_ADDR_W-1:0] LATE_COUNTER = REG_COUNTER_BASE
                                                  + APB_ADDR_W'(4 * int'(LAUNCH_LATE_EVENT));
  localparam logic [31:0] LATE_BIT = 32'(1) << int'(LAUNCH_LATE_EVENT);

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    #(2 * WATCHDOG_CYCLES);
    $display("0 passed, 1 failed (watchdog after %0d cycles)", WATCHDOG_CYCLES);
    $finish;
  end

  initial begin
    logic [31:0] unused;
    errors        = 0;
    checks        = 0;
    late_expected = 0;
    late_seen     = 0;
    messages_seen = 0;
    builds_seen   = 0;
    counted       = 0;
    count_checked = 1'b1;
    foreach (raised_history[index]) raised_history[index] = 0;
    for (int port = 0; port < PORTS; port++) begin
      queue_head[port] = 0;
      queue_tail[port] = 0;
      last_start[port] = -1;
      frame[port]      = 0;
    end
    running     = 1'b0;
    apb_psel    = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite  = 1'b0;
    apb_paddr   = '0;
    apb_pwdata  = '0;
    rst_n       = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    apb_transfer(1'b1, REG_INT_ENABLE, LATE_BIT, unused);
    running <= 1'b1;

    while (slot_index < BUILD_SLOTS + QUIET_SLOTS) @(posedge clk);

    // Every build sent once, and the count read back
    for (int port = 0; port < PORTS; port++) begin
      if (queue_head[port] != queue_tail[port]) begin
        fail($sformatf(
             "port %0d: %0d messages never sent", port, queue_tail[port] - queue_head[port]));
      end
    end
    if (late_expected == 0) begin
      fail("the offset plan made no late start");
    end
    if (late_seen != late_expected) begin
      fail($sformatf("%0d late starts raised, expected %0d", late_seen, late_expected));
    end
    @(negedge clk);
    checks++;
    if (!irq) begin
      fail("irq_o low with INT_STATUS bit 12 set and enabled");
    end
    expect_read(LATE_COUNTER, 32'(late_expected), "COUNTER[12]");
    expect_read(REG_INT_STATUS, LATE_BIT, "INT_STATUS");
    for (int event_index = 0; event_index < int'(LAUNCH_LATE_EVENT); event_index++) begin
      expect_read(REG_COUNTER_BASE + APB_ADDR_W'(4 * event_index), '0, $sformatf(
                  "COUNTER[%0d]", event_index));
    end

    // Clear on write and W1C
    count_checked = 1'b0;
    apb_transfer(1'b1, LATE_COUNTER, '0, unused);
    apb_transfer(1'b1, REG_INT_STATUS, LATE_BIT, unused);
    repeat (2) @(negedge clk);
    checks++;
    if (irq) begin
      fail("irq_o high after INT_STATUS bit 12 was cleared");
    end
    expect_read(LATE_COUNTER, '0, "COUNTER[12] after its clear");
    expect_read(REG_INT_STATUS, '0, "INT_STATUS after its clear");

    $display("lx_ctx_port PORTS=%0d S=%0d: %0d builds, %0d messages, %0d late starts, %0d checks",
             PORTS, SLOT_CYCLES, builds_seen, messages_seen, late_seen, checks);
    if (errors == 0) begin
      $display("1 passed, 0 failed");
    end else begin
      $display("0 passed, 1 failed (%0d errors)", errors);
    end
    $finish;
  end

endmodule
