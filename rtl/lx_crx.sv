// =============================================================================
// lx_crx.sv : control link receive, one lane per port
// =============================================================================

module lx_crx
  import lx_pkg::*;
(
    input  logic                                      clk,
    input  logic                                      rst_n,
    // Only the slot number is read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  lx_timebase_t                              slot_all_timebase,
    // Neither the start flag nor the slot number is used here
    input  lx_timebase_t                              slot_all_ahead,
    // Only QUIET_SLOTS is used here
    input  lx_cfg_t                                   csr_all_cfg_ahead,
    /* verilator lint_on UNUSEDSIGNAL */
    input  word_t        [      PORTS-1:0]            ctl_word_i,
    output lx_update_t   [      PORTS-1:0]            crx_all_update,
    output port_vec_t                                 crx_all_live,
    output cycle_t       [      PORTS-1:0]            crx_csr_phase,
    output port_vec_t                                 crx_csr_phase_valid,
    output logic         [LANE_EVENTS-1:0][PORTS-1:0] crx_csr_event
);

  // ---------------------------------------------------------------------------
  // Running flag and lane strobes
  // ---------------------------------------------------------------------------
  // Each group of STROBE_GROUP lanes takes its own copy of every strobe, decoded
  // from the ahead view so that it matches the timebase of the same cycle.
  logic                     running_q;
  logic [STROBE_COPIES-1:0] lane_running_q;
  logic [STROBE_COPIES-1:0] lane_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
    end else begin
      running_q <= slot_all_ahead.running;
    end
  end

  for (genvar copy = 0; copy < STROBE_COPIES; copy++) begin : g_running
    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        lane_running_q[copy] <= 1'b0;
      end else begin
        lane_running_q[copy] <= slot_all_ahead.running;
      end
    end
  end

  // The ahead view does not show a stopped slot cut short by the sync pulse.
  // Lanes pop only in a running slot, so they take last gated by running.
  lx_stage_strobe #(
      .COPIES (STROBE_COPIES),
      .CYCLE  (0),
      .AT_LAST(1'b1)
  ) u_lane_last (
      .clk           (clk),
      .rst_n         (rst_n),
      .slot_all_ahead(slot_all_ahead),
      .stage_q       (lane_last_q)
  );

  // ---------------------------------------------------------------------------
  // Timebase of the registered link word
  // ---------------------------------------------------------------------------
  cycle_t                     cycle_q;
  cycle_t                     word_cycle_q;
  logic   [STROBE_COPIES-1:0] word_running_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q      <= '0;
      word_cycle_q <= '0;
    end else begin
      cycle_q      <= slot_all_ahead.cycle;
      word_cycle_q <= cycle_q;
    end
  end

  for (genvar copy = 0; copy < STROBE_COPIES; copy++) begin : g_word_running
    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        word_running_q[copy] <= 1'b0;
      end else begin
        word_running_q[copy] <= lane_running_q[copy];
      end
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
  logic [QUIET_SLOTS_W-1:0] cfg_quiet_slots_q;
  logic [QUIET_SLOTS_W-1:0] quiet_slots_q;
  logic [QUIET_SLOTS_W-1:0] quiet_limit;
  logic                     quiet;
  logic [STROBE_COPIES-1:0] word_quiet_q;

  (* keep *)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_quiet_slots_q <= CFG_RESET.quiet_slots;
    end else begin
      cfg_quiet_slots_q <= csr_all_cfg_ahead.quiet_slots;
    end
  end

  assign quiet_limit = started_q ? quiet_slots_q : cfg_quiet_slots_q;
  assign quiet = running_q && !quiet_done_q && (32'(slot_all_timebase.slot) < 32'(quiet_limit));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q     <= 1'b0;
      quiet_slots_q <= '0;
    end else if (!started_q) begin
      started_q     <= running_q;
      quiet_slots_q <= cfg_quiet_slots_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet_done_q <= 1'b0;
    end else if (running_q && !quiet) begin
      quiet_done_q <= 1'b1;
    end
  end

  for (genvar copy = 0; copy < STROBE_COPIES; copy++) begin : g_word_quiet
    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        word_quiet_q[copy] <= 1'b0;
      end else begin
        word_quiet_q[copy] <= quiet;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Lanes
  // ---------------------------------------------------------------------------
  for (genvar port = 0; port < PORTS; port++) begin : g_lane
    logic [LANE_EVENTS-1:0] lane_event;

    lx_crx_lane u_lane (
        .clk                  (clk),
        .rst_n                (rst_n),
        .timebase_running     (lane_running_q[port/STROBE_GROUP]),
        .timebase_running_last(lane_last_q[port/STROBE_GROUP]),
        .timebase_running_q   (word_running_q[port/STROBE_GROUP]),
        .timebase_cycle_q     (word_cycle_q),
        .timebase_quiet_q     (word_quiet_q[port/STROBE_GROUP]),
        .ctl_word_i           (ctl_word_i[port]),
        .lane_update_q        (crx_all_update[port]),
        .lane_live_q          (crx_all_live[port]),
        .lane_phase_q         (crx_csr_phase[port]),
        .lane_phase_valid_q   (crx_csr_phase_valid[port]),
        .lane_event_q         (lane_event)
    );

    for (genvar event_index = 0; event_index < LANE_EVENTS; event_index++) begin : g_event
      assign crx_csr_event[event_index][port] = lane_event[event_index];
    end
  end

endmodule
