// =============================================================================
// lx_slot_chk.sv : timebase and launch timing assertions
// =============================================================================

module lx_slot_chk
  import lx_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input lx_timebase_t               slot_all_timebase,
    input lx_timebase_t               slot_all_ahead,
    input offset_t      [  PORTS-1:0] slot_ctx_offset,
    input logic         [        7:0] slot_ctx_ds_cycles,
    input logic                       slot_xcfg_prelaunch,
    input slot_t                      slot_xcfg_data_slot,
    input logic                       slot_csr_wait_sync,
    input logic                       slot_csr_sync_lost,
    input logic                       slot_csr_slewing,
    input logic                       slot_csr_resync_event,
    input logic                       slot_csr_sync_loss_event,
    input logic                       sync_seen,
    input logic                       offset_update,
    input cycle_t                     prelaunch_target_now,
    input logic                       enable,
    // Only LOSS, the mode and the plane enables are checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input lx_cfg_t                    csr_all_cfg_ahead,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic         [DELAY_W-1:0] slot_all_delay,
    input lx_turn_t                   slot_all_turn_ahead,
    input lx_turn_t                   slot_all_turn
);

  // ---------------------------------------------------------------------------
  // Checker state
  // ---------------------------------------------------------------------------
  logic                armed_q;
  logic    [      1:0] prelaunch_count_q;
  logic    [      1:0] prelaunch_count;
  offset_t [PORTS-1:0] offset_previous_q;

  logic                running;
  logic                start;
  logic                last;
  cycle_t              cycle;
  slot_t               slot;
  slot_t               slot_step;
  slot_t               slot_step_q;

  assign running         = slot_all_timebase.running;
  assign start           = slot_all_timebase.start;
  assign last            = slot_all_timebase.last;
  assign cycle           = slot_all_timebase.cycle;
  assign slot            = slot_all_timebase.slot;
  assign slot_step       = slot + 1'b1;

  assign prelaunch_count = (start ? 2'd0 : prelaunch_count_q) + 2'(slot_xcfg_prelaunch);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q           <= 1'b0;
      slot_step_q       <= '0;
      prelaunch_count_q <= '0;
      offset_previous_q <= '0;
    end else begin
      armed_q           <= 1'b1;
      slot_step_q       <= slot_step;
      prelaunch_count_q <= (prelaunch_count == 2'd3) ? 2'd3 : prelaunch_count;
      if (offset_update) begin
        offset_previous_q <= slot_ctx_offset;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Boundaries and slot lengths
  // ---------------------------------------------------------------------------
  a_first_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) !armed_q |-> start && cycle == '0);

  a_start_follows_last :
  assert property (@(posedge clk) disable iff (!rst_n) armed_q |-> start == $past(last));

  a_start_is_cycle_zero :
  assert property (@(posedge clk) disable iff (!rst_n) start == (cycle == '0));

  a_cycle_steps :
  assert property (@(posedge clk) disable iff (!rst_n) !last |=> cycle == $past(cycle) + 1'b1);

  a_running_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      running && last |-> cycle >= cycle_t'(SLOT_CYCLES - 2) && cycle <= cycle_t'(SLOT_CYCLES));

  a_nominal_unless_slewing :
  assert property (@(posedge clk) disable iff (!rst_n)
      running && last && cycle != cycle_t'(SLOT_CYCLES - 1) |-> slot_csr_slewing);

  a_stopped_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      !running |-> cycle <= cycle_t'(SLOT_CYCLES - 1));

  a_stopped_cut_starts :
  assert property (@(posedge clk) disable iff (!rst_n)
      !running && last && cycle != cycle_t'(SLOT_CYCLES - 1) |=> running);

  a_running_holds :
  assert property (@(posedge clk) disable iff (!rst_n) running |=> running);

  a_wait_sync :
  assert property (@(posedge clk) disable iff (!rst_n) slot_csr_wait_sync == (enable && !running));

  // ---------------------------------------------------------------------------
  // Slot numbers
  // ---------------------------------------------------------------------------
  a_stopped_slot_zero :
  assert property (@(posedge clk) disable iff (!rst_n) !running |-> slot == '0);

  a_slot_steps :
  assert property (@(posedge clk) disable iff (!rst_n) running && last |=> slot == slot_step_q);

  a_slot_holds :
  assert property (@(posedge clk) disable iff (!rst_n) !last |=> slot == $past(slot));

  a_first_running_slot :
  assert property (@(posedge clk) disable iff (!rst_n) !running && last |=> slot == '0);

  // ---------------------------------------------------------------------------
  // Ahead view
  // ---------------------------------------------------------------------------
  // The first cycle after reset holds the reset state, not the ahead view
  a_ahead_running :
  assert property (@(posedge clk) disable iff (!rst_n) armed_q |-> running == $past(
      slot_all_ahead.running
  ));

  a_ahead_start :
  assert property (@(posedge clk) disable iff (!rst_n) armed_q |-> start == $past(
      slot_all_ahead.start
  ));

  a_ahead_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) armed_q |-> cycle == $past(
      slot_all_ahead.cycle
  ));

  a_ahead_slot :
  assert property (@(posedge clk) disable iff (!rst_n) armed_q |-> slot == $past(
      slot_all_ahead.slot
  ));

  a_ahead_last :
  assert property (@(posedge clk) disable iff (!rst_n) armed_q && running |-> last == $past(
      slot_all_ahead.last
  ));

  // ---------------------------------------------------------------------------
  // Configuration prelaunch
  // ---------------------------------------------------------------------------
  a_prelaunch_decode :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_xcfg_prelaunch == (running && cycle == prelaunch_target_now));

  a_prelaunch_running :
  assert property (@(posedge clk) disable iff (!rst_n) slot_xcfg_prelaunch |-> running);

  a_prelaunch_once :
  assert property (@(posedge clk) disable iff (!rst_n) running && last |-> prelaunch_count == 2'd1);

  a_prelaunch_data_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_xcfg_prelaunch |-> slot_xcfg_data_slot == slot_step);

  // ---------------------------------------------------------------------------
  // Launch offsets and data slot distance
  // ---------------------------------------------------------------------------
  for (genvar port = 0; port < PORTS; port++) begin : g_offset
    a_offset_limit :
    assert property (@(posedge clk) disable iff (!rst_n)
        offset_update |-> slot_ctx_offset[port] <= offset_t'(OFFSET_MAX));

    a_offset_fall :
    assert property (@(posedge clk) disable iff (!rst_n)
        offset_update |->
        7'(slot_ctx_offset[port]) + 7'(OFFSET_STEP) >= 7'(offset_previous_q[port]));
  end

  a_offset_update_running :
  assert property (@(posedge clk) disable iff (!rst_n) offset_update |-> running && start);

  a_ds_cycles_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      offset_update |->
      slot_ctx_ds_cycles >= 8'(SLOT_CYCLES - 1) &&
      slot_ctx_ds_cycles <= 8'(DELAY_MAX * (SLOT_CYCLES + 1)));

  // ---------------------------------------------------------------------------
  // Turn of the matching
  // ---------------------------------------------------------------------------
  // The turn is that of the data slot m + 1 + D(m) of lx_merge, with the
  // configuration active in slot m
  logic       turn_speedup_q;
  plane_vec_t turn_planes_q;
  lx_turn_t   turn_ahead_q;
  lx_turn_t   turn_expected;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_speedup_q <= 1'b0;
      turn_planes_q  <= '0;
      turn_ahead_q   <= '0;
    end else begin
      turn_speedup_q <= csr_all_cfg_ahead.speedup;
      turn_planes_q  <= csr_all_cfg_ahead.plane_enable;
      turn_ahead_q   <= slot_all_turn_ahead;
    end
  end

  assign turn_expected = turn_of(
      slot + SLOT_W'(1) + SLOT_W'(slot_all_delay), turn_speedup_q, turn_planes_q
  );

  a_turn_registers_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) armed_q |-> slot_all_turn == turn_ahead_q);

  a_turn_holds_in_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      !last |-> slot_all_turn_ahead == slot_all_turn);

  a_turn_of_data_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      armed_q && running && start |-> slot_all_turn == turn_expected);

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------
  a_resync_sets_slewing :
  assert property (@(posedge clk) disable iff (!rst_n) slot_csr_resync_event |-> slot_csr_slewing);

  a_resync_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) slot_csr_resync_event |=> !slot_csr_resync_event);

  a_sync_loss_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_csr_sync_loss_event |=> !slot_csr_sync_loss_event);

  a_sync_loss_running :
  assert property (@(posedge clk) disable iff (!rst_n) slot_csr_sync_loss_event |-> running);

  // ---------------------------------------------------------------------------
  // Sync loss
  // ---------------------------------------------------------------------------
  // At each running boundary the slots without a pulse are compared with the
  // LOSS active in the boundary cycle, so a commit there already counts.
  logic                   pulse_q;
  logic                   ended_pulse_q;
  logic                   ended_running_q;
  logic                   seen_q;
  logic                   lost_q;
  logic [SYNC_LOSS_W-1:0] loss_q;
  logic [SYNC_LOSS_W-1:0] loss_limit;
  logic [SYNC_LOSS_W-1:0] missed_q;
  logic [SYNC_LOSS_W-1:0] missed;
  logic                   boundary;
  logic                   loss_expected;

  assign boundary      = start && ended_running_q;
  assign loss_limit    = (loss_q == '0) ? SYNC_LOSS_W'(1) : loss_q;
  assign missed        = ended_pulse_q ? '0 : (missed_q == '1) ? missed_q : missed_q + 1'b1;
  assign loss_expected = boundary && !ended_pulse_q && !lost_q && (missed >= loss_limit);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pulse_q         <= 1'b0;
      ended_pulse_q   <= 1'b0;
      ended_running_q <= 1'b0;
      seen_q          <= 1'b0;
      lost_q          <= 1'b0;
      loss_q          <= RESET_SYNC_LOSS;
      missed_q        <= '0;
    end else begin
      pulse_q         <= !last && (pulse_q || sync_seen);
      ended_running_q <= last && running;
      seen_q          <= sync_seen;
      lost_q          <= slot_csr_sync_lost;
      loss_q          <= csr_all_cfg_ahead.sync_loss;
      if (last) begin
        ended_pulse_q <= pulse_q || sync_seen;
      end
      if (boundary) begin
        missed_q <= missed;
      end
    end
  end

  a_sync_loss_at_boundary :
  assert property (@(posedge clk) disable iff (!rst_n)
      armed_q |-> slot_csr_sync_loss_event == loss_expected);

  a_sync_lost_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      armed_q |-> slot_csr_sync_lost == (!seen_q && (lost_q || loss_expected)));

