// =============================================================================
// lx_xcfg_chk.sv : configuration word assertions
// =============================================================================

module lx_xcfg_chk
  import lx_pkg::*;
#(
    parameter int unsigned HISTORY   = 8,
    parameter int unsigned HISTORY_W = 3
) (
    input logic                                               clk,
    input logic                                               rst_n,
    input lx_timebase_t                                       slot_all_ahead,
    input logic                                               slot_xcfg_prelaunch,
    input slot_t                                              slot_xcfg_data_slot,
    // Only speedup is read from the configuration, and only the valid flag,
    // ownership and data slot of the matching. The idle inputs are read only
    // with planes.
    /* verilator lint_off UNUSEDSIGNAL */
    input lx_cfg_t                                            csr_all_cfg_ahead,
    input lx_match_info_t                                     merge_all_info,
    input port_vec_t      [     SUBSLOTS-1:0]                 merge_all_idle,
    /* verilator lint_on UNUSEDSIGNAL */
    input lx_out_grant_t  [     SUBSLOTS-1:0][PORTS-1:0]      merge_all_out_grant,
    input logic           [       PLANES-1:0][PORTS-1:0][5:0] xcfg_select_o,
    input port_vec_t      [       PLANES-1:0]                 xcfg_parity_o,
    input logic           [       PLANES-1:0]                 xcfg_valid_o,
    input logic                                               capture,
    input logic           [    HISTORY_W-1:0]                 capture_index,
    input logic           [    HISTORY_W-1:0]                 launch_index,
    input logic                                               live_hit,
    input logic                                               history_hit,
    input logic                                               speedup_q,
    input logic                                               second_launch,
    input logic                                               second_hit_q,
    input logic           [    HISTORY_W-1:0]                 second_index_q,
    input logic           [        PORTS-1:0][ PORT_W:0]      word_link,
    input port_vec_t                                          word_idle,
    input logic           [STROBE_COPIES-1:0]                 start_q
);

  if (PLANES == 1) begin : g_one_plane
    logic      [PORTS-1:0][5:0] bus_select;
    port_vec_t                  bus_parity;
    logic                       bus_valid;

    assign bus_select = xcfg_select_o[0];
    assign bus_parity = xcfg_parity_o[0];
    assign bus_valid  = xcfg_valid_o[0];

    localparam int unsigned WIDE_PORTS = 64;
    localparam int unsigned COUNT_W = 7;
    localparam int unsigned WORD_LAST = SPEEDUP_AVAILABLE ? SUBSLOTS - 1 : 0;
    localparam int unsigned PRELAUNCH_PAST = HALF_SLOT_CYCLES + 1;

    // ---------------------------------------------------------------------------
    // Timebase seen by the unit
    // ---------------------------------------------------------------------------
    // Only start and running are needed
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

    // ---------------------------------------------------------------------------
    // Multicast flags of every captured entry
    // ---------------------------------------------------------------------------
    port_vec_t [ HISTORY-1:0][SUBSLOTS-1:0] shadow_mc_q;
    port_vec_t [SUBSLOTS-1:0]               live_mc;
    port_vec_t                              word_mc;
    port_vec_t                              word_matched;

    always_comb begin
      for (int unsigned word = 0; word < SUBSLOTS; word++) begin
        for (int unsigned output_port = 0; output_port < PORTS; output_port++) begin
          live_mc[word][output_port] = merge_all_out_grant[word][output_port].mc;
        end
      end
      for (int unsigned output_port = 0; output_port < PORTS; output_port++) begin
        word_matched[output_port] = word_link[output_port][PORT_W];
      end
      if (second_launch) begin
        word_mc = second_hit_q ? shadow_mc_q[second_index_q][WORD_LAST] : '0;
      end else begin
        word_mc = live_hit ? live_mc[0] : (history_hit ? shadow_mc_q[launch_index][0] : '0);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        shadow_mc_q <= '0;
      end else if (capture) begin
        shadow_mc_q[capture_index] <= live_mc;
      end
    end

    // ---------------------------------------------------------------------------
    // Mode and launch cycles
    // ---------------------------------------------------------------------------
    // Word 0 is launched the cycle after a prelaunch, word 1 in speedup mode
    // HALF_SLOT_CYCLES cycles after word 0.
    logic                      mode_q;
    logic [PRELAUNCH_PAST-1:0] prelaunch_past_q;
    logic                      first_launch;
    logic                      second_expected;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        mode_q           <= 1'b0;
        prelaunch_past_q <= '0;
      end else begin
        mode_q           <= SPEEDUP_AVAILABLE && csr_all_cfg_ahead.speedup;
        prelaunch_past_q <= {prelaunch_past_q[PRELAUNCH_PAST-2:0], slot_xcfg_prelaunch};
      end
    end

    assign first_launch    = bus_valid && prelaunch_past_q[0];
    assign second_expected = mode_q && prelaunch_past_q[PRELAUNCH_PAST-1];

    // ---------------------------------------------------------------------------
    // Expected words by data slot
    // ---------------------------------------------------------------------------
    // Each owning matching is kept by its full data slot number, and the entry
    // is dropped once the last word of that data slot has left.
    typedef struct packed {
      logic                                       valid;
      slot_t                                      data_slot;
      port_vec_t [SUBSLOTS-1:0]                   matched;
      logic [SUBSLOTS-1:0][PORTS-1:0][PORT_W-1:0] source;
    } expected_t;

    expected_t [  HISTORY-1:0] expected_q;
    logic                      expected_capture;
    logic      [HISTORY_W-1:0] expected_index;
    slot_t                     launch_data_slot_q;
    logic      [HISTORY_W-1:0] launch_entry;
    expected_t                 launch_expected;
    logic                      launch_word;
    logic                      last_word;

    assign expected_capture = timebase_q.start && merge_all_info.valid && merge_all_info.owns_slot;
    assign expected_index = merge_all_info.data_slot[HISTORY_W-1:0];
    assign launch_entry = launch_data_slot_q[HISTORY_W-1:0];
    assign launch_expected = expected_q[launch_entry];
    assign launch_word = second_expected;
    assign last_word = bus_valid && (second_expected || !mode_q);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        launch_data_slot_q <= '0;
      end else if (slot_xcfg_prelaunch) begin
        launch_data_slot_q <= slot_xcfg_data_slot;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        expected_q <= '0;
      end else begin
        if (last_word) begin
          expected_q[launch_entry].valid <= 1'b0;
        end
        if (expected_capture) begin
          expected_q[expected_index].valid     <= 1'b1;
          expected_q[expected_index].data_slot <= merge_all_info.data_slot;
          for (int unsigned word = 0; word < SUBSLOTS; word++) begin
            for (int unsigned output_port = 0; output_port < PORTS; output_port++) begin
              expected_q[expected_index].matched[word][output_port] <=
                merge_all_out_grant[word][output_port].valid;
              expected_q[expected_index].source[word][output_port] <=
                merge_all_out_grant[word][output_port].source;
            end
          end
        end
      end
    end

    // ---------------------------------------------------------------------------
    // Data slot of the next word
    // ---------------------------------------------------------------------------
    // Two launches can fall in adjacent cycles when CFG_LEAD rises in a short
    // slot, so each word is checked to follow the previous one instead.
    logic  launched_q;
    slot_t data_slot_step_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        launched_q       <= 1'b0;
        data_slot_step_q <= '0;
      end else if (slot_xcfg_prelaunch) begin
        launched_q       <= 1'b1;
        data_slot_step_q <= slot_xcfg_data_slot + 1'b1;
      end
    end

    // ---------------------------------------------------------------------------
    // Word at its launch
    // ---------------------------------------------------------------------------
    port_vec_t                              launch_matched_q;
    port_vec_t                              launch_mc_q;
    logic      [WIDE_PORTS-1:0]             launch_idle_q;
    logic      [     PORTS-1:0][PORT_W-1:0] launch_source_q;
    logic      [     PORTS-1:0][       5:0] previous_select_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        launch_matched_q  <= '0;
        launch_mc_q       <= '0;
        launch_idle_q     <= '0;
        launch_source_q   <= '0;
        previous_select_q <= '0;
      end else if (slot_xcfg_prelaunch || second_launch) begin
        launch_matched_q  <= word_matched;
        launch_mc_q       <= word_mc & word_matched;
        launch_idle_q     <= WIDE_PORTS'(word_idle);
        previous_select_q <= bus_select;
        for (int unsigned output_port = 0; output_port < PORTS; output_port++) begin
          launch_source_q[output_port] <= word_link[output_port][PORT_W-1:0];
        end
      end
    end

    // Lowest idle input of the word on the bus
    logic [5:0] lowest_idle;

    always_comb begin
      lowest_idle = '0;
      for (int input_port = WIDE_PORTS - 1; input_port >= 0; input_port--) begin
        if (launch_idle_q[input_port]) begin
          lowest_idle = 6'(input_port);
        end
      end
    end

    // Inputs taken by a unicast output and any other matched output
    logic [WIDE_PORTS-1:0] input_conflict;

    always_comb begin
      for (int unsigned input_port = 0; input_port < WIDE_PORTS; input_port++) begin
        logic [COUNT_W-1:0] unicast_count;
        logic [COUNT_W-1:0] multicast_count;
        unicast_count   = '0;
        multicast_count = '0;
        for (int unsigned output_port = 0; output_port < PORTS; output_port++) begin
          if (launch_matched_q[output_port] && bus_select[output_port] == 6'(input_port)) begin
            if (launch_mc_q[output_port]) begin
              multicast_count = multicast_count + 1'b1;
            end else begin
              unicast_count = unicast_count + 1'b1;
            end
          end
        end
        input_conflict[input_port] = (unicast_count > COUNT_W'(1)) ||
          (unicast_count != '0 && multicast_count != '0);
      end
    end

    // ---------------------------------------------------------------------------
    // Lead of each word
    // ---------------------------------------------------------------------------
    // The lead of a data slot is measured from the launch of its word 0 to its
    // boundary. The word launched before word 0 of data slot x is shortened by
    // L(x) - L(x - 1), so where that word carries a grant the lead must not rise.
    logic   to_boundary_q;
    logic   tail_carries_q;
    cycle_t lead_count_q;
    logic   carries_q;
    logic   lead_known;
    cycle_t lead_now;
    logic   carries_now;
    logic   previous_valid_q;
    cycle_t previous_lead_q;

    always_comb begin
      lead_known  = 1'b0;
      lead_now    = lead_count_q;
      carries_now = carries_q;
      if (first_launch && timebase_q.start) begin
        lead_known  = 1'b1;
        lead_now    = '0;
        carries_now = tail_carries_q;
      end else if (to_boundary_q && timebase_q.start) begin
        lead_known = 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        to_boundary_q    <= 1'b0;
        tail_carries_q   <= 1'b0;
        lead_count_q     <= '0;
        carries_q        <= 1'b0;
        previous_valid_q <= 1'b0;
        previous_lead_q  <= '0;
      end else begin
        if (bus_valid) begin
          tail_carries_q <= (launch_matched_q != '0);
        end
        if (first_launch && !timebase_q.start) begin
          to_boundary_q <= 1'b1;
          lead_count_q  <= cycle_t'(1);
          carries_q     <= tail_carries_q;
        end else if (lead_known) begin
          to_boundary_q <= 1'b0;
        end else if (to_boundary_q) begin
          lead_count_q <= lead_count_q + 1'b1;
        end
        if (lead_known) begin
          previous_valid_q <= 1'b1;
          previous_lead_q  <= lead_now;
        end
      end
    end

    // ---------------------------------------------------------------------------
    // Assertions
    // ---------------------------------------------------------------------------
    a_start_strobe :
    assert property (@(posedge clk) disable iff (!rst_n) start_q == {STROBE_COPIES{timebase_q.start}});

    a_mode_copy :
    assert property (@(posedge clk) disable iff (!rst_n) speedup_q == mode_q);

    a_mode_held_while_running :
    assert property (@(posedge clk) disable iff (!rst_n)
      timebase_q.running && slot_all_ahead.running |->
      mode_q == (SPEEDUP_AVAILABLE && csr_all_cfg_ahead.speedup));

    a_valid_in_launch_cycles :
    assert property (@(posedge clk) disable iff (!rst_n)
      bus_valid == (prelaunch_past_q[0] || second_expected));

    a_second_word_launch :
    assert property (@(posedge clk) disable iff (!rst_n)
      second_launch == (mode_q && prelaunch_past_q[PRELAUNCH_PAST-2]));

    a_second_word_before_next :
    assert property (@(posedge clk) disable iff (!rst_n)
      mode_q && slot_xcfg_prelaunch |-> prelaunch_past_q[PRELAUNCH_PAST-2:0] == '0);

    a_data_slot_steps :
    assert property (@(posedge clk) disable iff (!rst_n)
      slot_xcfg_prelaunch && launched_q |-> slot_xcfg_data_slot == data_slot_step_q);

    a_lead_in_range :
    assert property (@(posedge clk) disable iff (!rst_n)
      lead_known |-> lead_now <= cycle_t'(mode_q ? SPEEDUP_LEAD_MAX : LEAD_MAX));

    a_granted_word_held_whole_slot :
    assert property (@(posedge clk) disable iff (!rst_n)
      lead_known && previous_valid_q && carries_now |-> lead_now <= previous_lead_q);

    a_outputs_hold :
    assert property (@(posedge clk) disable iff (!rst_n) !bus_valid |-> $stable(bus_select));

    a_idle_input_exists :
    assert property (@(posedge clk) disable iff (!rst_n)
      slot_xcfg_prelaunch && !(&word_matched) |-> |word_idle);

    a_no_shared_input :
    assert property (@(posedge clk) disable iff (!rst_n) bus_valid |-> input_conflict == '0);

    for (genvar output_port = 0; output_port < PORTS; output_port++) begin : g_output
      a_parity :
      assert property (@(posedge clk) disable iff (!rst_n)
        bus_parity[output_port] == ^bus_select[output_port]);

      a_select_in_range :
      assert property (@(posedge clk) disable iff (!rst_n) 7'(bus_select[output_port]) < 7'(PORTS));

      a_matched_source :
      assert property (@(posedge clk) disable iff (!rst_n)
        bus_valid && launch_matched_q[output_port] |->
        bus_select[output_port] == 6'(launch_source_q[output_port]));

      a_unmatched_idle :
      assert property (@(posedge clk) disable iff (!rst_n)
        bus_valid && !launch_matched_q[output_port] |->
        launch_idle_q[bus_select[output_port]]);

      a_unmatched_keeps_idle_select :
      assert property (@(posedge clk) disable iff (!rst_n)
        bus_valid && !launch_matched_q[output_port] &&
        launch_idle_q[previous_select_q[output_port]] |->
        bus_select[output_port] == previous_select_q[output_port]);

      a_unmatched_lowest_idle :
      assert property (@(posedge clk) disable iff (!rst_n)
        bus_valid && !launch_matched_q[output_port] &&
        !launch_idle_q[previous_select_q[output_port]] |->
        bus_select[output_port] == lowest_idle);

      a_word_of_owner :
      assert property (@(posedge clk) disable iff (!rst_n)
        bus_valid |->
        launch_matched_q[output_port] == (launch_expected.valid &&
        launch_expected.data_slot == launch_data_slot_q &&
        launch_expected.matched[launch_word][output_port]));

      a_source_of_owner :
      assert property (@(posedge clk) disable iff (!rst_n)
        bus_valid && launch_matched_q[output_port] |->
        launch_source_q[output_port] == launch_expected.source[launch_word][output_port]);
    end
  end else begin : g_planes
    // The sub-slot and word views of the unit serve the one-plane checks
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_views;
    /* verilator lint_on UNUSEDSIGNAL */

    assign unused_views = ^{capture, capture_index, launch_index, live_hit, history_hit,
        second_launch, second_hit_q, second_index_q, word_link, word_idle};

    lx_xcfg_plane_chk #(
        .HISTORY  (HISTORY),
        .HISTORY_W(HISTORY_W)
    ) u_plane_chk (
        .clk                (clk),
        .rst_n              (rst_n),
        .slot_all_ahead     (slot_all_ahead),
        .slot_xcfg_prelaunch(slot_xcfg_prelaunch),
        .slot_xcfg_data_slot(slot_xcfg_data_slot),
        .csr_all_cfg_ahead  (csr_all_cfg_ahead),
        .merge_all_info     (merge_all_info),
        .merge_all_out_grant(merge_all_out_grant),
        .merge_all_idle     (merge_all_idle),
        .xcfg_select_o      (xcfg_select_o),
        .xcfg_parity_o      (xcfg_parity_o),
        .xcfg_valid_o       (xcfg_valid_o),
        .speedup_q          (speedup_q),
        .start_q            (start_q)
    );
  end

endmodule

bind lx_xcfg lx_xcfg_chk #(
    .HISTORY  (HISTORY),
    .HISTORY_W(HISTORY_W)
) u_lx_xcfg_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .slot_all_ahead     (slot_all_ahead),
    .slot_xcfg_prelaunch(slot_xcfg_prelaunch),
    .slot_xcfg_data_slot(slot_xcfg_data_slot),
    .csr_all_cfg_ahead  (csr_all_cfg_ahead),
    .merge_all_info     (merge_all_info),
    .merge_all_out_grant(merge_all_out_grant),
    .merge_all_idle     (merge_all_idle),
    .xcfg_select_o      (xcfg_select_o),
    .xcfg_parity_o      (xcfg_parity_o),
    .xcfg_valid_o       (xcfg_valid_o),
    .capture            (capture),
    .capture_index      (capture_index),
    .launch_index       (launch_index),
    .live_hit           (live_hit),
    .history_hit        (history_hit),
    .speedup_q          (speedup_q),
    .second_launch      (second_launch),
    .second_hit_q       (second_hit_q),
    .second_index_q     (second_index_q),
    .word_link          (word_link),
    .word_idle          (word_idle),
    .start_q            (start_q)
);
