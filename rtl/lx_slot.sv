// =============================================================================
// lx_slot.sv : slot timebase, sync capture and launch timing
// =============================================================================

module lx_slot
  import lx_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 slot_sync_i,
    // Only the timing, sync and plane fields are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  lx_cfg_t                              csr_all_cfg_ahead,
    /* verilator lint_on UNUSEDSIGNAL */
    output lx_timebase_t                         slot_all_timebase,
    output lx_timebase_t                         slot_all_ahead,
    output logic         [          DELAY_W-1:0] slot_all_delay,
    output lx_turn_t                             slot_all_turn_ahead,
    output lx_turn_t                             slot_all_turn,
    output offset_t      [            PORTS-1:0] slot_ctx_offset,
    output logic         [DATA_SLOT_DELAY_W-1:0] slot_ctx_ds_cycles,
    output logic                                 slot_xcfg_prelaunch,
    output slot_t                                slot_xcfg_data_slot,
    output logic                                 slot_csr_wait_sync,
    output logic                                 slot_csr_sync_lost,
    output logic                                 slot_csr_slewing,
    output logic                                 slot_csr_resync_event,
    output logic                                 slot_csr_sync_loss_event
);

  // ---------------------------------------------------------------------------
  // Local constants
  // ---------------------------------------------------------------------------
  localparam int unsigned PLAN_DEPTH = LENGTH_PLAN + 1;
  localparam int unsigned ERROR_W = 4;
  localparam int unsigned COUNT_W = 3;

  localparam cycle_t LENGTH_SHORT = cycle_t'(SLOT_CYCLES - 1);
  localparam cycle_t LENGTH_NOMINAL = cycle_t'(SLOT_CYCLES);
  localparam cycle_t LENGTH_LONG = cycle_t'(SLOT_CYCLES + 1);
  localparam offset_t OFFSET_FALL = OFFSET_W'(OFFSET_STEP);

  // ---------------------------------------------------------------------------
  // Configuration copy
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                        enable;
    logic [SYNC_TOLERANCE_W-1:0] sync_tolerance;
    logic [SYNC_CONFIRM_W-1:0]   sync_confirm;
    logic [DELAY_W-1:0]          cfg_delay;
    logic [LEAD_W-1:0]           cfg_lead;
    offset_t [PORTS-1:0]         launch_offset;
  } slot_cfg_t;

  // The fields that lx_slot does not read are dropped here
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic slot_cfg_t slot_fields(input lx_cfg_t cfg);
    return {
      cfg.enable,
      cfg.sync_tolerance,
      cfg.sync_confirm,
      cfg.cfg_delay,
      cfg.cfg_lead,
      cfg.launch_offset
    };
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  localparam slot_cfg_t SLOT_CFG_RESET = slot_fields(CFG_RESET);

  slot_cfg_t cfg_d;
  slot_cfg_t cfg_q;

  assign cfg_d = slot_fields(csr_all_cfg_ahead);

  // Only the fields read here are copied. The copy is kept apart from the
  // active register of lx_csr, which has the same next value.
  (* keep *)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_q <= SLOT_CFG_RESET;
    end else begin
      cfg_q <= cfg_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Sync capture
  // ---------------------------------------------------------------------------
  logic sync_level;
  logic sync_level_q;
  logic sync_seen;

  lx_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .async_data(slot_sync_i),
      .sync_data (sync_level)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_level_q <= 1'b0;
    end else begin
      sync_level_q <= sync_level;
    end
  end

  assign sync_seen = sync_level & ~sync_level_q;

  // ---------------------------------------------------------------------------
  // Cycle counter and boundaries
  // ---------------------------------------------------------------------------
  logic                    running_q;
  logic                    after_running_q;
  logic                    start_q;
  logic                    last_natural_q;
  logic                    last_natural_next;
  cycle_t                  cycle_q;
  cycle_t                  cycle_next;
  cycle_t                  length_current;
  slot_t                   slot_q;
  slot_t                   data_slot_q;
  logic                    align;
  logic                    last;
  logic                    plan_step;
  logic                    running_next;
  slot_t                   slot_next;

  logic   [PLAN_DEPTH-1:0] plan_long_q;
  logic   [PLAN_DEPTH-1:0] plan_short_q;
  logic   [PLAN_DEPTH-1:0] plan_end_q;

  // The first pulse after ENABLE cuts the stopped slot short, so the next
  // cycle is b(0). This makes last depend on the edge detector.
  assign align = cfg_q.enable & ~running_q & sync_seen;
  assign last = last_natural_q | align;
  assign plan_step = start_q & running_q;

  always_comb begin
    length_current = LENGTH_NOMINAL;
    if (plan_long_q[0]) begin
      length_current = LENGTH_LONG;
    end
    if (plan_short_q[0]) begin
      length_current = LENGTH_SHORT;
    end
  end

  always_comb begin
    cycle_next        = cycle_q + 1'b1;
    last_natural_next = 1'b0;
    if (last) begin
      cycle_next = '0;
    end else begin
      last_natural_next = (cycle_q == length_current - cycle_t'(2));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q         <= '0;
      start_q         <= 1'b1;
      last_natural_q  <= 1'b0;
      after_running_q <= 1'b0;
    end else begin
      cycle_q         <= cycle_next;
      start_q         <= last;
      last_natural_q  <= last_natural_next;
      after_running_q <= running_q;
    end
  end

  // Slot numbers
  always_comb begin
    running_next = running_q;
    slot_next    = slot_q;
    if (last) begin
      running_next = running_q | align;
      slot_next    = running_q ? slot_q + 1'b1 : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q   <= 1'b0;
      slot_q      <= '0;
      data_slot_q <= slot_t'(1);
    end else if (last) begin
      running_q <= running_next;
      slot_q    <= slot_next;
      if (running_q) begin
        data_slot_q <= data_slot_q + 1'b1;
      end else begin
        data_slot_q <= slot_t'(1);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Phase error of a pulse seen in the current cycle
  // ---------------------------------------------------------------------------
  logic   [ERROR_W-1:0] error_magnitude_q;
  logic   [ERROR_W-1:0] error_magnitude_next;
  logic                 error_negative_q;
  logic                 error_negative_next;
  cycle_t               phase_next;
  logic   [  CYCLE_W:0] phase_double;

  // Prepared one cycle ahead, so the pulse cycle only compares
  always_comb begin
    phase_next           = cycle_q + cycle_t'(2);
    phase_double         = {phase_next, 1'b0};
    error_magnitude_next = ERROR_W'(1);
    error_negative_next  = 1'b0;
    if (!last) begin
      if (last_natural_next) begin
        error_magnitude_next = '0;
      end else if (phase_double < {1'b0, length_current}) begin
        error_magnitude_next = ERROR_W'(phase_next);
      end else begin
        error_magnitude_next = ERROR_W'(length_current - phase_next);
        error_negative_next  = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_magnitude_q <= ERROR_W'(1);
      error_negative_q  <= 1'b0;
    end else begin
      error_magnitude_q <= error_magnitude_next;
      error_negative_q  <= error_negative_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Tolerance and confirmation
  // ---------------------------------------------------------------------------
  logic                      measure;
  logic                      in_tolerance;
  logic                      slew_confirm;
  logic [SYNC_CONFIRM_W-1:0] out_count_q;
  logic [SYNC_CONFIRM_W-1:0] out_count_next;

  assign measure = sync_seen & running_q & ~slot_csr_slewing;
  assign in_tolerance = (error_magnitude_q <= ERROR_W'(cfg_q.sync_tolerance));
  assign out_count_next = out_count_q + 1'b1;
  assign slew_confirm = measure & ~in_tolerance & (out_count_next >= cfg_q.sync_confirm);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_count_q <= '0;
    end else if (measure) begin
      out_count_q <= (in_tolerance | slew_confirm) ? '0 : out_count_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Slew planning and length plan
  // ---------------------------------------------------------------------------
  logic [ERROR_W-1:0] slew_left_q;
  logic               slew_long_q;
  logic               slewing_q;
  logic               plan_long;
  logic               plan_short;
  logic               plan_end;

  assign plan_long  = (slew_left_q != '0) & slew_long_q;
  assign plan_short = (slew_left_q != '0) & ~slew_long_q;
  assign plan_end   = (slew_left_q == ERROR_W'(1));

  // A confirm needs SLEWING low, and SLEWING stays high until every planned
  // slot has ended, so a confirm never meets a pending slew.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slew_left_q <= '0;
      slew_long_q <= 1'b0;
    end else if (slew_confirm) begin
      slew_left_q <= error_magnitude_q;
      slew_long_q <= ~error_negative_q;
    end else if (plan_step && slew_left_q != '0) begin
      slew_left_q <= slew_left_q - 1'b1;
    end
  end

  // Entry 0 is the current slot, entry LENGTH_PLAN is written in its start cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plan_long_q  <= '0;
      plan_short_q <= '0;
      plan_end_q   <= '0;
    end else if (last) begin
      plan_long_q  <= {1'b0, plan_long_q[PLAN_DEPTH-1:1]};
      plan_short_q <= {1'b0, plan_short_q[PLAN_DEPTH-1:1]};
      plan_end_q   <= {1'b0, plan_end_q[PLAN_DEPTH-1:1]};
    end else if (plan_step) begin
      plan_long_q[LENGTH_PLAN]  <= plan_long;
      plan_short_q[LENGTH_PLAN] <= plan_short;
      plan_end_q[LENGTH_PLAN]   <= plan_end;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slewing_q <= 1'b0;
    end else if (slew_confirm) begin
      slewing_q <= 1'b1;
    end else if (last && plan_end_q[0]) begin
      slewing_q <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Sync loss
  // ---------------------------------------------------------------------------
  logic                   pulse_in_slot_q;
  logic                   pulse_in_slot;
  logic                   loss_step;
  logic [SYNC_LOSS_W-1:0] loss_count_q;
  logic [SYNC_LOSS_W-1:0] loss_count_next;
  logic                   loss_detect;
  logic                   sync_lost_q;

  // Counted in the last cycle of each running slot, so the result shows at the
  // boundary. LOSS is that of the next cycle, so a commit at the boundary applies.
  assign pulse_in_slot = pulse_in_slot_q | sync_seen;
  assign loss_step = last & running_q;

  always_comb begin
    loss_count_next = loss_count_q;
    if (pulse_in_slot) begin
      loss_count_next = '0;
    end else if (loss_count_q != '1) begin
      loss_count_next = loss_count_q + 1'b1;
    end
  end

  assign loss_detect = loss_step & ~pulse_in_slot & ~sync_lost_q
                     & (loss_count_next >= csr_all_cfg_ahead.sync_loss);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pulse_in_slot_q <= 1'b0;
    end else begin
      pulse_in_slot_q <= ~last & pulse_in_slot;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loss_count_q <= '0;
    end else if (loss_step) begin
      loss_count_q <= loss_count_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_lost_q <= 1'b0;
    end else if (sync_seen) begin
      sync_lost_q <= 1'b0;
    end else if (loss_detect) begin
      sync_lost_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------
  logic resync_event_q;
  logic sync_loss_event_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resync_event_q    <= 1'b0;
      sync_loss_event_q <= 1'b0;
    end else begin
      resync_event_q    <= slew_confirm;
      sync_loss_event_q <= loss_detect;
    end
  end

  // ---------------------------------------------------------------------------
  // Configuration delay
  // ---------------------------------------------------------------------------
  logic [DELAY_W-1:0] delay_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delay_q <= RESET_CFG_DELAY;
    end else if (start_q) begin
      delay_q <= cfg_q.cfg_delay;
    end
  end

  assign slot_all_delay = start_q ? cfg_q.cfg_delay : delay_q;

  // ---------------------------------------------------------------------------
  // Turn of the matching
  // ---------------------------------------------------------------------------
  localparam lx_turn_t TURN_RESET = turn_of(
      slot_t'(1) + slot_t'(RESET_CFG_DELAY), 1'b0, CFG_RESET.plane_enable
  );

  slot_t    turn_data_slot;
  lx_turn_t turn_next;
  lx_turn_t turn_q;

  // Data slot m + 1 + D(m) of the matching that the next boundary opens, with
  // the configuration that the same boundary loads into cfg_q
  assign turn_data_slot = slot_next + SLOT_W'(1) + SLOT_W'(csr_all_cfg_ahead.cfg_delay);
  assign turn_next = turn_of(
      turn_data_slot, csr_all_cfg_ahead.speedup, csr_all_cfg_ahead.plane_enable
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_q <= TURN_RESET;
    end else if (last) begin
      turn_q <= turn_next;
    end
  end

  assign slot_all_turn_ahead = last ? turn_next : turn_q;
  assign slot_all_turn       = turn_q;

  // ---------------------------------------------------------------------------
  // Cycles to the data slot of the ending matching
  // ---------------------------------------------------------------------------
  logic [      LENGTH_PLAN-1:1] delay_window;
  logic [          COUNT_W-1:0] long_count;
  logic [          COUNT_W-1:0] short_count;
  logic [DATA_SLOT_DELAY_W-1:0] ds_cycles_next;
  logic [DATA_SLOT_DELAY_W-1:0] ds_cycles_q;

  // Entries 1 to D(m) hold slots m + 1 to m + D(m) in the last cycle of slot m
  always_comb begin
    long_count  = '0;
    short_count = '0;
    for (int unsigned entry = 1; entry < LENGTH_PLAN; entry++) begin
      delay_window[entry] = (DELAY_W'(entry) <= delay_q);
      long_count          = long_count + COUNT_W'(delay_window[entry] & plan_long_q[entry]);
      short_count         = short_count + COUNT_W'(delay_window[entry] & plan_short_q[entry]);
    end
    ds_cycles_next = DATA_SLOT_DELAY_W'(delay_q) * DATA_SLOT_DELAY_W'(SLOT_CYCLES) + DATA_SLOT_DELAY_W'(long_count) - DATA_SLOT_DELAY_W'(short_count);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ds_cycles_q <= '0;
    end else if (last && running_q) begin
      ds_cycles_q <= ds_cycles_next;
    end
  end

  assign slot_ctx_ds_cycles = ds_cycles_q;

  // ---------------------------------------------------------------------------
  // Active launch offsets
  // ---------------------------------------------------------------------------
  offset_t [PORTS-1:0] offset_previous_q;
  offset_t [PORTS-1:0] offset_floor;
  logic                offset_update;

  // Every start except b(0) carries k(p, m) for the matching that just ended
  assign offset_update = start_q & after_running_q;

  always_comb begin
    for (int unsigned port = 0; port < PORTS; port++) begin
      offset_floor[port] = (offset_previous_q[port] > OFFSET_FALL) ?
          offset_previous_q[port] - OFFSET_FALL : '0;
      slot_ctx_offset[port] = (cfg_q.launch_offset[port] > offset_floor[port]) ?
          cfg_q.launch_offset[port] : offset_floor[port];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offset_previous_q <= '0;
    end else if (offset_update) begin
      offset_previous_q <= slot_ctx_offset;
    end
  end

  // ---------------------------------------------------------------------------
  // Configuration prelaunch
  // ---------------------------------------------------------------------------
  cycle_t length_following;
  cycle_t prelaunch_cycle;
  cycle_t prelaunch_target;
  cycle_t prelaunch_cycle_q;
  logic   prelaunch_q;

  assign prelaunch_cycle = length_current - cycle_t'(1) - cycle_t'(cfg_q.cfg_lead);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prelaunch_cycle_q <= '0;
    end else if (start_q) begin
      prelaunch_cycle_q <= prelaunch_cycle;
    end
  end

  // Length of the slot that the next boundary opens
  always_comb begin
    length_following = LENGTH_NOMINAL;
    if (plan_long_q[1]) begin
      length_following = LENGTH_LONG;
    end
    if (plan_short_q[1]) begin
      length_following = LENGTH_SHORT;
    end
  end

  // Decoded one cycle ahead. With the largest lead in a short slot the
  // prelaunch is the start cycle, so the target at a boundary comes from the
  // following slot's length and lead.
  always_comb begin
    if (last) begin
      prelaunch_target = length_following - cycle_t'(1) - cycle_t'(csr_all_cfg_ahead.cfg_lead);
    end else if (start_q) begin
      prelaunch_target = prelaunch_cycle;
    end else begin
      prelaunch_target = prelaunch_cycle_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prelaunch_q <= 1'b0;
    end else begin
      prelaunch_q <= running_next & (cycle_next == prelaunch_target);
    end
  end

  assign slot_xcfg_prelaunch = prelaunch_q;
  assign slot_xcfg_data_slot = data_slot_q;

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign slot_all_timebase.running = running_q;
  assign slot_all_timebase.start = start_q;
  assign slot_all_timebase.last = last;
  assign slot_all_timebase.cycle = cycle_q;
  assign slot_all_timebase.slot = slot_q;

  assign slot_all_ahead.running = running_next;
  assign slot_all_ahead.start = last;
  assign slot_all_ahead.last = last_natural_next;
  assign slot_all_ahead.cycle = cycle_next;
  assign slot_all_ahead.slot = slot_next;

  assign slot_csr_wait_sync = cfg_q.enable && !running_q;
  assign slot_csr_sync_lost = sync_lost_q;
  assign slot_csr_slewing = slewing_q;
  assign slot_csr_resync_event = resync_event_q;
  assign slot_csr_sync_loss_event = sync_loss_event_q;

endmodule
