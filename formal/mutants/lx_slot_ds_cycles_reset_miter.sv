// =============================================================================
// lx_slot_ds_cycles_reset_miter.sv : lx_slot against its mutated copy
// =============================================================================

module lx_slot_ds_cycles_reset_miter
  import lx_pkg::*;
(
    input logic    clk,
    input logic    slot_sync_i,
    input lx_cfg_t cfg_ahead
);

  // ---------------------------------------------------------------------------
  // Reset for the first cycle only
  // ---------------------------------------------------------------------------
  // The initial value is the formal tool's first state, never a design value.
  logic reset_done_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) begin
    reset_done_q <= 1'b1;
  end

  assign rst_n = reset_done_q;

  // ---------------------------------------------------------------------------
  // Both copies
  // ---------------------------------------------------------------------------
  lx_timebase_t               gold_timebase;
  lx_timebase_t               gold_ahead;
  logic         [DELAY_W-1:0] gold_delay;
  offset_t      [  PORTS-1:0] gold_offset;
  logic         [        7:0] gold_ds_cycles;
  logic                       gold_prelaunch;
  slot_t                      gold_data_slot;
  logic         [        4:0] gold_status;
  lx_timebase_t               mutant_timebase;
  lx_timebase_t               mutant_ahead;
  logic         [DELAY_W-1:0] mutant_delay;
  offset_t      [  PORTS-1:0] mutant_offset;
  logic         [        7:0] mutant_ds_cycles;
  logic                       mutant_prelaunch;
  slot_t                      mutant_data_slot;
  logic         [        4:0] mutant_status;

  lx_slot u_gold (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .slot_sync_i             (slot_sync_i),
      .csr_all_cfg_ahead       (cfg_ahead),
      .slot_all_timebase       (gold_timebase),
      .slot_all_ahead          (gold_ahead),
      .slot_all_delay          (gold_delay),
      .slot_ctx_offset         (gold_offset),
      .slot_ctx_ds_cycles      (gold_ds_cycles),
      .slot_xcfg_prelaunch     (gold_prelaunch),
      .slot_xcfg_data_slot     (gold_data_slot),
      .slot_csr_wait_sync      (gold_status[0]),
      .slot_csr_sync_lost      (gold_status[1]),
      .slot_csr_slewing        (gold_status[2]),
      .slot_csr_resync_event   (gold_status[3]),
      .slot_csr_sync_loss_event(gold_status[4])
  );

  lx_slot_mutant u_mutant (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .slot_sync_i             (slot_sync_i),
      .csr_all_cfg_ahead       (cfg_ahead),
      .slot_all_timebase       (mutant_timebase),
      .slot_all_ahead          (mutant_ahead),
      .slot_all_delay          (mutant_delay),
      .slot_ctx_offset         (mutant_offset),
      .slot_ctx_ds_cycles      (mutant_ds_cycles),
      .slot_xcfg_prelaunch     (mutant_prelaunch),
      .slot_xcfg_data_slot     (mutant_data_slot),
      .slot_csr_wait_sync      (mutant_status[0]),
      .slot_csr_sync_lost      (mutant_status[1]),
      .slot_csr_slewing        (mutant_status[2]),
      .slot_csr_resync_event   (mutant_status[3]),
      .slot_csr_sync_loss_event(mutant_status[4])
  );

  // ---------------------------------------------------------------------------
  // Data slot distance loaded
  // ---------------------------------------------------------------------------
  // Set at the edge that ends the first running slot, where ds_cycles_q first loads
  logic loaded_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loaded_q <= 1'b0;
    end else if (gold_timebase.running && gold_timebase.last) begin
      loaded_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs and state equal
  // ---------------------------------------------------------------------------
  // lx_ctx reads the distance only in a start cycle with offset_update, which
  // follows the last cycle of a running slot. Until then it may differ.
  always_comb begin
    if (rst_n) begin
      assert (u_gold.after_running_q == u_mutant.after_running_q);
      assert (u_gold.cfg_q == u_mutant.cfg_q);
      assert (u_gold.cycle_q == u_mutant.cycle_q);
      assert (u_gold.data_slot_q == u_mutant.data_slot_q);
      assert (u_gold.delay_q == u_mutant.delay_q);
      assert (u_gold.error_magnitude_q == u_mutant.error_magnitude_q);
      assert (u_gold.error_negative_q == u_mutant.error_negative_q);
      assert (u_gold.last_natural_q == u_mutant.last_natural_q);
      assert (u_gold.loss_count_q == u_mutant.loss_count_q);
      assert (u_gold.offset_previous_q == u_mutant.offset_previous_q);
      assert (u_gold.out_count_q == u_mutant.out_count_q);
      assert (u_gold.plan_end_q == u_mutant.plan_end_q);
      assert (u_gold.plan_long_q == u_mutant.plan_long_q);
      assert (u_gold.plan_short_q == u_mutant.plan_short_q);
      assert (u_gold.prelaunch_cycle_q == u_mutant.prelaunch_cycle_q);
      assert (u_gold.prelaunch_q == u_mutant.prelaunch_q);
      assert (u_gold.pulse_in_slot_q == u_mutant.pulse_in_slot_q);
      assert (u_gold.resync_event_q == u_mutant.resync_event_q);
      assert (u_gold.running_q == u_mutant.running_q);
      assert (u_gold.slew_left_q == u_mutant.slew_left_q);
      assert (u_gold.slew_long_q == u_mutant.slew_long_q);
      assert (u_gold.slewing_q == u_mutant.slewing_q);
      assert (u_gold.slot_q == u_mutant.slot_q);
      assert (u_gold.start_q == u_mutant.start_q);
      assert (u_gold.sync_level_q == u_mutant.sync_level_q);
      assert (u_gold.sync_loss_event_q == u_mutant.sync_loss_event_q);
      assert (u_gold.sync_lost_q == u_mutant.sync_lost_q);
      assert (u_gold.u_sync.first_q == u_mutant.u_sync.first_q);
      assert (u_gold.u_sync.second_q == u_mutant.u_sync.second_q);
      assert (gold_timebase == mutant_timebase);
      assert (gold_ahead == mutant_ahead);
      assert (gold_delay == mutant_delay);
      assert (gold_offset == mutant_offset);
      assert (gold_prelaunch == mutant_prelaunch);
      assert (gold_data_slot == mutant_data_slot);
      assert (gold_status == mutant_status);
      assert (!u_gold.offset_update || loaded_q);
      if (loaded_q) begin
        assert (gold_ds_cycles == mutant_ds_cycles);
      end
    end
  end

endmodule
