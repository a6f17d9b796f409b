// =============================================================================
// lx_voq.sv : VOQ counters, request flags and refresh
// =============================================================================

module lx_voq
  import lx_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  lx_timebase_t                          slot_all_timebase,
    input  lx_timebase_t                          slot_all_ahead,
    input  lx_update_t     [PORTS-1:0]            crx_all_update,
    // Only the valid flag of the matching is read.
    /* verilator lint_off UNUSEDSIGNAL */
    input  lx_match_info_t                        merge_all_info,
    /* verilator lint_on UNUSEDSIGNAL */
    input  lx_in_grant_t   [PORTS-1:0]            merge_all_in_grant,
    output voq_row_t       [PORTS-1:0]            voq_ucm_request,
    output voq_row_t       [PORTS-1:0]            voq_ucm_request_second,
    output logic                                  voq_csr_init_busy,
    output logic           [      1:0][PORTS-1:0] voq_csr_event
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam int unsigned BANKS = (PORTS + 1) / 2;
  localparam int unsigned CLEAR_W = PORT_W + 1;
  localparam int unsigned CLEAR_LAST = 2 * PORTS - 1;
  localparam int unsigned EVENT_REFRESH_DROP = 0;
  localparam int unsigned EVENT_VOQ_CLAMP = 1;

  // ---------------------------------------------------------------------------
  // RAM clear after reset
  // ---------------------------------------------------------------------------
  logic               init_busy_q;
  logic [CLEAR_W-1:0] clear_address_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_busy_q     <= 1'b1;
      clear_address_q <= '0;
    end else if (init_busy_q) begin
      init_busy_q     <= (clear_address_q != CLEAR_W'(CLEAR_LAST));
      clear_address_q <= clear_address_q + CLEAR_W'(1);
    end
  end

  assign voq_csr_init_busy = init_busy_q;

  // ---------------------------------------------------------------------------
  // History stage strobes
  // ---------------------------------------------------------------------------
  // The capture strobe loads about 170 flops per input (310 where a slot keeps
  // two grants), so each group of STROBE_GROUP inputs has its own copy. The
  // later stages load few enough flops for one copy each.
  logic [STROBE_COPIES-1:0] history_capture_q;
  logic                     history_match_q;
  logic                     history_count_q;
  logic                     history_value_q;

  lx_stage_strobe #(
      .COPIES(STROBE_COPIES),
      .CYCLE (0)
  ) u_history_capture (
      .clk           (clk),
      .rst_n         (rst_n),
      .slot_all_ahead(slot_all_ahead),
      .stage_q       (history_capture_q)
  );

  lx_stage_strobe #(
      .COPIES(1),
      .CYCLE (1)
  ) u_history_match (
      .clk           (clk),
      .rst_n         (rst_n),
      .slot_all_ahead(slot_all_ahead),
      .stage_q       (history_match_q)
  );

  lx_stage_strobe #(
      .COPIES(1),
      .CYCLE (2)
  ) u_history_count (
      .clk           (clk),
      .rst_n         (rst_n),
      .slot_all_ahead(slot_all_ahead),
      .stage_q       (history_count_q)
  );

  lx_stage_strobe #(
      .COPIES(1),
      .CYCLE (3)
  ) u_history_value (
      .clk           (clk),
      .rst_n         (rst_n),
      .slot_all_ahead(slot_all_ahead),
      .stage_q       (history_value_q)
  );

  // ---------------------------------------------------------------------------
  // Grant and refresh history per input
  // ---------------------------------------------------------------------------
  logic         [PORTS-1:0]                  grant_valid;
  lx_uc_match_t [PORTS-1:0][  MATCHINGS-1:0] grant_match;
  logic         [PORTS-1:0]                  refresh_accept;
  logic         [PORTS-1:0][VOQ_COUNT_W-1:0] refresh_value;
  logic         [PORTS-1:0]                  refresh_clamp;
  port_vec_t                                 refresh_drop;
  port_vec_t                                 clamp_event;
  logic         [PORTS-1:0][  MATCHINGS-1:0] history_grant_valid;
  port_t        [PORTS-1:0][  MATCHINGS-1:0] history_grant_port;
  class_t       [PORTS-1:0][  MATCHINGS-1:0] history_grant_class;
  port_vec_t                                 history_refresh_valid;

  for (genvar input_port = 0; input_port < PORTS; input_port++) begin : g_input
    assign grant_valid[input_port] = merge_all_info.valid;
    assign grant_match[input_port] = merge_all_in_grant[input_port].uc[MATCHINGS-1:0];

    for (genvar grant = 0; grant < MATCHINGS; grant++) begin : g_grant
      assign history_grant_valid[input_port][grant] = merge_all_info.valid
          && merge_all_in_grant[input_port].uc[grant].valid;
      assign history_grant_port[input_port][grant] = merge_all_in_grant[input_port].uc[grant].port;
      assign history_grant_class[input_port][grant] = merge_all_in_grant[input_port].uc[grant].cls;
    end

    assign history_refresh_valid[input_port] = crx_all_update[input_port].valid
        && crx_all_update[input_port].refresh.valid;

    lx_voq_hist u_hist (
        .clk              (clk),
        .rst_n            (rst_n),
        .slot_all_timebase(slot_all_timebase),
        .capture_enable   (history_capture_q[input_port/STROBE_GROUP]),
        .match_enable     (history_match_q),
        .count_enable     (history_count_q),
        .value_enable     (history_value_q),
        .grant_valid      (history_grant_valid[input_port]),
        .grant_port       (history_grant_port[input_port]),
        .grant_class      (history_grant_class[input_port]),
        .refresh_valid    (history_refresh_valid[input_port]),
        .refresh_port     (crx_all_update[input_port].refresh.port),
        .refresh_class    (crx_all_update[input_port].refresh.cls),
        .refresh_count    (crx_all_update[input_port].refresh.count),
        .refresh_ack_tag  (crx_all_update[input_port].ack_tag),
        .refresh_accept   (refresh_accept[input_port]),
        .refresh_value_q  (refresh_value[input_port]),
        .refresh_clamp_q  (refresh_clamp[input_port]),
        .refresh_drop_q   (refresh_drop[input_port])
    );
  end

  // ---------------------------------------------------------------------------
  // Counter banks
  // ---------------------------------------------------------------------------
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    localparam int unsigned FIRST = 2 * bank;
    localparam int unsigned MEMBERS = (FIRST + 1 < PORTS) ? 2 : 1;

    lx_voq_bank #(
        .MEMBERS(MEMBERS)
    ) u_bank (
        .clk                    (clk),
        .rst_n                  (rst_n),
        .slot_all_ahead         (slot_all_ahead),
        .clear_enable           (init_busy_q),
        .clear_address          (clear_address_q),
        .grant_valid            (grant_valid[FIRST+:MEMBERS]),
        .grant_match            (grant_match[FIRST+:MEMBERS]),
        .member_update          (crx_all_update[FIRST+:MEMBERS]),
        .refresh_accept         (refresh_accept[FIRST+:MEMBERS]),
        .refresh_clamp          (refresh_clamp[FIRST+:MEMBERS]),
        .refresh_value          (refresh_value[FIRST+:MEMBERS]),
        .member_request_q       (voq_ucm_request[FIRST+:MEMBERS]),
        .member_request_second_q(voq_ucm_request_second[FIRST+:MEMBERS]),
        .member_clamp_q         (clamp_event[FIRST+:MEMBERS])
    );
  end

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------
  assign voq_csr_event[EVENT_REFRESH_DROP] = refresh_drop;
  assign voq_csr_event[EVENT_VOQ_CLAMP]    = clamp_event;

endmodule
