// =============================================================================
// lx_crx.sv : control link receive, one lane per port
// =============================================================================

module lx_crx
  import lx_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    // Neither the start strobe nor any register but QUIET_SLOTS is used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  lx_timebase_t                        slot_all_timebase,
    input  lx_timebase_t slot_all_ahead,
    input  lx_cfg_t                             csr_all_cfg,
    input  lx_cfg_t csr_all_cfg_ahead,
    /* verilator lint_on UNUSEDSIGNAL */
    input  word_t        [PORTS-1:0]            ctl_word_i,
    output lx_update_t   [PORTS-1:0]            crx_all_update,
    output port_vec_t                           crx_all_live,
    output cycle_t       [PORTS-1:0]            crx_csr_phase,
    output port_vec_t                           crx_csr_phase_valid,
    output logic         [      4:0][PORTS-1:0] crx_csr_event
);

  // ---------------------------------------------------------------------------
  // Timebase of the registered link word
  // ---------------------------------------------------------------------------
  logic   timebase_running_q;
  cycle_t timebase_cycle_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timebase_running_q <= 1'b0;
      timebase_cycle_q   <= '0;
    end else begin
      timebase_running_q <= slot_all_timebase.running;
      timebase_cycle_q   <= slot_all_timebase.cycle;
    end
  end

  // ---------------------------------------------------------------------------
  // Quiet slots
  // ---------------------------------------------------------------------------
  // The limit follows the active register until b(0) and is frozen from then on, so a commit in
  // the quiet slots cannot move their end. The done flag keeps the lanes open once the slot number
  // wraps.
  logic                     started_q;
  logic                     quiet_done_q;
  logic                     timebase_quiet_q;
  logic [QUIET_SLOTS_W-1:0] quiet_slots_q;
  logic [QUIET_SLOTS_W-1:0] quiet_limit;
  logic                     quiet;

  assign quiet_limit = started_q ? quiet_slots_q : csr_all_cfg.quiet_slots;
  assign quiet = slot_all_timebase.running && !quiet_done_q
               && (32'(slot_all_timebase.slot) < 32'(quiet_limit));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q     <= 1'b0;
      quiet_slots_q <= '0;
    end else if (!started_q) begin
      started_q     <= slot_all_timebase.running;
      quiet_slots_q <= csr_all_cfg.quiet_slots;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet_done_q <= 1'b0;
    end else if (slot_all_timebase.running && !quiet) begin
      quiet_done_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timebase_quiet_q <= 1'b0;
    end else begin
      timebase_quiet_q <= quiet;
    end
  end

  // ---------------------------------------------------------------------------
  // Lanes
  // ---------------------------------------------------------------------------
  for (genvar port = 0; port < PORTS; port++) begin : g_lane
    logic [4:0] lane_event;

    lx_crx_lane u_lane (
        .clk               (clk),
        .rst_n             (rst_n),
        .timebase_running  (slot_all_timebase.running),
        .timebase_last     (slot_all_timebase.last),
        .timebase_running_q(timebase_running_q),
        .timebase_cycle_q  (timebase_cycle_q),
        .timebase_quiet_q  (timebase_quiet_q),
        .ctl_word_i        (ctl_word_i[port]),
        .lane_update_q     (crx_all_update[port]),
        .lane_live_q       (crx_all_live[port]),
        .lane_phase_q      (crx_csr_phase[port]),
        .lane_phase_valid_q(crx_csr_phase_valid[port]),
        .lane_event_q      (lane_event)
    );

    for (genvar event_index = 0; event_index < 5; event_index++) begin : g_event
      assign crx_csr_event[event_index][port] = lane_event[event_index];
    end
  end

endmodule
