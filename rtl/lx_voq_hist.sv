// =============================================================================
// lx_voq_hist.sv : unicast grant history and refresh correction
// =============================================================================

module lx_voq_hist
  import lx_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    // Only the slot number of the timebase is read.
    /* verilator lint_off UNUSEDSIGNAL */
    input  lx_timebase_t                   slot_all_timebase,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                           capture_enable,
    input  logic                           match_enable,
    input  logic                           count_enable,
    input  logic                           value_enable,
    input  logic         [  MATCHINGS-1:0] grant_valid,
    input  port_t        [  MATCHINGS-1:0] grant_port,
    input  class_t       [  MATCHINGS-1:0] grant_class,
    input  logic                           refresh_valid,
    input  port_t                          refresh_port,
    input  class_t                         refresh_class,
    input  logic         [VOQ_COUNT_W-1:0] refresh_count,
    input  tag_t                           refresh_ack_tag,
    output logic                           refresh_accept,
    output logic         [VOQ_COUNT_W-1:0] refresh_value_q,
    output logic                           refresh_clamp_q,
    output logic                           refresh_drop_q
);

  // ---------------------------------------------------------------------------
  // Constants and types
  // ---------------------------------------------------------------------------
  localparam int unsigned DISTANCE_W = $clog2(HISTORY_SLOTS + 1);
  localparam int unsigned GRANTS_W = $clog2(HISTORY_SLOTS * MATCHINGS + 1);
  localparam int unsigned DIFFERENCE_W = VOQ_COUNT_W + 1;

  typedef struct packed {
    logic   valid;
    port_t  port;
    class_t cls;
  } history_entry_t;

  // ---------------------------------------------------------------------------
  // Ack tag distance
  // ---------------------------------------------------------------------------
  // The distance counts back from M(m - 1), so the tag of the current slot is
  // reduced by one before the ack tag is taken off.
  tag_t distance;

  assign distance       = slot_all_timebase.slot[TAG_W-1:0] - tag_t'(1) - refresh_ack_tag;
  assign refresh_accept = refresh_valid && (distance <= tag_t'(HISTORY_SLOTS));

  // ---------------------------------------------------------------------------
  // c0 capture
  // ---------------------------------------------------------------------------
  history_entry_t [HISTORY_SLOTS-1:0][MATCHINGS-1:0] history_q;
  history_entry_t [    MATCHINGS-1:0]                grant_entry;
  port_t                                             port_q;
  class_t                                            class_q;
  logic           [  VOQ_COUNT_W-1:0]                count_q;
  logic           [   DISTANCE_W-1:0]                distance_q;

  always_comb begin
    for (int grant = 0; grant < MATCHINGS; grant++) begin
      grant_entry[grant] = {grant_valid[grant], grant_port[grant], grant_class[grant]};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history_q <= '0;
    end else if (capture_enable) begin
      history_q <= {history_q[HISTORY_SLOTS-2:0], grant_entry};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_q     <= '0;
      class_q    <= '0;
      count_q    <= '0;
      distance_q <= '0;
    end else if (capture_enable) begin
      port_q     <= refresh_port;
      class_q    <= refresh_class;
      count_q    <= refresh_count;
      distance_q <= DISTANCE_W'(distance);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refresh_drop_q <= 1'b0;
    end else begin
      refresh_drop_q <= capture_enable && refresh_valid && !refresh_accept;
    end
  end

  // ---------------------------------------------------------------------------
  // c1 compare
  // ---------------------------------------------------------------------------
  logic [HISTORY_SLOTS-1:0][MATCHINGS-1:0] match_d;
  logic [HISTORY_SLOTS-1:0][MATCHINGS-1:0] match_q;

  always_comb begin
    for (int entry = 0; entry < HISTORY_SLOTS; entry++) begin
      for (int grant = 0; grant < MATCHINGS; grant++) begin
        match_d[entry][grant] = history_q[entry][grant].valid
                             && (history_q[entry][grant].port == port_q)
                             && (history_q[entry][grant].cls == class_q)
                             && (DISTANCE_W'(entry) < distance_q);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      match_q <= '0;
    end else if (match_enable) begin
      match_q <= match_d;
    end
  end

  // ---------------------------------------------------------------------------
  // c2 count
  // ---------------------------------------------------------------------------
  logic [GRANTS_W-1:0] grants_d;
  logic [GRANTS_W-1:0] grants_q;

  always_comb begin
    grants_d = '0;
    for (int entry = 0; entry < HISTORY_SLOTS; entry++) begin
      for (int grant = 0; grant < MATCHINGS; grant++) begin
        grants_d = grants_d + GRANTS_W'(match_q[entry][grant]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grants_q <= '0;
    end else if (count_enable) begin
      grants_q <= grants_d;
    end
  end

  // ---------------------------------------------------------------------------
  // c3 corrected value
  // ---------------------------------------------------------------------------
  logic [DIFFERENCE_W-1:0] difference;

  assign difference = {1'b0, count_q} - DIFFERENCE_W'(grants_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refresh_value_q <= '0;
      refresh_clamp_q <= 1'b0;
    end else if (value_enable) begin
      refresh_value_q <= difference[DIFFERENCE_W-1] ? '0 : difference[VOQ_COUNT_W-1:0];
      refresh_clamp_q <= difference[DIFFERENCE_W-1];
    end
  end

endmodule
