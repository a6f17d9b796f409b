// =============================================================================
// lx_crx_chk.sv : control link receive assertions
// =============================================================================

module lx_crx_chk
  import lx_pkg::*;
(
    input logic                                        clk,
    input logic                                        rst_n,
    // Only the running and last flags, the cycle and the slot are checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input lx_timebase_t                                slot_all_timebase,
    // Only QUIET_SLOTS is checked here
    input lx_cfg_t                                     csr_all_cfg_ahead,
    /* verilator lint_on UNUSEDSIGNAL */
    input lx_update_t   [        PORTS-1:0]            crx_all_update,
    input port_vec_t                                   crx_all_live,
    input port_vec_t                                   crx_csr_phase_valid,
    input logic                                        running_q,
    input logic         [STROBE_COPIES-1:0]            lane_running_q,
    input logic         [STROBE_COPIES-1:0]            lane_last_q,
    input logic         [STROBE_COPIES-1:0]            word_running_q,
    input cycle_t                                      word_cycle_q,
    input logic         [QUIET_SLOTS_W-1:0]            cfg_quiet_slots_q,
    input logic         [QUIET_SLOTS_W-1:0]            quiet_limit,
    input logic         [STROBE_COPIES-1:0]            word_quiet_q,
    input logic                                        quiet_done_q,
    input logic         [              4:0][PORTS-1:0] crx_csr_event
);

  // Assertions are held off through a separate net, because a disable on the
  // asynchronous reset net itself counts as a synchronous use of it in lint.
  logic checks_off;

  assign checks_off = !rst_n;

  // ---------------------------------------------------------------------------
  // Reference registers
  // ---------------------------------------------------------------------------
  // The timebase of the registered link word and the quiet flag, registered
  // from the timebase itself. The armed flag marks every cycle but the first
  // after reset, which shows the reset state rather than the ahead view.
  logic   armed_q;
  logic   timebase_running_q;
  cycle_t timebase_cycle_q;
  logic   quiet_reference;
  logic   timebase_quiet_q;

  assign quiet_reference = slot_all_timebase.running && !quiet_done_q
                         && (32'(slot_all_timebase.slot) < 32'(quiet_limit));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q            <= 1'b0;
      timebase_running_q <= 1'b0;
      timebase_cycle_q   <= '0;
      timebase_quiet_q   <= 1'b0;
    end else begin
      armed_q            <= 1'b1;
      timebase_running_q <= slot_all_timebase.running;
      timebase_cycle_q   <= slot_all_timebase.cycle;
      timebase_quiet_q   <= quiet_reference;
    end
  end

  // Restart records seen since reset, one per lane
  port_vec_t restart_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restart_seen_q <= '0;
    end else if (slot_all_timebase.last) begin
      for (int port = 0; port < PORTS; port++) begin
        if (crx_all_update[port].valid && crx_all_update[port].restart) begin
          restart_seen_q[port] <= 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Local strobes and configuration copy
  // ---------------------------------------------------------------------------
  running_matches_timebase :
  assert property (@(posedge clk) disable iff (checks_off) running_q == slot_all_timebase.running);

  word_cycle_matches_timebase :
  assert property (@(posedge clk) disable iff (checks_off) word_cycle_q == timebase_cycle_q);

  quiet_slots_reset_value :
  assert property (@(posedge clk) disable iff (checks_off)
      !armed_q |-> cfg_quiet_slots_q == CFG_RESET.quiet_slots);

  quiet_slots_follow_ahead :
  assert property (@(posedge clk) disable iff (checks_off) armed_q |-> cfg_quiet_slots_q == $past(
      csr_all_cfg_ahead.quiet_slots
  ));

  for (genvar copy = 0; copy < STROBE_COPIES; copy++) begin : g_copy
    lane_running_matches_timebase :
    assert property (@(posedge clk) disable iff (checks_off)
        lane_running_q[copy] == slot_all_timebase.running);

    lane_last_matches_timebase :
    assert property (@(posedge clk) disable iff (checks_off)
        lane_last_q[copy] == (slot_all_timebase.running && slot_all_timebase.last));

    word_running_matches_timebase :
    assert property (@(posedge clk) disable iff (checks_off)
        word_running_q[copy] == timebase_running_q);

    word_quiet_matches_timebase :
    assert property (@(posedge clk) disable iff (checks_off)
        word_quiet_q[copy] == timebase_quiet_q);
  end

  // ---------------------------------------------------------------------------
  // Quiet slots
  // ---------------------------------------------------------------------------
  quiet_only_while_running :
  assert property (@(posedge clk) disable iff (checks_off)
      timebase_quiet_q |-> slot_all_timebase.running);

  quiet_never_returns :
  assert property (@(posedge clk) disable iff (checks_off) quiet_done_q |=> !timebase_quiet_q);

  no_live_port_while_quiet :
  assert property (@(posedge clk) disable iff (checks_off) timebase_quiet_q |-> (crx_all_live == '0));

  for (genvar port = 0; port < PORTS; port++) begin : g_port

    no_update_while_quiet :
    assert property (@(posedge clk) disable iff (checks_off)
        timebase_quiet_q |-> !crx_all_update[port].valid);

    // -------------------------------------------------------------------------
    // Update record
    // -------------------------------------------------------------------------
    update_only_while_running :
    assert property (@(posedge clk) disable iff (checks_off)
        crx_all_update[port].valid |-> slot_all_timebase.running);

    update_changes_at_boundary :
    assert property (@(posedge clk) disable iff (checks_off) !slot_all_timebase.last |=> $stable(
        crx_all_update[port]
    ));

    restart_update_once :
    assert property (@(posedge clk) disable iff (checks_off)
        slot_all_timebase.last && crx_all_update[port].valid && crx_all_update[port].restart
        |-> !restart_seen_q[port]);

    // -------------------------------------------------------------------------
    // Live flag
    // -------------------------------------------------------------------------
    live_never_falls :
    assert property (@(posedge clk) disable iff (checks_off)
        crx_all_live[port] |=> crx_all_live[port]);

    live_rises_after_restart :
    assert property (@(posedge clk) disable iff (checks_off)
        !crx_all_live[port] ##1 crx_all_live[port] |-> $past(
        slot_all_timebase.last && crx_all_update[port].valid && crx_all_update[port].restart
    ));

    live_only_after_restart_record :
    assert property (@(posedge clk) disable iff (checks_off)
        crx_all_live[port] |-> restart_seen_q[port]);

    // -------------------------------------------------------------------------
    // Events and phase
    // -------------------------------------------------------------------------
    crc_error_alone :
    assert property (@(posedge clk) disable iff (checks_off)
        crx_csr_event[CRC_ERROR_EVENT][port] |-> !crx_csr_event[SEQ_GAP_EVENT][port] &&
        !crx_csr_event[LANE_DROP_EVENT][port] && !crx_csr_event[LANE_SLIP_EVENT][port] &&
        !crx_csr_event[FIELD_ERROR_EVENT][port]);

    slip_and_drop_exclusive :
    assert property (@(posedge clk) disable iff (checks_off)
        !(crx_csr_event[LANE_SLIP_EVENT][port] && crx_csr_event[LANE_DROP_EVENT][port]));

    phase_valid_never_falls :
    assert property (@(posedge clk) disable iff (checks_off)
        crx_csr_phase_valid[port] |=> crx_csr_phase_valid[port]);

  end

endmodule

bind lx_crx lx_crx_chk u_lx_crx_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .slot_all_timebase  (slot_all_timebase),
    .csr_all_cfg_ahead  (csr_all_cfg_ahead),
    .crx_all_update     (crx_all_update),
    .crx_all_live       (crx_all_live),
    .crx_csr_phase_valid(crx_csr_phase_valid),
    .running_q          (running_q),
    .lane_running_q     (lane_running_q),
    .lane_last_q        (lane_last_q),
    .word_running_q     (word_running_q),
    .word_cycle_q       (word_cycle_q),
    .cfg_quiet_slots_q  (cfg_quiet_slots_q),
    .quiet_limit        (quiet_limit),
    .word_quiet_q       (word_quiet_q),
    .quiet_done_q       (quiet_done_q),
    .crx_csr_event      (crx_csr_event)
);
