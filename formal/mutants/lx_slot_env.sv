// =============================================================================
// lx_slot_env.sv : lx_slot from reset for equivalence proofs
// =============================================================================

module lx_slot_env
  import lx_pkg::*;
(
    input  logic                       clk,
    input  logic                       slot_sync_i,
    input  lx_cfg_t                    cfg_ahead,
    output lx_timebase_t               timebase,
    output lx_timebase_t               ahead,
    output logic         [DELAY_W-1:0] delay,
    output offset_t      [  PORTS-1:0] offset,
    output logic         [        7:0] ds_cycles_loaded,
    output logic                       prelaunch,
    output slot_t                      data_slot,
    output logic         [        4:0] status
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
  // Unit
  // ---------------------------------------------------------------------------
  logic [7:0] ds_cycles;

  lx_slot u_unit (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .slot_sync_i             (slot_sync_i),
      .csr_all_cfg_ahead       (cfg_ahead),
      .slot_all_timebase       (timebase),
      .slot_all_ahead          (ahead),
      .slot_all_delay          (delay),
      .slot_ctx_offset         (offset),
      .slot_ctx_ds_cycles      (ds_cycles),
      .slot_xcfg_prelaunch     (prelaunch),
      .slot_xcfg_data_slot     (data_slot),
      .slot_csr_wait_sync      (status[0]),
      .slot_csr_sync_lost      (status[1]),
      .slot_csr_slewing        (status[2]),
      .slot_csr_resync_event   (status[3]),
      .slot_csr_sync_loss_event(status[4])
  );

  // ---------------------------------------------------------------------------
  // Data slot distance as lx_ctx reads it
  // ---------------------------------------------------------------------------
  // The distance first loads at the edge that ends the first running slot, and
  // lx_ctx reads it only after that edge. It shows 0 until then.
  logic loaded_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loaded_q <= 1'b0;
    end else if (timebase.running && timebase.last) begin
      loaded_q <= 1'b1;
    end
  end

  assign ds_cycles_loaded = loaded_q ? ds_cycles : '0;

endmodule