endmodule

bind lx_slot lx_slot_chk u_lx_slot_chk (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .slot_all_timebase       (slot_all_timebase),
    .slot_all_ahead          (slot_all_ahead),
    .slot_ctx_offset         (slot_ctx_offset),
    .slot_ctx_ds_cycles      (slot_ctx_ds_cycles),
    .slot_xcfg_prelaunch     (slot_xcfg_prelaunch),
    .slot_xcfg_data_slot     (slot_xcfg_data_slot),
    .slot_csr_wait_sync      (slot_csr_wait_sync),
    .slot_csr_sync_lost      (slot_csr_sync_lost),
    .slot_csr_slewing        (slot_csr_slewing),
    .slot_csr_resync_event   (slot_csr_resync_event),
    .slot_csr_sync_loss_event(slot_csr_sync_loss_event),
    .sync_seen               (sync_seen),
    .offset_update           (offset_update),
    .prelaunch_target_now    (start_q ? prelaunch_cycle : prelaunch_cycle_q),
    .enable                  (cfg_q.enable),
    .csr_all_cfg_ahead       (csr_all_cfg_ahead),
    .slot_all_delay          (slot_all_delay),
    .slot_all_turn_ahead     (slot_all_turn_ahead),
    .slot_all_turn           (slot_all_turn)
);
