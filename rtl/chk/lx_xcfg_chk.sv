// =============================================================================
// lx_xcfg_chk.sv : configuration word assertions
// =============================================================================

module lx_xcfg_chk
  import lx_pkg::*;
#(
    parameter int unsigned HISTORY   = 8,
    parameter int unsigned HISTORY_W = 3
) (
    input logic                                        clk,
    input logic                                        rst_n,
    input lx_timebase_t                                slot_all_ahead,
    input logic                                        slot_xcfg_prelaunch,
    input slot_t                                       slot_xcfg_data_slot,
    input lx_out_grant_t [        PORTS-1:0]           merge_all_out_grant,
    input logic          [        PORTS-1:0][     5:0] xcfg_select_o,
    input port_vec_t                                   xcfg_parity_o,
    input logic                                        xcfg_valid_o,
    input logic                                        capture,
    input logic          [    HISTORY_W-1:0]           capture_index,
    input logic          [    HISTORY_W-1:0]           launch_index,
    input logic                                        live_hit,
    input logic                                        history_hit,
    input logic          [        PORTS-1:0][PORT_W:0] word_link,
    input port_vec_t                                   word_idle,
    input logic          [STROBE_COPIES-1:0]           start_q
);

  localparam int unsigned WIDE_PORTS = 64;
  localparam int unsigned COUNT_W = 7;

  // ---------------------------------------------------------------------------
  // Timebase seen by the unit
  // ---------------------------------------------------------------------------
  // Only start is needed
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
  port_vec_t [HISTORY-1:0] shadow_mc_q;
  port_vec_t               live_mc;
  port_vec_t               word_mc;
  port_vec_t               word_matched;

  always_comb begin
    for (int unsigned output_port = 0; output_port < PORTS; output_port++) begin
      live_mc[output_port]      = merge_all_out_grant[output_port].mc;
      word_matched[output_port] = word_link[output_port][PORT_W];
    end
    word_mc = live_hit ? live_mc : (history_hit ? shadow_mc_q[launch_index] : '0);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_mc_q <= '0;
    end else if (capture) begin
      shadow_mc_q[capture_index] <= live_mc;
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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      launch_matched_q <= '0;
      launch_mc_q      <= '0;
      launch_idle_q    <= '0;
      launch_source_q  <= '0;
    end else if (slot_xcfg_prelaunch) begin
      launch_matched_q <= word_matched;
      launch_mc_q      <= word_mc & word_matched;
      launch_idle_q    <= WIDE_PORTS'(word_idle);
      for (int unsigned output_port = 0; output_port < PORTS; output_port++) begin
        launch_source_q[output_port] <= word_link[output_port][PORT_W-1:0];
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
        if (launch_matched_q[output_port] && xcfg_select_o[output_port] == 6'(input_port)) begin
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
  // The lead of a word is measured from its launch to the boundary of its data
  // slot. The word of data slot x is held len(x) + L(x) - L(x + 1) cycles, so a
  // word that carries a grant must not be followed by a word with a longer lead.
  logic   to_boundary_q;
  cycle_t lead_count_q;
  logic   carries_q;
  logic   lead_known;
  cycle_t lead_now;
  logic   carries_now;
  logic   previous_valid_q;
  logic   previous_carries_q;
  cycle_t previous_lead_q;

  always_comb begin
    lead_known  = 1'b0;
    lead_now    = lead_count_q;
    carries_now = carries_q;
    if (xcfg_valid_o && timebase_q.start) begin
      lead_known  = 1'b1;
      lead_now    = '0;
      carries_now = (launch_matched_q != '0);
    end else if (to_boundary_q && timebase_q.start) begin
      lead_known = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      to_boundary_q      <= 1'b0;
      lead_count_q       <= '0;
      carries_q          <= 1'b0;
      previous_valid_q   <= 1'b0;
      previous_carries_q <= 1'b0;
      previous_lead_q    <= '0;
    end else begin
      if (xcfg_valid_o && !timebase_q.start) begin
        to_boundary_q <= 1'b1;
        lead_count_q  <= cycle_t'(1);
        carries_q     <= (launch_matched_q != '0);
      end else if (lead_known) begin
        to_boundary_q <= 1'b0;
      end else if (to_boundary_q) begin
        lead_count_q <= lead_count_q + 1'b1;
      end
      if (lead_known) begin
        previous_valid_q   <= 1'b1;
        previous_carries_q <= carries_now;
        previous_lead_q    <= lead_now;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_start_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) start_q == {STROBE_COPIES{timebase_q.start}});

  a_valid_after_prelaunch :
  assert property (@(posedge clk) disable iff (!rst_n) xcfg_valid_o == $past(slot_xcfg_prelaunch));

  a_data_slot_steps :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_xcfg_prelaunch && launched_q |-> slot_xcfg_data_slot == data_slot_step_q);

  a_lead_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) lead_known |-> lead_now <= cycle_t'(LEAD_MAX));

  a_granted_word_held_whole_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      lead_known && previous_valid_q && previous_carries_q |-> lead_now <= previous_lead_q);

  a_outputs_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !xcfg_valid_o |-> $stable(xcfg_select_o));

  a_idle_input_exists :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_xcfg_prelaunch && !(&word_matched) |-> |word_idle);

  a_no_shared_input :
  assert property (@(posedge clk) disable iff (!rst_n) xcfg_valid_o |-> input_conflict == '0);

  for (genvar output_port = 0; output_port < PORTS; output_port++) begin : g_output
    a_parity :
    assert property (@(posedge clk) disable iff (!rst_n)
        xcfg_parity_o[output_port] == ^xcfg_select_o[output_port]);

    a_select_in_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        7'(xcfg_select_o[output_port]) < 7'(PORTS));

    a_matched_source :
    assert property (@(posedge clk) disable iff (!rst_n)
        xcfg_valid_o && launch_matched_q[output_port] |->
        xcfg_select_o[output_port] == 6'(launch_source_q[output_port]));

    a_unmatched_idle :
    assert property (@(posedge clk) disable iff (!rst_n)
        xcfg_valid_o && !launch_matched_q[output_port] |->
        launch_idle_q[xcfg_select_o[output_port]]);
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
    .merge_all_out_grant(merge_all_out_grant),
    .xcfg_select_o      (xcfg_select_o),
    .xcfg_parity_o      (xcfg_parity_o),
    .xcfg_valid_o       (xcfg_valid_o),
    .capture            (capture),
    .capture_index      (capture_index),
    .launch_index       (launch_index),
    .live_hit           (live_hit),
    .history_hit        (history_hit),
    .word_link          (word_link),
    .word_idle          (word_idle),
    .start_q            (start_q)
);
