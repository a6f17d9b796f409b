// =============================================================================
// lx_csr_plane.sv : plane and lane enables, plane grant counters
// =============================================================================

module lx_csr_plane
  import lx_pkg::*;
(
    input  logic                                         clk,
    input  logic                                         rst_n,
    // Only running and cycle are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  lx_timebase_t                                 slot_all_timebase,
    input  logic           [  APB_ADDR_W-1:0]            apb_paddr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  word_t                                        apb_pwdata_i,
    input  logic           [APB_STROBE_W-1:0]            apb_pstrb_i,
    input  logic                                         write_done,
    input  logic                                         speedup,
    // Only valid, owns_slot and turn are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  lx_match_info_t                               merge_all_info,
    input  lx_out_grant_t  [    SUBSLOTS-1:0][PORTS-1:0] merge_all_out_grant,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                         plane_staged,
    output logic                                         plane_mapped,
    output word_t                                        plane_read_value,
    output plane_vec_t                                   stage_plane_enable,
    output lane_enable_t                                 stage_tx_lane,
    output lane_enable_t                                 stage_rx_lane,
    output port_vec_t      [      PLANES-1:0]            plane_event
);

  // ---------------------------------------------------------------------------
  // Local constants
  // ---------------------------------------------------------------------------
  // The lane and counter blocks are laid out for four planes in every build
  localparam int unsigned BYTE_OFFSET_W = $clog2(APB_STROBE_W);
  localparam int unsigned WORD_INDEX_W = APB_ADDR_W - BYTE_OFFSET_W;
  localparam int unsigned PLANE_INDEX_W = 2;
  localparam int unsigned GRANTS_BLOCK_LSB = BYTE_OFFSET_W + PLANE_INDEX_W;
  localparam int unsigned LANE_BLOCK_LSB = BYTE_OFFSET_W + 1 + PLANE_INDEX_W;
  localparam int unsigned ENABLE_W = 2 * WORD_W;
  localparam int unsigned PLANE_ENABLE_LSB = 0;

  // ---------------------------------------------------------------------------
  // Address decode
  // ---------------------------------------------------------------------------
  logic [ WORD_INDEX_W-1:0] word_index;
  logic [PLANE_INDEX_W-1:0] grants_index;
  logic [PLANE_INDEX_W-1:0] lane_index;
  logic                     lane_upper;
  logic                     is_plane_enable;
  logic                     is_grants;
  logic                     is_tx_lane;
  logic                     is_rx_lane;

  assign word_index = apb_paddr_i[APB_ADDR_W-1:BYTE_OFFSET_W];
  assign grants_index = apb_paddr_i[BYTE_OFFSET_W+:PLANE_INDEX_W];
  assign lane_index = apb_paddr_i[BYTE_OFFSET_W+1+:PLANE_INDEX_W];
  assign lane_upper = apb_paddr_i[BYTE_OFFSET_W];

  assign is_plane_enable = (word_index == REG_PLANE_ENABLE[APB_ADDR_W-1:BYTE_OFFSET_W]);
  assign is_grants       = (apb_paddr_i[APB_ADDR_W-1:GRANTS_BLOCK_LSB]
                            == REG_PLANE_GRANTS[APB_ADDR_W-1:GRANTS_BLOCK_LSB])
                         && (int'(grants_index) < PLANES);
  assign is_tx_lane      = (apb_paddr_i[APB_ADDR_W-1:LANE_BLOCK_LSB]
                            == REG_TX_LANE_BASE[APB_ADDR_W-1:LANE_BLOCK_LSB])
                         && (int'(lane_index) < PLANES);
  assign is_rx_lane      = (apb_paddr_i[APB_ADDR_W-1:LANE_BLOCK_LSB]
                            == REG_RX_LANE_BASE[APB_ADDR_W-1:LANE_BLOCK_LSB])
                         && (int'(lane_index) < PLANES);

  assign plane_staged = is_plane_enable || is_tx_lane || is_rx_lane;
  assign plane_mapped = plane_staged || is_grants;

  // ---------------------------------------------------------------------------
  // Staged enables
  // ---------------------------------------------------------------------------
  word_t strobe_mask;

  always_comb begin
    for (int lane = 0; lane < APB_STROBE_W; lane++) begin
      strobe_mask[lane*BYTE_W+:BYTE_W] = {BYTE_W{apb_pstrb_i[lane]}};
    end
  end

  // One word of a lane enable, ports at PORTS and above dropped
  function automatic port_vec_t lane_write(input port_vec_t lanes, input logic upper);
    logic [ENABLE_W-1:0] wide;
    wide = ENABLE_W'(lanes);
    if (upper) begin
      wide[ENABLE_W-1:WORD_W] = (wide[ENABLE_W-1:WORD_W] & ~strobe_mask)
                              | (apb_pwdata_i & strobe_mask);
    end else begin
      wide[WORD_W-1:0] = (wide[WORD_W-1:0] & ~strobe_mask) | (apb_pwdata_i & strobe_mask);
    end
    return wide[PORTS-1:0];
  endfunction

  function automatic word_t lane_word(input port_vec_t lanes, input logic upper);
    logic [ENABLE_W-1:0] wide;
    wide = ENABLE_W'(lanes);
    return upper ? wide[ENABLE_W-1:WORD_W] : wide[WORD_W-1:0];
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_plane_enable <= '1;
    end else if (write_done && is_plane_enable && apb_pstrb_i[PLANE_ENABLE_LSB/BYTE_W]) begin
      stage_plane_enable <= apb_pwdata_i[PLANE_ENABLE_LSB+:PLANES];
    end
  end

  for (genvar plane = 0; plane < PLANES; plane++) begin : g_lane
    logic lane_selected;

    assign lane_selected = write_done && (int'(lane_index) == plane);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stage_tx_lane[plane] <= '1;
        stage_rx_lane[plane] <= '1;
      end else if (lane_selected) begin
        if (is_tx_lane) begin
          stage_tx_lane[plane] <= lane_write(stage_tx_lane[plane], lane_upper);
        end
        if (is_rx_lane) begin
          stage_rx_lane[plane] <= lane_write(stage_rx_lane[plane], lane_upper);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Grants per plane
  // ---------------------------------------------------------------------------
  // merge_all_info and merge_all_out_grant load at the end of cycle
  // MERGE_CYCLE, so each matching is counted once, in the cycle after.
  logic matching_new_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      matching_new_q <= 1'b0;
    end else begin
      matching_new_q <= slot_all_timebase.running
                     && (slot_all_timebase.cycle == cycle_t'(MERGE_CYCLE));
    end
  end

  // The two matchings of a turn are on different planes, so each plane
  // takes the grants of one matching at most.
  logic counted;

  assign counted = matching_new_q && merge_all_info.valid && merge_all_info.owns_slot;

  always_comb begin
    plane_event = '0;
    for (int matching = 0; matching < SUBSLOTS; matching++) begin
      for (int plane = 0; plane < PLANES; plane++) begin
        if (counted && merge_all_info.turn.working[matching] && (matching == 0 || speedup)
            && (merge_all_info.turn.plane[matching] == plane_t'(plane))) begin
          for (int output_port = 0; output_port < PORTS; output_port++) begin
            plane_event[plane][output_port] = plane_event[plane][output_port]
                || merge_all_out_grant[matching][output_port].valid;
          end
        end
      end
    end
  end

  word_t [PLANES-1:0] grants_value;
  // The counters raise no interrupt
  /* verilator lint_off UNUSEDSIGNAL */
  logic  [PLANES-1:0] grants_seen;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar plane = 0; plane < PLANES; plane++) begin : g_grants
    logic grants_clear;

    assign grants_clear = write_done && is_grants && (int'(grants_index) == plane)
                        && (apb_pstrb_i != '0);

    lx_csr_counter #(
        .EVENT_W(PORTS)
    ) u_counter (
        .clk      (clk),
        .rst_n    (rst_n),
        .event_vec(plane_event[plane]),
        .clear    (grants_clear),
        .count    (grants_value[plane]),
        .seen     (grants_seen[plane])
    );
  end

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------
  always_comb begin
    plane_read_value = '0;
    if (is_plane_enable) begin
      plane_read_value = WORD_W'(stage_plane_enable) << PLANE_ENABLE_LSB;
    end
    for (int plane = 0; plane < PLANES; plane++) begin
      if (int'(lane_index) == plane) begin
        if (is_tx_lane) begin
          plane_read_value = lane_word(stage_tx_lane[plane], lane_upper);
        end
        if (is_rx_lane) begin
          plane_read_value = lane_word(stage_rx_lane[plane], lane_upper);
        end
      end
      if (is_grants && (int'(grants_index) == plane)) begin
        plane_read_value = grants_value[plane];
      end
    end
  end

endmodule
