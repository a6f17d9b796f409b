// =============================================================================
// lx_xcfg_plane_chk.sv : configuration word assertions per plane
// =============================================================================

module lx_xcfg_plane_chk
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
    // ownership, data slot and turn of the matching
    /* verilator lint_off UNUSEDSIGNAL */
    input lx_cfg_t                                            csr_all_cfg_ahead,
    input lx_match_info_t                                     merge_all_info,
    /* verilator lint_on UNUSEDSIGNAL */
    input lx_out_grant_t  [     SUBSLOTS-1:0][PORTS-1:0]      merge_all_out_grant,
    input port_vec_t      [     SUBSLOTS-1:0]                 merge_all_idle,
    input logic           [       PLANES-1:0][PORTS-1:0][5:0] xcfg_select_o,
    input port_vec_t      [       PLANES-1:0]                 xcfg_parity_o,
    input logic           [       PLANES-1:0]                 xcfg_valid_o,
    input logic                                               speedup_q,
    input logic           [STROBE_COPIES-1:0]                 start_q
);

  localparam int unsigned WIDE_PORTS = 64;
  localparam int unsigned COUNT_W = 7;
  localparam int unsigned PLANE_MASK = PLANES - 1;

  // ---------------------------------------------------------------------------
  // Timebase and mode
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

  logic  mode_q;
  logic  launch_cycle_q;
  slot_t launch_data_slot_q;
  logic  launched_q;
  slot_t data_slot_step_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_q         <= 1'b0;
      launch_cycle_q <= 1'b0;
    end else begin
      mode_q         <= SPEEDUP_AVAILABLE && csr_all_cfg_ahead.speedup;
      launch_cycle_q <= slot_xcfg_prelaunch;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      launch_data_slot_q <= '0;
      launched_q         <= 1'b0;
      data_slot_step_q   <= '0;
    end else if (slot_xcfg_prelaunch) begin
      launch_data_slot_q <= slot_xcfg_data_slot;
      launched_q         <= 1'b1;
      data_slot_step_q   <= slot_xcfg_data_slot + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Planes of the turn in the launch cycle
  // ---------------------------------------------------------------------------
  plane_t              launch_group;
  logic   [PLANES-1:0] turn_planes;

  assign launch_group = launch_data_slot_q[PLANE_W-1:0] &
      (mode_q ? plane_t'(PLANE_MASK >> 1) : plane_t'(PLANE_MASK));

  always_comb begin
    for (int unsigned plane = 0; plane < PLANES; plane++) begin
      turn_planes[plane] = (plane_t'(plane) >> mode_q) == launch_group;
    end
  end

  // ---------------------------------------------------------------------------
  // Expected matchings by data slot
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                                       valid;
    slot_t                                      data_slot;
    lx_turn_t                                   turn;
    port_vec_t [SUBSLOTS-1:0]                   matched;
    port_vec_t [SUBSLOTS-1:0]                   mc;
    port_vec_t [SUBSLOTS-1:0]                   idle;
    logic [SUBSLOTS-1:0][PORTS-1:0][PORT_W-1:0] source;
  } expected_t;

  expected_t [  HISTORY-1:0] expected_q;
  logic                      expected_capture;
  logic      [HISTORY_W-1:0] expected_index;
  logic      [HISTORY_W-1:0] launch_entry;
  expected_t                 launch_expected;
  logic                      launch_owned;

  assign expected_capture = timebase_q.start && merge_all_info.valid && merge_all_info.owns_slot;
  assign expected_index = merge_all_info.data_slot[HISTORY_W-1:0];
  assign launch_entry = launch_data_slot_q[HISTORY_W-1:0];
  assign launch_expected = expected_q[launch_entry];
  assign launch_owned = launch_expected.valid && launch_expected.data_slot == launch_data_slot_q;

  // Only the valid bits are reset, because a reset of the whole table is a
  // replication past the lint limit at 64 ports and four planes.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned entry = 0; entry < HISTORY; entry++) begin
        expected_q[entry].valid <= 1'b0;
      end
    end else begin
      if (launch_cycle_q) begin
        expected_q[launch_entry].valid <= 1'b0;
      end
      if (expected_capture) begin
        expected_q[expected_index].valid     <= 1'b1;
        expected_q[expected_index].data_slot <= merge_all_info.data_slot;
        expected_q[expected_index].turn      <= merge_all_info.turn;
        expected_q[expected_index].idle      <= merge_all_idle;
        for (int unsigned word = 0; word < SUBSLOTS; word++) begin
          for (int unsigned output_port = 0; output_port < PORTS; output_port++) begin
            expected_q[expected_index].matched[word][output_port] <=
                merge_all_out_grant[word][output_port].valid;
            expected_q[expected_index].mc[word][output_port] <=
                merge_all_out_grant[word][output_port].mc;
            expected_q[expected_index].source[word][output_port] <=
                merge_all_out_grant[word][output_port].source;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Expected word of each plane
  // ---------------------------------------------------------------------------
  // Matching k goes to turn.plane[k] where it has a working plane. Every other
  // plane of the turn takes an empty word.
  port_vec_t [PLANES-1:0]                             plane_matched;
  port_vec_t [PLANES-1:0]                             plane_mc;
  logic      [PLANES-1:0][WIDE_PORTS-1:0]             plane_idle;
  logic      [PLANES-1:0][     PORTS-1:0][PORT_W-1:0] plane_source;

  always_comb begin
    for (int unsigned plane = 0; plane < PLANES; plane++) begin
      plane_matched[plane] = '0;
      plane_mc[plane]      = '0;
      plane_idle[plane]    = WIDE_PORTS'(port_vec_t'('1));
      plane_source[plane]  = '0;
      for (int word = SUBSLOTS - 1; word >= 0; word--) begin
        if (launch_owned && launch_expected.turn.working[word] &&
            (word == 0 || (SPEEDUP_AVAILABLE && mode_q)) &&
            launch_expected.turn.plane[word] == plane_t'(plane)) begin
          plane_matched[plane] = launch_expected.matched[word];
          plane_mc[plane]      = launch_expected.mc[word] & launch_expected.matched[word];
          plane_idle[plane]    = WIDE_PORTS'(launch_expected.idle[word]);
          plane_source[plane]  = launch_expected.source[word];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Bus before each launch
  // ---------------------------------------------------------------------------
  logic [PLANES-1:0][PORTS-1:0][5:0] previous_select_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      previous_select_q <= '0;
    end else if (slot_xcfg_prelaunch) begin
      previous_select_q <= xcfg_select_o;
    end
  end

  // Lowest idle input and shared inputs of each plane word
  logic [PLANES-1:0][           5:0] lowest_idle;
  logic [PLANES-1:0][WIDE_PORTS-1:0] input_conflict;

  always_comb begin
    for (int unsigned plane = 0; plane < PLANES; plane++) begin
      lowest_idle[plane] = '0;
      for (int input_port = WIDE_PORTS - 1; input_port >= 0; input_port--) begin
        if (plane_idle[plane][input_port]) begin
          lowest_idle[plane] = 6'(input_port);
        end
      end
    end
  end

  always_comb begin
    for (int unsigned plane = 0; plane < PLANES; plane++) begin
      for (int unsigned input_port = 0; input_port < WIDE_PORTS; input_port++) begin
        logic [COUNT_W-1:0] unicast_count;
        logic [COUNT_W-1:0] multicast_count;
        unicast_count   = '0;
        multicast_count = '0;
        for (int unsigned output_port = 0; output_port < PORTS; output_port++) begin
          if (plane_matched[plane][output_port] &&
              xcfg_select_o[plane][output_port] == 6'(input_port)) begin
            if (plane_mc[plane][output_port]) begin
              multicast_count = multicast_count + 1'b1;
            end else begin
              unicast_count = unicast_count + 1'b1;
            end
          end
        end
        input_conflict[plane][input_port] = (unicast_count > COUNT_W'(1)) ||
            (unicast_count != '0 && multicast_count != '0);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Lead of each word
  // ---------------------------------------------------------------------------
  // The lead of data slot x is measured from its launch to b(x). A rise of the
  // lead shortens the previous word of each plane of the turn, the word of
  // x - T, so where that word carries a grant the lead must not rise.
  logic                to_boundary_q;
  cycle_t              lead_count_q;
  logic                lead_known;
  cycle_t              lead_now;
  logic   [PLANES-1:0] lead_planes_q;
  logic   [PLANES-1:0] lead_planes;
  logic   [PLANES-1:0] current_carries_q;
  logic   [PLANES-1:0] previous_carries_q;
  logic   [PLANES-1:0] previous_carries;
  logic   [PLANES-1:0] plane_lead_valid_q;
  cycle_t [PLANES-1:0] plane_lead_q;

  always_comb begin
    lead_known       = 1'b0;
    lead_now         = lead_count_q;
    lead_planes      = lead_planes_q;
    previous_carries = previous_carries_q;
    if (launch_cycle_q && timebase_q.start) begin
      lead_known       = 1'b1;
      lead_now         = '0;
      lead_planes      = turn_planes;
      previous_carries = current_carries_q;
    end else if (to_boundary_q && timebase_q.start) begin
      lead_known = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      to_boundary_q      <= 1'b0;
      lead_count_q       <= '0;
      lead_planes_q      <= '0;
      current_carries_q  <= '0;
      previous_carries_q <= '0;
      plane_lead_valid_q <= '0;
      plane_lead_q       <= '0;
    end else begin
      if (launch_cycle_q) begin
        lead_planes_q <= turn_planes;
        for (int unsigned plane = 0; plane < PLANES; plane++) begin
          if (turn_planes[plane]) begin
            previous_carries_q[plane] <= current_carries_q[plane];
            current_carries_q[plane]  <= (plane_matched[plane] != '0);
          end
        end
      end
      if (launch_cycle_q && !timebase_q.start) begin
        to_boundary_q <= 1'b1;
        lead_count_q  <= cycle_t'(1);
      end else if (lead_known) begin
        to_boundary_q <= 1'b0;
      end else if (to_boundary_q) begin
        lead_count_q <= lead_count_q + 1'b1;
      end
      if (lead_known) begin
        for (int unsigned plane = 0; plane < PLANES; plane++) begin
          if (lead_planes[plane]) begin
            plane_lead_valid_q[plane] <= 1'b1;
            plane_lead_q[plane]       <= lead_now;
          end
        end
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

  a_data_slot_steps :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_xcfg_prelaunch && launched_q |-> slot_xcfg_data_slot == data_slot_step_q);

  a_valid_at_turn :
  assert property (@(posedge clk) disable iff (!rst_n)
      xcfg_valid_o == (launch_cycle_q ? turn_planes : '0));

  a_lead_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      lead_known |-> lead_now <= cycle_t'(LEAD_MAX));

  for (genvar plane = 0; plane < PLANES; plane++) begin : g_plane
    a_outputs_hold :
    assert property (@(posedge clk) disable iff (!rst_n) !xcfg_valid_o[plane] |-> $stable(
        xcfg_select_o[plane]
    ) && $stable(
        xcfg_parity_o[plane]
    ));

    a_granted_word_held_whole_turn :
    assert property (@(posedge clk) disable iff (!rst_n)
        lead_known && lead_planes[plane] && plane_lead_valid_q[plane] && previous_carries[plane]
        |-> lead_now <= plane_lead_q[plane]);

    a_no_shared_input :
    assert property (@(posedge clk) disable iff (!rst_n)
        xcfg_valid_o[plane] |-> input_conflict[plane] == '0);

    a_idle_input_exists :
    assert property (@(posedge clk) disable iff (!rst_n)
        xcfg_valid_o[plane] && !(&plane_matched[plane]) |-> |plane_idle[plane]);

    for (genvar output_port = 0; output_port < PORTS; output_port++) begin : g_output
      a_parity :
      assert property (@(posedge clk) disable iff (!rst_n)
          xcfg_parity_o[plane][output_port] == ^xcfg_select_o[plane][output_port]);

      a_select_in_range :
      assert property (@(posedge clk) disable iff (!rst_n)
          7'(xcfg_select_o[plane][output_port]) < 7'(PORTS));

      a_matched_source :
      assert property (@(posedge clk) disable iff (!rst_n)
          xcfg_valid_o[plane] && plane_matched[plane][output_port] |->
          xcfg_select_o[plane][output_port] == 6'(plane_source[plane][output_port]));

      a_unmatched_idle :
      assert property (@(posedge clk) disable iff (!rst_n)
          xcfg_valid_o[plane] && !plane_matched[plane][output_port] |->
          plane_idle[plane][xcfg_select_o[plane][output_port]]);

      a_unmatched_keeps_idle_select :
      assert property (@(posedge clk) disable iff (!rst_n)
          xcfg_valid_o[plane] && !plane_matched[plane][output_port] &&
          plane_idle[plane][previous_select_q[plane][output_port]] |->
          xcfg_select_o[plane][output_port] == previous_select_q[plane][output_port]);

      a_unmatched_lowest_idle :
      assert property (@(posedge clk) disable iff (!rst_n)
          xcfg_valid_o[plane] && !plane_matched[plane][output_port] &&
          !plane_idle[plane][previous_select_q[plane][output_port]] |->
          xcfg_select_o[plane][output_port] == lowest_idle[plane]);
    end
  end

endmodule
