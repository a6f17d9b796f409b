// =============================================================================
// tb_lx_csr.sv : plane registers, lane enables and plane grant counters
// =============================================================================

module tb_lx_csr;
  import lx_pkg::*;

  // ---------------------------------------------------------------------------
  // Test plan
  // ---------------------------------------------------------------------------
  localparam int COUNT_SLOTS = 24;
  localparam int WATCHDOG_CYCLES = 20000;
  localparam int PLANE_LOG2 = (PLANES == 4) ? 2 : (PLANES == 2) ? 1 : 0;
  localparam int LANE_PLANES = 4;
  localparam logic [31:0] PLANES_ALL = 32'((1 << PLANES) - 1);
  localparam logic [31:0] BUILD_PLANES_MASK = 32'h0600_0000;

  // Enable bits of existing ports in the low and high lane words
  localparam logic [63:0] PORTS_ALL = (PORTS == 64) ? '1 : ((64'(1) << PORTS) - 1);
  localparam logic [31:0] PORTS_LOW = PORTS_ALL[31:0];
  localparam logic [31:0] PORTS_HIGH = PORTS_ALL[63:32];

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic                                         clk;
  logic                                         rst_n;
  lx_timebase_t                                 timebase;
  logic                                         apb_psel;
  logic                                         apb_penable;
  logic                                         apb_pwrite;
  logic           [  APB_ADDR_W-1:0]            apb_paddr;
  logic           [            31:0]            apb_pwdata;
  logic           [APB_STROBE_W-1:0]            apb_pstrb;
  logic           [            31:0]            apb_prdata;
  logic                                         apb_pready;
  logic                                         apb_pslverr;
  logic                                         irq;
  lx_cfg_t                                      cfg_ahead;
  lx_cfg_t                                      cfg;
  logic                                         rise_ahead;
  lx_match_info_t                               info;
  lx_out_grant_t  [    SUBSLOTS-1:0][PORTS-1:0] out_grant;

  lx_csr u_csr (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .slot_all_timebase       (timebase),
      .slot_csr_wait_sync      (1'b0),
      .slot_csr_sync_lost      (1'b0),
      .slot_csr_slewing        (1'b0),
      .merge_csr_reserved      ('0),
      .voq_csr_init_busy       (1'b0),
      .apb_psel_i              (apb_psel),
      .apb_penable_i           (apb_penable),
      .apb_pwrite_i            (apb_pwrite),
      .apb_paddr_i             (apb_paddr),
      .apb_pwdata_i            (apb_pwdata),
      .apb_pstrb_i             (apb_pstrb),
      .apb_pprot_i             (3'd0),
      .crx_csr_event           ('0),
      .voq_csr_event           ('0),
      .cred_csr_event          ('0),
      .mcib_csr_event          ('0),
      .slot_csr_resync_event   (1'b0),
      .slot_csr_sync_loss_event(1'b0),
      .ctx_csr_event           ('0),
      .crx_csr_phase           ('0),
      .crx_csr_phase_valid     ('0),
      .merge_all_info          (info),
      .merge_all_out_grant     (out_grant),
      .csr_all_cfg_ahead       (cfg_ahead),
      .csr_merge_rise_ahead    (rise_ahead),
      .apb_prdata_o            (apb_prdata),
      .apb_pready_o            (apb_pready),
      .apb_pslverr_o           (apb_pslverr),
      .irq_o                   (irq)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Active configuration, as every unit copies it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg <= CFG_RESET;
    end else begin
      cfg <= cfg_ahead;
    end
  end

  // ---------------------------------------------------------------------------
  // Slot timebase, nominal slots that also run while stopped
  // ---------------------------------------------------------------------------
  logic running;
  int   cycle_in_slot;
  int   slot_index;

  always_comb begin
    timebase         = '0;
    timebase.running = running;
    timebase.start   = (cycle_in_slot == 0);
    timebase.last    = (cycle_in_slot == SLOT_CYCLES - 1);
    timebase.cycle   = cycle_t'(cycle_in_slot);
    timebase.slot    = running ? slot_t'(slot_index) : '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_in_slot <= 0;
      slot_index    <= 0;
    end else begin
      cycle_in_slot <= (cycle_in_slot == SLOT_CYCLES - 1) ? 0 : cycle_in_slot + 1;
      if (running && cycle_in_slot == SLOT_CYCLES - 1) begin
        slot_index <= slot_index + 1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Matchings and expected plane counts
  // ---------------------------------------------------------------------------
  // Each matching loads at the end of MERGE_CYCLE, as from lx_merge. Matching
  // 0 takes plane m mod P and matching 1 the next one, each working only
  // where its plane is enabled in the active configuration.
  longint expected_grants   [PLANES];
  int     matchings_counted;

  function automatic int grants_of(int slot, int matching);
    return (3 * slot + 5 * matching + 1) % (PORTS + 1);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      info      <= '0;
      out_grant <= '0;
    end else if (running && cycle_in_slot == int'(MERGE_CYCLE)) begin
      lx_match_info_t next_info;
      next_info           = '0;
      next_info.valid     = 1'b1;
      next_info.owns_slot = (slot_index % 5) != 3;
      next_info.slot      = slot_t'(slot_index);
      for (int matching = 0; matching < SUBSLOTS; matching++) begin
        int plane;
        plane = (slot_index + matching) % PLANES;
        next_info.turn.plane[matching] = plane_t'(plane);
        next_info.turn.working[matching] = cfg.plane_enable[plane]
                                        && (matching == 0 || (cfg.speedup && PLANES > 1));
        for (int output_port = 0; output_port < PORTS; output_port++) begin
          out_grant[matching][output_port]        <= '0;
          out_grant[matching][output_port].valid  <= output_port < grants_of(slot_index, matching);
          out_grant[matching][output_port].source <= port_t'(output_port);
        end
        if (next_info.owns_slot && next_info.turn.working[matching]) begin
          expected_grants[plane] += grants_of(slot_index, matching);
        end
      end
      matchings_counted++;
      info <= next_info;
    end
  end

  // ---------------------------------------------------------------------------
  // APB
  // ---------------------------------------------------------------------------
  int errors;
  int checks;

  task automatic fail(input string text);
    errors++;
    $display("ERROR at %0t: %s", $time, text);
  endtask

  // Driven and sampled on the falling edge, away from the register updates
  task automatic apb_transfer(input logic write, input logic [APB_ADDR_W-1:0] addr,
                              input logic [31:0] data, input logic [APB_STROBE_W-1:0] strobe,
                              output logic [31:0] read_data, output logic error);
    @(negedge clk);
    apb_psel    = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite  = write;
    apb_paddr   = addr;
    apb_pwdata  = data;
    apb_pstrb   = strobe;
    @(negedge clk);
    apb_penable = 1'b1;
    while (!apb_pready) @(negedge clk);
    read_data = apb_prdata;
    error     = apb_pslverr;
    @(negedge clk);
    apb_psel    = 1'b0;
    apb_penable = 1'b0;
  endtask

  task automatic write_word(input logic [APB_ADDR_W-1:0] addr, input logic [31:0] data,
                            input logic [APB_STROBE_W-1:0] strobe, input logic mapped);
    logic [31:0] unused;
    logic        error;
    apb_transfer(1'b1, addr, data, strobe, unused, error);
    checks++;
    if (error != !mapped) begin
      fail($sformatf("write of 0x%03x gives PSLVERR %0d", addr, error));
    end
  endtask

  task automatic expect_read(input logic [APB_ADDR_W-1:0] addr, input logic [31:0] expected,
                             input logic mapped, input string name);
    logic [31:0] value;
    logic        error;
    apb_transfer(1'b0, addr, '0, '0, value, error);
    checks++;
    if (error != !mapped) begin
      fail($sformatf("%s read gives PSLVERR %0d", name, error));
    end
    if (value != expected) begin
      fail($sformatf("%s reads %08x, expected %08x", name, value, expected));
    end
  endtask

  // Commit and wait for the boundary that applies it
  task automatic commit();
    logic [31:0] status;
    logic        error;
    write_word(REG_COMMIT, 32'h1, 4'hF, 1'b1);
    do begin
      apb_transfer(1'b0, REG_STATUS, '0, '0, status, error);
    end while (status[STATUS_COMMIT_PENDING_BIT]);
    @(negedge clk);
  endtask

  function automatic logic [APB_ADDR_W-1:0] lane_address(input logic rx, input int plane,
                                                         input logic upper);
    return (rx ? REG_RX_LANE_BASE : REG_TX_LANE_BASE) + APB_ADDR_W'(8 * plane + 4 * int'(upper));
  endfunction

  task automatic check_cfg(input string name, input plane_vec_t planes,
                           input lane_enable_t tx_lanes, input lane_enable_t rx_lanes);
    checks++;
    if (cfg.plane_enable != planes || cfg.tx_lane_enable != tx_lanes
        || cfg.rx_lane_enable != rx_lanes) begin
      fail($sformatf(
           "%s: active planes %b, expected %b, or lane enables differ",
           name,
           cfg.plane_enable,
           planes
           ));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    #(2 * WATCHDOG_CYCLES);
    $display("0 passed, 1 failed (watchdog after %0d cycles)", WATCHDOG_CYCLES);
    $finish;
  end

  initial begin
    lane_enable_t tx_expected;
    lane_enable_t rx_expected;
    plane_vec_t   planes_expected;
    logic         speedup;
    logic         mapped;
    int           lead_limit;

    errors            = 0;
    checks            = 0;
    matchings_counted = 0;
    foreach (expected_grants[plane]) expected_grants[plane] = 0;
    running     = 1'b0;
    apb_psel    = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite  = 1'b0;
    apb_paddr   = '0;
    apb_pwdata  = '0;
    apb_pstrb   = '0;
    rst_n       = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    mapped  = (PLANES > 1);
    speedup = SPEEDUP_AVAILABLE;

    // Build field and reset values
    begin
      logic [31:0] build;
      logic        error;
      apb_transfer(1'b0, REG_BUILD, '0, '0, build, error);
      checks++;
      if ((build & BUILD_PLANES_MASK) != (32'(PLANE_LOG2) << 25)) begin
        fail($sformatf("BUILD reads %08x, planes field expected %0d", build, PLANE_LOG2));
      end
    end
    expect_read(REG_PLANE_ENABLE, mapped ? PLANES_ALL : '0, mapped, "PLANE_ENABLE");
    for (int plane = 0; plane < LANE_PLANES; plane++) begin
      logic present;
      present = mapped && (plane < PLANES);
      for (int rx = 0; rx < 2; rx++) begin
        expect_read(lane_address(rx[0], plane, 1'b0), present ? PORTS_LOW : '0, present, $sformatf(
                    "%s_LANE_LO[%0d]", rx ? "RX" : "TX", plane));
        expect_read(lane_address(rx[0], plane, 1'b1), present ? PORTS_HIGH : '0, present, $sformatf(
                    "%s_LANE_HI[%0d]", rx ? "RX" : "TX", plane));
      end
      expect_read(REG_PLANE_GRANTS + APB_ADDR_W'(4 * plane), '0, present, $sformatf(
                  "PLANE_GRANTS[%0d]", plane));
    end
    check_cfg("reset", '1, '1, '1);

    // Staged writes with strobes, then one commit
    planes_expected = '1;
    tx_expected     = '1;
    rx_expected     = '1;
    write_word(REG_PLANE_ENABLE, 32'hFFFF_FFFE, 4'h1, mapped);
    write_word(lane_address(1'b0, PLANES - 1, 1'b0), 32'h0000_0000, 4'h1, mapped);
    write_word(lane_address(1'b1, 0, 1'b1), 32'h0000_0000, 4'h2, mapped);
    if (mapped) begin
      planes_expected[0] = 1'b0;
      for (int port = 0; port < PORTS && port < 8; port++) begin
        tx_expected[PLANES-1][port] = 1'b0;
      end
      for (int port = 40; port < PORTS && port < 48; port++) begin
        rx_expected[0][port] = 1'b0;
      end
    end
    expect_read(REG_PLANE_ENABLE, mapped ? (PLANES_ALL & ~32'h1) : '0, mapped,
                "PLANE_ENABLE staged");
    expect_read(lane_address(1'b0, PLANES - 1, 1'b0), mapped ? (PORTS_LOW & ~32'hFF) : '0, mapped,
                "TX_LANE_LO staged");
    expect_read(lane_address(1'b1, 0, 1'b1), mapped ? (PORTS_HIGH & ~32'hFF00) : '0, mapped,
                "RX_LANE_HI staged");
    check_cfg("before commit", '1, '1, '1);

    // A lead of S - 2 acts as H - 2 only in a one-plane build in speedup mode
    write_word(REG_MODE, 32'(speedup), 4'hF, 1'b1);
    write_word(REG_TIMING, (32'(LEAD_MAX) << TIMING_CFG_LEAD_LSB) | 32'h2, 4'hF, 1'b1);
    commit();
    check_cfg("after commit", planes_expected, tx_expected, rx_expected);
    lead_limit = (PLANES == 1 && speedup) ? SPEEDUP_LEAD_MAX : LEAD_MAX;
    checks++;
    if (int'(cfg.cfg_lead) != lead_limit) begin
      fail($sformatf("acting lead %0d, expected %0d", cfg.cfg_lead, lead_limit));
    end

    // Grant counts per plane, plane 0 disabled
    while (cycle_in_slot != SLOT_CYCLES - 1) @(posedge clk);
    running <= 1'b1;
    while (slot_index < COUNT_SLOTS) @(posedge clk);
    running <= 1'b0;
    repeat (SLOT_CYCLES) @(posedge clk);
    for (int plane = 0; plane < PLANES; plane++) begin
      if (!mapped) begin
        expect_read(REG_PLANE_GRANTS + APB_ADDR_W'(4 * plane), '0, 1'b0, "PLANE_GRANTS[0]");
      end else begin
        expect_read(REG_PLANE_GRANTS + APB_ADDR_W'(4 * plane), 32'(expected_grants[plane]), 1'b1,
                    $sformatf("PLANE_GRANTS[%0d]", plane));
      end
    end
    if (mapped) begin
      checks++;
      if (expected_grants[PLANES-1] == 0) begin
        fail("no grant counted on the last plane");
      end
      write_word(REG_PLANE_GRANTS + APB_ADDR_W'(4 * (PLANES - 1)), '0, 4'h8, 1'b1);
      expect_read(REG_PLANE_GRANTS + APB_ADDR_W'(4 * (PLANES - 1)), '0, 1'b1,
                  "PLANE_GRANTS after its clear");
    end

    $display("lx_csr PORTS=%0d S=%0d P=%0d: %0d matchings counted, %0d checks", PORTS, SLOT_CYCLES,
             PLANES, matchings_counted, checks);
    if (errors == 0) begin
      $display("1 passed, 0 failed");
    end else begin
      $display("0 passed, 1 failed (%0d errors)", errors);
    end
    $finish;
  end

endmodule
