// =============================================================================
// lx_pkg.sv : build parameters, wire formats and shared structs
// =============================================================================

`ifndef LX_PORTS
`define LX_PORTS 64
`endif
`ifndef LX_CLASSES
`define LX_CLASSES 4
`endif
`ifndef LX_SLOT_CYCLES
`define LX_SLOT_CYCLES 12
`endif
`ifndef LX_PLANES
`define LX_PLANES 1
`endif

package lx_pkg;

  // Verible does not align package parameters, so their columns are kept by hand
  // verilog_format: off
  // ---------------------------------------------------------------------------
  // Build parameters
  // ---------------------------------------------------------------------------
  localparam int unsigned PORTS       = `LX_PORTS;
  localparam int unsigned CLASSES     = `LX_CLASSES;
  localparam int unsigned SLOT_CYCLES = `LX_SLOT_CYCLES;
  localparam int unsigned PLANES      = `LX_PLANES;

  localparam int unsigned PORT_W  = (PORTS > 1) ? $clog2(PORTS) : 1;
  localparam int unsigned CLASS_W = (CLASSES > 1) ? $clog2(CLASSES) : 1;
  localparam int unsigned CYCLE_W = 5;
  localparam int unsigned SLOT_W  = 16;
  localparam int unsigned TAG_W   = 8;

  // Planes
  localparam int unsigned PLANE_W      = (PLANES > 1) ? $clog2(PLANES) : 1;
  localparam int unsigned PLANE_SHIFT  = (PLANES > 1) ? $clog2(PLANES) : 0;

  // ---------------------------------------------------------------------------
  // Scheduler constants
  // ---------------------------------------------------------------------------
  localparam int unsigned UC_ITERATIONS        = (SLOT_CYCLES - 3) / 2;
  localparam int unsigned UC_ITERATIONS_FIRST  = (UC_ITERATIONS + 1) / 2;
  localparam int unsigned MERGE_CYCLE          = SLOT_CYCLES - 2;
  localparam int unsigned VOQ_COUNT_W          = 12;
  localparam int unsigned VOQ_COUNT_MAX        = (1 << VOQ_COUNT_W) - 1;
  localparam int unsigned VOQ_LEVEL_MAX        = 4;
  localparam int unsigned VOQ_LEVEL_W          = $clog2(VOQ_LEVEL_MAX + 1);
  localparam int unsigned INCREMENT_W          = 4;
  localparam int unsigned HISTORY_SLOTS        = 16;
  localparam int unsigned CREDIT_W             = 8;
  localparam int unsigned AGE_W                = 10;
  localparam int unsigned AGE_MAX              = (1 << AGE_W) - 1;
  localparam int unsigned WEIGHT_COEFFICIENT_W = 4;
  localparam int unsigned WEIGHT_W             = 14;
  localparam int unsigned FANOUT_W             = 7;
  localparam int unsigned MC_SEQ_W             = 4;
  localparam int unsigned MC_QUEUE_DEPTH       = 4;
  localparam int unsigned REQUEST_SEQ_W        = 8;
  localparam int unsigned MC_J_W               = 7;
  localparam int unsigned MC_J_MAX             = 64;
  localparam int unsigned MC_SLOTS_W           = 5;
  localparam int unsigned MC_SLOTS_PERIOD      = 16;
  localparam int unsigned QUIET_SLOTS_W        = 8;
  localparam int unsigned DELAY_W              = 3;
  localparam int unsigned DELAY_MIN            = 1;
  localparam int unsigned DELAY_MAX            = 7;
  localparam int unsigned LEAD_W               = 4;
  localparam int unsigned LEAD_MAX             = SLOT_CYCLES - 2;
  localparam int unsigned SUBSLOTS             = 2;
  localparam bit          SPEEDUP_AVAILABLE    = (SLOT_CYCLES >= 12);
  localparam int unsigned MATCHINGS            = SPEEDUP_AVAILABLE ? SUBSLOTS : 1;
  localparam int unsigned HALF_SLOT_CYCLES     = SLOT_CYCLES / 2;
  localparam int unsigned SPEEDUP_LEAD_MAX     = HALF_SLOT_CYCLES - 2;
  localparam int unsigned OFFSET_W             = 6;
  localparam int unsigned OFFSET_MAX           = 2 * SLOT_CYCLES;
  localparam int unsigned LENGTH_PLAN          = 8;
  localparam int unsigned GRANT_BUFFER         = 4;
  localparam int unsigned GRANT_ENTRY_W        = $clog2(GRANT_BUFFER);
  localparam int unsigned DATA_SLOT_DELAY_W    = 8;
  localparam int unsigned STROBE_GROUP         = 8;
  localparam int unsigned STROBE_COPIES        = (PORTS + STROBE_GROUP - 1) / STROBE_GROUP;

  // ---------------------------------------------------------------------------
  // Link framing
  // ---------------------------------------------------------------------------
  localparam int unsigned WORD_W               = 32;
  localparam int unsigned WIRE_PORT_W          = 6;
  localparam int unsigned WIRE_CLASS_W         = 2;
  localparam int unsigned WIRE_BITMAP_W        = 64;
  localparam int unsigned REQUEST_WORDS        = 6;
  localparam int unsigned GRANT_WORDS          = 8;
  localparam logic [15:0] REQUEST_START_CODE   = 16'hFB5A;
  localparam logic [15:0] GRANT_START_CODE     = 16'hFB5C;
  localparam logic [31:0] IDLE_WORD            = 32'h0707_0707;
  localparam logic [15:0] CRC_POLY             = 16'h1021;
  localparam logic [15:0] CRC_INIT             = 16'hFFFF;
  localparam int unsigned CRX_CUTOFF           = 3;
  localparam int unsigned GRANT_LAUNCH_LATENCY = 2;
  localparam int unsigned SYNC_LATENCY         = 2;
  localparam int unsigned OFFSET_STEP          = SLOT_CYCLES - 1 - GRANT_WORDS;

  // A launch stamp must not wrap between the build and word 0, which is at
  // most 1 + OFFSET_MAX cycles later.
  localparam int unsigned GRANT_STAMP_W        = $clog2(OFFSET_MAX + 2);

  // Request word 1
  localparam int unsigned REQUEST_WORD1_INCREMENT0_LSB = 20;
  localparam int unsigned REQUEST_WORD1_INCREMENT1_LSB = 8;
  localparam int unsigned REQUEST_WORD1_FREE_LSB       = 0;
  // Request word 2
  localparam int unsigned REQUEST_WORD2_REFRESH_VALID  = 31;
  localparam int unsigned REQUEST_WORD2_REFRESH_PORT   = 25;
  localparam int unsigned REQUEST_WORD2_REFRESH_CLASS  = 23;
  localparam int unsigned REQUEST_WORD2_REFRESH_COUNT  = 11;
  localparam int unsigned REQUEST_WORD2_CREDIT_TAG     = 3;
  localparam int unsigned REQUEST_WORD2_RESTART        = 2;
  // Request word 5
  localparam int unsigned REQUEST_WORD5_MC_VALID       = 31;
  localparam int unsigned REQUEST_WORD5_MC_SEQ         = 27;
  localparam int unsigned REQUEST_WORD5_MC_CLASS       = 25;

  // Grant word 1
  localparam int unsigned GRANT_WORD1_ECHO_SEQ         = 24;
  localparam int unsigned GRANT_WORD1_RESTART          = 23;
  localparam int unsigned GRANT_WORD1_UC_VALID         = 22;
  localparam int unsigned GRANT_WORD1_UC_PORT          = 16;
  localparam int unsigned GRANT_WORD1_UC_CLASS         = 14;
  localparam int unsigned GRANT_WORD1_OFFSET           = 8;
  localparam int unsigned GRANT_WORD1_DATA_SLOT_DELAY  = 0;
  // Grant word 2
  localparam int unsigned GRANT_WORD2_MC_GRANT         = 31;
  localparam int unsigned GRANT_WORD2_MC_RETIRE        = 30;
  localparam int unsigned GRANT_WORD2_MC_HOL           = 29;
  localparam int unsigned GRANT_WORD2_MC_CLASS         = 27;
  localparam int unsigned GRANT_WORD2_MC_HOL_SEQ       = 23;
  localparam int unsigned GRANT_WORD2_MC_EXPECTED_SEQ  = 19;
  localparam int unsigned GRANT_WORD2_UC_SECOND_VALID  = 18;
  localparam int unsigned GRANT_WORD2_UC_SECOND_PORT   = 12;
  localparam int unsigned GRANT_WORD2_UC_SECOND_CLASS  = 10;
  localparam int unsigned GRANT_WORD2_MC_SUBSLOT       = 8;
  localparam int unsigned GRANT_WORD2_PLANE            = 0;

  // ---------------------------------------------------------------------------
  // Register map (byte addresses)
  // ---------------------------------------------------------------------------
  localparam int unsigned APB_ADDR_W   = 12;
  localparam int unsigned APB_PROT_W   = 3;
  localparam int unsigned BYTE_W       = 8;
  localparam int unsigned APB_STROBE_W = WORD_W / BYTE_W;

  localparam logic [APB_ADDR_W-1:0] REG_ID            = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_BUILD         = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_CTRL          = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_COMMIT        = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS        = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_SLOT          = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_SYNC_CTRL     = 12'h018;
  localparam logic [APB_ADDR_W-1:0] REG_TIMING        = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] REG_MC_CTRL       = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_RESTART_CTRL  = 12'h024;
  localparam logic [APB_ADDR_W-1:0] REG_MODE          = 12'h028;
  localparam logic [APB_ADDR_W-1:0] REG_PLANE_ENABLE  = 12'h02C;
  localparam logic [APB_ADDR_W-1:0] REG_IN_ENABLE_LO  = 12'h030;
  localparam logic [APB_ADDR_W-1:0] REG_IN_ENABLE_HI  = 12'h034;
  localparam logic [APB_ADDR_W-1:0] REG_OUT_ENABLE_LO = 12'h038;
  localparam logic [APB_ADDR_W-1:0] REG_OUT_ENABLE_HI = 12'h03C;
  localparam logic [APB_ADDR_W-1:0] REG_INT_STATUS    = 12'h040;
  localparam logic [APB_ADDR_W-1:0] REG_INT_ENABLE    = 12'h044;
  localparam logic [APB_ADDR_W-1:0] REG_COUNTER_BASE  = 12'h080;
  localparam logic [APB_ADDR_W-1:0] REG_OFFSET_BASE   = 12'h100;
  localparam logic [APB_ADDR_W-1:0] REG_PHASE_BASE    = 12'h200;
  localparam logic [APB_ADDR_W-1:0] REG_PLANE_GRANTS  = 12'h0C0;
  localparam logic [APB_ADDR_W-1:0] REG_TX_LANE_BASE  = 12'h300;
  localparam logic [APB_ADDR_W-1:0] REG_RX_LANE_BASE  = 12'h340;

  localparam logic [31:0] ID_VALUE = 32'h4C58_0100;

  // Field positions
  localparam int unsigned BUILD_PORTS_LSB           = 0;
  localparam int unsigned BUILD_PORTS_W             = 7;
  localparam int unsigned BUILD_CLASSES_LSB         = 8;
  localparam int unsigned BUILD_CLASSES_W           = 3;
  localparam int unsigned BUILD_SLOT_CYCLES_LSB     = 16;
  localparam int unsigned BUILD_SLOT_CYCLES_W       = 5;
  localparam int unsigned BUILD_SPEEDUP_BIT         = 24;
  localparam int unsigned BUILD_PLANES_LSB          = 25;
  localparam int unsigned BUILD_PLANES_W            = 2;
  localparam int unsigned CTRL_ENABLE_BIT           = 0;
  localparam int unsigned COMMIT_COMMIT_BIT         = 0;
  localparam int unsigned STATUS_COMMIT_PENDING_BIT = 0;
  localparam int unsigned STATUS_RUNNING_BIT        = 1;
  localparam int unsigned STATUS_WAIT_SYNC_BIT      = 2;
  localparam int unsigned STATUS_SYNC_LOST_BIT      = 3;
  localparam int unsigned STATUS_SLEWING_BIT        = 4;
  localparam int unsigned STATUS_INIT_BUSY_BIT      = 5;
  localparam int unsigned SYNC_CTRL_TOLERANCE_LSB   = 0;
  localparam int unsigned SYNC_CTRL_CONFIRM_LSB     = 8;
  localparam int unsigned SYNC_CTRL_LOSS_LSB        = 16;
  localparam int unsigned TIMING_CFG_DELAY_LSB      = 0;
  localparam int unsigned TIMING_CFG_LEAD_LSB       = 8;
  localparam int unsigned MC_CTRL_MC_J_LSB          = 0;
  localparam int unsigned MC_CTRL_WEIGHT_A_LSB      = 8;
  localparam int unsigned MC_CTRL_WEIGHT_F_LSB      = 12;
  localparam int unsigned MC_CTRL_MC_SLOTS_LSB      = 16;
  localparam int unsigned RESTART_CTRL_QUIET_LSB    = 0;
  localparam int unsigned MODE_SPEEDUP_BIT          = 0;
  localparam int unsigned LAUNCH_OFFSET_LSB         = 0;
  localparam int unsigned LANE_PHASE_PHASE_LSB      = 0;
  localparam int unsigned LANE_PHASE_VALID_BIT      = 8;

  // Sync field widths
  localparam int unsigned SYNC_TOLERANCE_W = 2;
  localparam int unsigned SYNC_CONFIRM_W   = 4;
  localparam int unsigned SYNC_LOSS_W      = 8;

  localparam logic [DELAY_W-1:0]              RESET_CFG_DELAY      = DELAY_W'(2);
  localparam logic [LEAD_W-1:0]               RESET_CFG_LEAD       = LEAD_W'(0);
  localparam logic [SYNC_TOLERANCE_W-1:0]     RESET_SYNC_TOLERANCE = SYNC_TOLERANCE_W'(1);
  localparam logic [SYNC_CONFIRM_W-1:0]       RESET_SYNC_CONFIRM   = SYNC_CONFIRM_W'(3);
  localparam logic [SYNC_LOSS_W-1:0]          RESET_SYNC_LOSS      = SYNC_LOSS_W'(16);
  localparam logic [MC_J_W-1:0]               RESET_MC_J           = MC_J_W'(8);
  localparam logic [WEIGHT_COEFFICIENT_W-1:0] RESET_WEIGHT_A       = WEIGHT_COEFFICIENT_W'(15);
  localparam logic [WEIGHT_COEFFICIENT_W-1:0] RESET_WEIGHT_F       = WEIGHT_COEFFICIENT_W'(1);
  localparam logic [MC_SLOTS_W-1:0]           RESET_MC_SLOTS       = MC_SLOTS_W'(8);
  localparam logic [QUIET_SLOTS_W-1:0]        RESET_QUIET_SLOTS    = QUIET_SLOTS_W'(16);
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Events, one counter and one interrupt bit each
  // ---------------------------------------------------------------------------
  typedef enum logic [3:0] {
    CRC_ERROR_EVENT     = 4'd0,
    SEQ_GAP_EVENT       = 4'd1,
    LANE_DROP_EVENT     = 4'd2,
    LANE_SLIP_EVENT     = 4'd3,
    FIELD_ERROR_EVENT   = 4'd4,
    REFRESH_DROP_EVENT  = 4'd5,
    VOQ_CLAMP_EVENT     = 4'd6,
    CREDIT_DROP_EVENT   = 4'd7,
    CREDIT_CLIP_EVENT   = 4'd8,
    ANNOUNCE_DROP_EVENT = 4'd9,
    RESYNC_EVENT        = 4'd10,
    SYNC_LOSS_EVENT     = 4'd11,
    LAUNCH_LATE_EVENT   = 4'd12
  } lx_event_e;

  localparam int unsigned EVENTS = 13;

  // Lane events of lx_crx, CRC_ERROR to FIELD_ERROR
  localparam int unsigned LANE_EVENTS = int'(FIELD_ERROR_EVENT) + 1;

  // Event outputs of lx_voq and lx_cred
  localparam int unsigned VOQ_EVENTS = 2;
  localparam int unsigned CREDIT_EVENTS = 2;

  // ---------------------------------------------------------------------------
  // Common vector types
  // ---------------------------------------------------------------------------
  typedef logic [PORT_W-1:0] port_t;
  typedef logic [CLASS_W-1:0] class_t;
  typedef logic [PORTS-1:0] port_vec_t;
  typedef logic [CLASSES-1:0] class_vec_t;
  typedef class_vec_t [PORTS-1:0] voq_row_t;
  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [TAG_W-1:0] tag_t;
  typedef logic [CYCLE_W-1:0] cycle_t;
  typedef logic [OFFSET_W-1:0] offset_t;
  typedef logic [WORD_W-1:0] word_t;
  typedef logic [PLANE_W-1:0] plane_t;
  typedef logic [PLANES-1:0] plane_vec_t;
  typedef port_vec_t [PLANES-1:0] lane_enable_t;

  // ---------------------------------------------------------------------------
  // Timebase from lx_slot
  // ---------------------------------------------------------------------------
  // The ahead view carries the values of the next cycle. Its last field holds
  // only while the next cycle runs, because the sync pulse that starts the
  // scheduler cuts the stopped slot short without notice.
  typedef struct packed {
    logic   running;
    logic   start;
    logic   last;
    cycle_t cycle;
    slot_t  slot;
  } lx_timebase_t;

  // State of the timebase in reset and in the first cycle after it
  localparam lx_timebase_t TIMEBASE_RESET = {1'b0, 1'b1, 1'b0, cycle_t'(0), slot_t'(0)};

  // ---------------------------------------------------------------------------
  // Active configuration from lx_csr
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                            enable;
    logic                            speedup;
    logic [SYNC_TOLERANCE_W-1:0]     sync_tolerance;
    logic [SYNC_CONFIRM_W-1:0]       sync_confirm;
    logic [SYNC_LOSS_W-1:0]          sync_loss;
    logic [DELAY_W-1:0]              cfg_delay;
    logic [LEAD_W-1:0]               cfg_lead;
    logic [MC_J_W-1:0]               mc_j;
    logic [WEIGHT_COEFFICIENT_W-1:0] weight_a;
    logic [WEIGHT_COEFFICIENT_W-1:0] weight_f;
    logic [MC_SLOTS_W-1:0]           mc_slots;
    logic [QUIET_SLOTS_W-1:0]        quiet_slots;
    port_vec_t                       in_enable;
    port_vec_t                       out_enable;
    offset_t [PORTS-1:0]             launch_offset;
    plane_vec_t                      plane_enable;
    lane_enable_t                    tx_lane_enable;
    lane_enable_t                    rx_lane_enable;
  } lx_cfg_t;

  // Field order of lx_cfg_t. Icarus reads no named assignment pattern here.
  localparam lx_cfg_t CFG_RESET = {
    1'b0,
    1'b0,
    RESET_SYNC_TOLERANCE,
    RESET_SYNC_CONFIRM,
    RESET_SYNC_LOSS,
    RESET_CFG_DELAY,
    RESET_CFG_LEAD,
    RESET_MC_J,
    RESET_WEIGHT_A,
    RESET_WEIGHT_F,
    RESET_MC_SLOTS,
    RESET_QUIET_SLOTS,
    {PORTS{1'b1}},
    {PORTS{1'b1}},
    {PORTS * OFFSET_W{1'b0}},
    {PLANES{1'b1}},
    {PLANES * PORTS{1'b1}},
    {PLANES * PORTS{1'b1}}
  };

  // ---------------------------------------------------------------------------
  // Decoded request message, one per lane and slot
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                   valid;
    port_t                  port;
    class_t                 cls;
    logic [INCREMENT_W-1:0] count;
  } lx_increment_t;

  typedef struct packed {
    logic                   valid;
    port_t                  port;
    class_t                 cls;
    logic [VOQ_COUNT_W-1:0] count;
  } lx_refresh_t;

  typedef struct packed {
    logic [CREDIT_W-1:0] free;
    tag_t                tag;
  } lx_credit_report_t;

  typedef struct packed {
    logic                valid;
    logic [MC_SEQ_W-1:0] seq;
    class_t              cls;
    port_vec_t           bitmap;
  } lx_announce_t;

  typedef struct packed {
    logic                     valid;
    logic                     restart;
    logic [REQUEST_SEQ_W-1:0] seq;
    tag_t                     ack_tag;
    lx_increment_t [1:0]      inc;
    lx_refresh_t              refresh;
    lx_credit_report_t        credit;
    lx_announce_t             announce;
  } lx_update_t;

  // ---------------------------------------------------------------------------
  // Matching results
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic   valid;
    port_t  port;
    class_t cls;
    logic   first;
  } lx_uc_match_t;

  typedef struct packed {
    logic  valid;
    logic  mc;
    port_t source;
  } lx_out_grant_t;

  // Unicast pair and multicast sub-slots per sub-slot, mc_served over both.
  // Sub-slot 1 stays empty in normal mode.
  typedef struct packed {
    port_vec_t                   mc_served;
    logic [SUBSLOTS-1:0]         mc_subslot;
    lx_uc_match_t [SUBSLOTS-1:0] uc;
  } lx_in_grant_t;

  // Planes of the matchings of one data slot. Matching 1 is unused with K = 1.
  typedef struct packed {
    plane_t [SUBSLOTS-1:0] plane;
    logic [SUBSLOTS-1:0]   working;
  } lx_turn_t;

  typedef struct packed {
    logic     valid;
    logic     owns_slot;
    logic     mc_first;
    slot_t    slot;
    slot_t    data_slot;
    lx_turn_t turn;
  } lx_match_info_t;

  // ---------------------------------------------------------------------------
  // Multicast input block views
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                valid;
    port_vec_t           request;
    logic [WEIGHT_W-1:0] weight;
  } lx_mc_request_t;

  typedef struct packed {
    logic                hol_valid;
    class_t              cls;
    logic [MC_SEQ_W-1:0] hol_seq;
    logic [MC_SEQ_W-1:0] expected_seq;
    port_vec_t           residue_left;
    logic                retire;
  } lx_mc_status_t;

  // ---------------------------------------------------------------------------
  // Ports above the lowest set bit, and the lowest set bit alone
  // ---------------------------------------------------------------------------
  function automatic port_vec_t above_lowest(input port_vec_t vector);
    port_vec_t above;
    above = vector << 1;
    for (int shift = 1; shift < PORTS; shift = shift << 1) begin
      above = above | (above << shift);
    end
    return above;
  endfunction

  function automatic port_vec_t lowest_set(input port_vec_t vector);
    return vector & ~above_lowest(vector);
  endfunction

  // ---------------------------------------------------------------------------
  // Index of the set bit of a one-hot port vector, 0 when none is set
  // ---------------------------------------------------------------------------
  function automatic port_t one_hot_index(input port_vec_t vector);
    port_t index;
    index = '0;
    for (int position = 0; position < PORTS; position++) begin
      if (vector[position]) begin
        index = index | PORT_W'(position);
      end
    end
    return index;
  endfunction

  // ---------------------------------------------------------------------------
  // Turn of a data slot
  // ---------------------------------------------------------------------------
  // log2 of the slots T that a plane word is held, P / K
  function automatic int unsigned turn_shift(input logic speedup);
    return (PLANES > 1) ? PLANE_SHIFT - int'(speedup) : 0;
  endfunction

  // With K = 2 matching 0 takes plane 2g + r of its pair, or the other plane
  // where that one is disabled. With P = 1 both matchings use plane 0.
  function automatic lx_turn_t turn_of(input slot_t data_slot, input logic speedup,
                                       input plane_vec_t plane_enable);
    lx_turn_t turn;
    slot_t    group;
    slot_t    number;
    logic     rotate;
    logic     unused;
    plane_t   first;
    plane_t   second;
    turn = '0;
    if (PLANES == 1) begin
      turn.working = {speedup, 1'b1};
    end else begin
      group  = data_slot & slot_t'((1 << turn_shift(speedup)) - 1);
      number = data_slot >> turn_shift(speedup);
      rotate = number[0] ^ number[4];
      unused = ^{number[SLOT_W-1:5], number[3:1]};
      if (!speedup) begin
        turn.plane[0]   = plane_t'(group);
        turn.working[0] = plane_enable[plane_t'(group)];
      end else begin
        first  = plane_t'({group, rotate});
        second = plane_t'({group, ~rotate});
        if (!plane_enable[first] && plane_enable[second]) begin
          turn.plane   = {first, second};
          turn.working = 2'b01;
        end else begin
          turn.plane   = {second, first};
          turn.working = {plane_enable[second], plane_enable[first]};
        end
      end
    end
    return turn;
  endfunction

  // ---------------------------------------------------------------------------
  // CRC-16, most significant bit first
  // ---------------------------------------------------------------------------
  function automatic logic [15:0] crc16_half(input logic [15:0] crc_in, input logic [15:0] half);
    logic [15:0] crc;
    crc = crc_in;
    for (int bit_index = 15; bit_index >= 0; bit_index--) begin
      if (crc[15] ^ half[bit_index]) begin
        crc = {crc[14:0], 1'b0} ^ CRC_POLY;
      end else begin
        crc = {crc[14:0], 1'b0};
      end
    end
    return crc;
  endfunction

  function automatic logic [15:0] crc16_word(input logic [15:0] crc_in, input word_t word);
    return crc16_half(crc16_half(crc_in, word[WORD_W-1:WORD_W/2]), word[WORD_W/2-1:0]);
  endfunction

endpackage
