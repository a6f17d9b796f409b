// =============================================================================
// lx_xcfg.sv : crossbar configuration history and launch
// =============================================================================

module lx_xcfg
  import lx_pkg::*;
(
    input  logic                                                      clk,
    input  logic                                                      rst_n,
    // Only start is read from the ahead view.
    /* verilator lint_off UNUSEDSIGNAL */
    input  lx_timebase_t                                              slot_all_ahead,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                                      slot_xcfg_prelaunch,
    input  slot_t                                                     slot_xcfg_data_slot,
    // Only speedup is read from the configuration, and only the valid flag,
    // ownership, data slot and turn of the matching. Sub-slot 1 is read only
    // in builds that have the speedup mode, and the turn only with planes.
    /* verilator lint_off UNUSEDSIGNAL */
    input  lx_cfg_t                                                   csr_all_cfg_ahead,
    input  lx_match_info_t                                            merge_all_info,
    input  lx_out_grant_t  [SUBSLOTS-1:0][PORTS-1:0]                  merge_all_out_grant,
    input  port_vec_t      [SUBSLOTS-1:0]                             merge_all_idle,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic           [  PLANES-1:0][PORTS-1:0][WIRE_PORT_W-1:0] xcfg_select_o,
    output port_vec_t      [  PLANES-1:0]                             xcfg_parity_o,
    output logic           [  PLANES-1:0]                             xcfg_valid_o
);

  // ---------------------------------------------------------------------------
  // Local constants
  // ---------------------------------------------------------------------------
  localparam int unsigned HISTORY = DELAY_MAX + 1;
  localparam int unsigned HISTORY_W = $clog2(HISTORY);
  localparam int unsigned SELECT_W = WIRE_PORT_W;
  localparam int unsigned WIDE_PORTS = 1 << SELECT_W;
  localparam int unsigned GROUP = 8;
  localparam int unsigned GROUP_W = $clog2(GROUP);
  localparam int unsigned GROUPS = (PORTS + GROUP - 1) / GROUP;
  localparam int unsigned HALF_COUNT_W = $clog2(HALF_SLOT_CYCLES);

  typedef logic [SELECT_W-1:0] select_t;

  typedef struct packed {
    logic  valid;
    port_t source;
  } link_t;

  // ---------------------------------------------------------------------------
  // Start strobe
  // ---------------------------------------------------------------------------
  // The capture follows start also while stopped, so each copy resets to 1,
  // the value of start in the first cycle after reset. The history payload
  // loads from one copy per port group.
  logic [STROBE_COPIES-1:0] start_q;

  for (genvar copy = 0; copy < STROBE_COPIES; copy++) begin : g_start_strobe
    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        start_q[copy] <= 1'b1;
      end else begin
        start_q[copy] <= slot_all_ahead.start;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Matching history by data slot
  // ---------------------------------------------------------------------------
  logic      [      HISTORY-1:0]                           history_valid_q;
  tag_t      [      HISTORY-1:0]                           history_tag_q;
  link_t     [      HISTORY-1:0][MATCHINGS-1:0][PORTS-1:0] history_link_q;
  port_vec_t [      HISTORY-1:0][MATCHINGS-1:0]            history_idle_q;

  logic                                                    capture;
  logic      [STROBE_COPIES-1:0]                           capture_group;
  logic      [    HISTORY_W-1:0]                           capture_index;
  logic      [    HISTORY_W-1:0]                           launch_index;
  link_t     [    MATCHINGS-1:0][    PORTS-1:0]            live_link;

  // M(m) is final from the cycle after its merge, so b(m + 1) always sees it
  assign capture = capture_group[0];
  assign capture_group = start_q & {STROBE_COPIES{merge_all_info.valid & merge_all_info.owns_slot}};
  assign capture_index = merge_all_info.data_slot[HISTORY_W-1:0];
  assign launch_index = slot_xcfg_data_slot[HISTORY_W-1:0];

  always_comb begin
    for (int unsigned word = 0; word < MATCHINGS; word++) begin
      for (int unsigned output_port = 0; output_port < PORTS; output_port++) begin
        live_link[word][output_port].valid  = merge_all_out_grant[word][output_port].valid;
        live_link[word][output_port].source = merge_all_out_grant[word][output_port].source;
      end
    end
  end

  // Clear an entry as it launches, or a data slot left without an owner (by
  // CFG_DELAY toggled at every boundary) would match its old tag 256 slots
  // later. A capture of the launching entry goes out live in the same cycle,
  // so the clear wins.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history_valid_q <= '0;
    end else begin
      for (int unsigned entry = 0; entry < HISTORY; entry++) begin
        if (slot_xcfg_prelaunch && launch_index == HISTORY_W'(entry)) begin
          history_valid_q[entry] <= 1'b0;
        end else if (capture && capture_index == HISTORY_W'(entry)) begin
          history_valid_q[entry] <= 1'b1;
        end
      end
    end
  end

  // Payload is not reset, because word 0 is qualified by the valid bits above
  // and word 1 by second_hit_q, which loads as the prelaunch clears the entry.
  for (genvar entry = 0; entry < HISTORY; entry++) begin : g_entry
    logic [STROBE_COPIES-1:0] load;

    assign load = capture_group & {STROBE_COPIES{capture_index == HISTORY_W'(entry)}};

    always_ff @(posedge clk) begin
      if (load[0]) begin
        history_tag_q[entry] <= merge_all_info.data_slot[TAG_W-1:0];
      end
      for (int unsigned word = 0; word < MATCHINGS; word++) begin
        for (int unsigned port = 0; port < PORTS; port++) begin
          if (load[port/STROBE_GROUP]) begin
            history_link_q[entry][word][port] <= live_link[word][port];
            history_idle_q[entry][word][port] <= merge_all_idle[word][port];
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Second word in speedup mode
  // ---------------------------------------------------------------------------
  // Word 1 of a data slot goes out HALF_SLOT_CYCLES cycles after word 0, so the
  // countdown starts at every prelaunch and the data slot found then is kept.
  // The lead is at most HALF_SLOT_CYCLES - 2 in this mode, so word 1 always
  // leaves before the next prelaunch and after its entry was captured.
  logic                 speedup_q;
  logic                 second_launch;
  logic                 second_hit_q;
  logic [HISTORY_W-1:0] second_index_q;
  logic                 live_hit;
  logic                 history_hit;

  if (SPEEDUP_AVAILABLE) begin : g_mode
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        speedup_q <= CFG_RESET.speedup;
      end else begin
        speedup_q <= csr_all_cfg_ahead.speedup;
      end
    end
  end else begin : g_normal
    assign speedup_q = 1'b0;
  end

  // With planes both matchings of a slot leave at once, so there is no
  // sub-slot word.
  if (SPEEDUP_AVAILABLE && PLANES == 1) begin : g_second
    logic [HALF_COUNT_W-1:0] half_count_q;
    logic                    second_launch_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        half_count_q <= '0;
      end else if (slot_xcfg_prelaunch && speedup_q) begin
        half_count_q <= HALF_COUNT_W'(HALF_SLOT_CYCLES - 1);
      end else if (half_count_q != '0) begin
        half_count_q <= half_count_q - 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        second_launch_q <= 1'b0;
      end else begin
        second_launch_q <= (half_count_q == HALF_COUNT_W'(1));
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        second_hit_q   <= 1'b0;
        second_index_q <= '0;
      end else if (slot_xcfg_prelaunch) begin
        second_hit_q   <= live_hit | history_hit;
        second_index_q <= launch_index;
      end
    end

    assign second_launch = second_launch_q;
  end else begin : g_single
    assign second_launch  = 1'b0;
    assign second_hit_q   = 1'b0;
    assign second_index_q = '0;
  end

  // ---------------------------------------------------------------------------
  // Word of the data slot being launched
  // ---------------------------------------------------------------------------
  // With planes this is the word of matching 0
  link_t     [PORTS-1:0] word_link;
  port_vec_t             word_idle;

  // With D = 1 and the largest lead in a short slot, the prelaunch is the
  // start cycle that captures the owner, so the live matching is used.
  assign live_hit = merge_all_info.valid & merge_all_info.owns_slot &
      (merge_all_info.data_slot == slot_xcfg_data_slot);
  assign history_hit = history_valid_q[launch_index] &
      (history_tag_q[launch_index] == slot_xcfg_data_slot[TAG_W-1:0]);

  // An empty data slot launches its second word empty as well
  always_comb begin
    if (second_launch) begin
      if (second_hit_q) begin
        word_link = history_link_q[second_index_q][MATCHINGS-1];
        word_idle = history_idle_q[second_index_q][MATCHINGS-1];
      end else begin
        word_link = '0;
        word_idle = '1;
      end
    end else if (live_hit) begin
      word_link = live_link[0];
      word_idle = merge_all_idle[0];
    end else if (history_hit) begin
      word_link = history_link_q[launch_index][0];
      word_idle = history_idle_q[launch_index][0];
    end else begin
      word_link = '0;
      word_idle = '1;
    end
  end

  // ---------------------------------------------------------------------------
  // Lowest idle input
  // ---------------------------------------------------------------------------
  // Same encoder as below, for the word of matching 1 with planes
  function automatic select_t first_idle(input logic [WIDE_PORTS-1:0] idle);
    logic    [GROUPS-1:0]              any;
    logic    [GROUPS-1:0][GROUP_W-1:0] first;
    select_t                           lowest;
    for (int unsigned group = 0; group < GROUPS; group++) begin
      any[group]   = 1'b0;
      first[group] = '0;
      for (int member = GROUP - 1; member >= 0; member--) begin
        if (idle[group*GROUP+member]) begin
          any[group]   = 1'b1;
          first[group] = GROUP_W'(member);
        end
      end
    end
    lowest = '0;
    for (int group = GROUPS - 1; group >= 0; group--) begin
      if (any[group]) begin
        lowest = select_t'(group * GROUP) | select_t'(first[group]);
      end
    end
    return lowest;
  endfunction

  logic    [    GROUPS-1:0]              group_any;
  logic    [    GROUPS-1:0][GROUP_W-1:0] group_first;
  logic    [WIDE_PORTS-1:0]              idle_wide;
  select_t                               lowest_idle;

  assign idle_wide = WIDE_PORTS'(word_idle);

  // Two levels of eight keep the encoder shallow at 64 ports
  always_comb begin
    for (int unsigned group = 0; group < GROUPS; group++) begin
      group_any[group]   = 1'b0;
      group_first[group] = '0;
      for (int member = GROUP - 1; member >= 0; member--) begin
        if (idle_wide[group*GROUP+member]) begin
          group_any[group]   = 1'b1;
          group_first[group] = GROUP_W'(member);
        end
      end
    end
    lowest_idle = '0;
    for (int group = GROUPS - 1; group >= 0; group--) begin
      if (group_any[group]) begin
        lowest_idle = select_t'(group * GROUP) | select_t'(group_first[group]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Selects and parity
  // ---------------------------------------------------------------------------
  if (PLANES == 1) begin : g_one_plane
    select_t   [PORTS-1:0] select_q;
    select_t   [PORTS-1:0] select_next;
    port_vec_t             parity_next;
    port_vec_t             parity_q;
    logic                  valid_q;

    always_comb begin
      for (int unsigned output_port = 0; output_port < PORTS; output_port++) begin
        if (word_link[output_port].valid) begin
          select_next[output_port] = select_t'(word_link[output_port].source);
        end else if (idle_wide[select_q[output_port]]) begin
          select_next[output_port] = select_q[output_port];
        end else begin
          select_next[output_port] = lowest_idle;
        end
        parity_next[output_port] = ^select_next[output_port];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        select_q <= '0;
        parity_q <= '0;
      end else if (slot_xcfg_prelaunch || second_launch) begin
        select_q <= select_next;
        parity_q <= parity_next;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_q <= 1'b0;
      end else begin
        valid_q <= slot_xcfg_prelaunch || second_launch;
      end
    end

    assign xcfg_select_o[0] = select_q;
    assign xcfg_parity_o[0] = parity_q;
    assign xcfg_valid_o[0]  = valid_q;
  end else begin : g_planes
    localparam int unsigned PLANE_MASK = PLANES - 1;

    // -------------------------------------------------------------------------
    // Turn of every captured entry
    // -------------------------------------------------------------------------
    lx_turn_t [HISTORY-1:0] history_turn_q;

    for (genvar entry = 0; entry < HISTORY; entry++) begin : g_turn_entry
      always_ff @(posedge clk) begin
        if (capture_group[0] && capture_index == HISTORY_W'(entry)) begin
          history_turn_q[entry] <= merge_all_info.turn;
        end
      end
    end

    // -------------------------------------------------------------------------
    // Word of matching 1
    // -------------------------------------------------------------------------
    link_t     [PORTS-1:0] pair_link;
    port_vec_t             pair_idle;
    select_t               pair_lowest_idle;

    if (MATCHINGS > 1) begin : g_pair
      always_comb begin
        if (live_hit) begin
          pair_link = live_link[MATCHINGS-1];
          pair_idle = merge_all_idle[MATCHINGS-1];
        end else if (history_hit) begin
          pair_link = history_link_q[launch_index][MATCHINGS-1];
          pair_idle = history_idle_q[launch_index][MATCHINGS-1];
        end else begin
          pair_link = '0;
          pair_idle = '1;
        end
      end

      assign pair_lowest_idle = first_idle(WIDE_PORTS'(pair_idle));
    end else begin : g_no_pair
      assign pair_link        = '0;
      assign pair_idle        = '1;
      assign pair_lowest_idle = '0;
    end

    // -------------------------------------------------------------------------
    // Planes of the launching data slot
    // -------------------------------------------------------------------------
    // Turn group g takes planes Kg to Kg + K - 1. A data slot that no matching
    // owns leaves empty words on them, and so does a matching that has no
    // working plane.
    lx_turn_t              slot_turn;
    logic                  slot_hit;
    plane_t                slot_group;
    plane_t                group_mask;
    logic     [PLANES-1:0] plane_launch;
    logic     [PLANES-1:0] plane_first;
    logic     [PLANES-1:0] plane_second;

    assign slot_hit   = live_hit | history_hit;
    assign slot_turn  = live_hit ? merge_all_info.turn : history_turn_q[launch_index];
    assign group_mask = speedup_q ? plane_t'(PLANE_MASK >> 1) : plane_t'(PLANE_MASK);
    assign slot_group = slot_xcfg_data_slot[PLANE_W-1:0] & group_mask;

    always_comb begin
      for (int unsigned plane = 0; plane < PLANES; plane++) begin
        plane_launch[plane] = slot_xcfg_prelaunch && ((plane_t'(plane) >> speedup_q) == slot_group);
        plane_first[plane] = slot_hit && slot_turn.working[0] &&
            (slot_turn.plane[0] == plane_t'(plane));
        plane_second[plane] = slot_hit && speedup_q && slot_turn.working[1] &&
            (slot_turn.plane[1] == plane_t'(plane)) && !plane_first[plane];
      end
    end

    // -------------------------------------------------------------------------
    // Plane words
    // -------------------------------------------------------------------------
    select_t   [PLANES-1:0][     PORTS-1:0] select_q;
    select_t   [PLANES-1:0][     PORTS-1:0] select_next;
    port_vec_t [PLANES-1:0]                 parity_next;
    port_vec_t [PLANES-1:0]                 parity_q;
    logic      [PLANES-1:0]                 valid_q;
    link_t     [PLANES-1:0][     PORTS-1:0] plane_link;
    logic      [PLANES-1:0][WIDE_PORTS-1:0] plane_idle;
    select_t   [PLANES-1:0]                 plane_lowest_idle;

    always_comb begin
      for (int unsigned plane = 0; plane < PLANES; plane++) begin
        if (plane_first[plane]) begin
          plane_link[plane]        = word_link;
          plane_idle[plane]        = idle_wide;
          plane_lowest_idle[plane] = lowest_idle;
        end else if (plane_second[plane]) begin
          plane_link[plane]        = pair_link;
          plane_idle[plane]        = WIDE_PORTS'(pair_idle);
          plane_lowest_idle[plane] = pair_lowest_idle;
        end else begin
          plane_link[plane]        = '0;
          plane_idle[plane]        = WIDE_PORTS'(port_vec_t'('1));
          plane_lowest_idle[plane] = '0;
        end
      end
    end

    // The previous select is that of the same plane
    always_comb begin
      for (int unsigned plane = 0; plane < PLANES; plane++) begin
        for (int unsigned output_port = 0; output_port < PORTS; output_port++) begin
          if (plane_link[plane][output_port].valid) begin
            select_next[plane][output_port] = select_t'(plane_link[plane][output_port].source);
          end else if (plane_idle[plane][select_q[plane][output_port]]) begin
            select_next[plane][output_port] = select_q[plane][output_port];
          end else begin
            select_next[plane][output_port] = plane_lowest_idle[plane];
          end
          parity_next[plane][output_port] = ^select_next[plane][output_port];
        end
      end
    end

    for (genvar plane = 0; plane < PLANES; plane++) begin : g_plane
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          select_q[plane] <= '0;
          parity_q[plane] <= '0;
        end else if (plane_launch[plane]) begin
          select_q[plane] <= select_next[plane];
          parity_q[plane] <= parity_next[plane];
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_q <= '0;
      end else begin
        valid_q <= plane_launch;
      end
    end

    assign xcfg_select_o = select_q;
    assign xcfg_parity_o = parity_q;
    assign xcfg_valid_o  = valid_q;
  end

endmodule
