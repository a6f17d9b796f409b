// =============================================================================
// lx_ctx_chk.sv : grant message builder assertions
// =============================================================================

module lx_ctx_chk
  import lx_pkg::*;
#(
    parameter int unsigned ENTRY_W = 2
) (
    input logic                               clk,
    input logic                               rst_n,
    input lx_timebase_t                       slot_all_ahead,
    input offset_t        [        PORTS-1:0] slot_ctx_offset,
    // Only valid and the plane of matching 0 are checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input lx_match_info_t                     merge_all_info,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                               start_q,
    input logic           [STROBE_COPIES-1:0] group_start_q,
    input logic                               build,
    input logic           [STROBE_COPIES-1:0] group_build,
    input logic           [      ENTRY_W-1:0] build_entry_q,
    input plane_t         [ GRANT_BUFFER-1:0] ring_plane_q,
    input word_t          [        PORTS-1:0] gnt_word_o,
    input port_vec_t                          ctx_csr_event
);

  // ---------------------------------------------------------------------------
  // Timebase seen by the unit
  // ---------------------------------------------------------------------------
  // Only running and start are needed
  /* verilator lint_off UNUSEDSIGNAL */
  lx_timebase_t timebase_q;
  logic         armed_q;
  /* verilator lint_on UNUSEDSIGNAL */

  lx_chk_timebase u_timebase (
      .clk           (clk),
      .rst_n         (rst_n),
      .slot_all_ahead(slot_all_ahead),
      .timebase_q    (timebase_q),
      .armed_q       (armed_q)
  );

  // ---------------------------------------------------------------------------
  // Cycles since the last build
  // ---------------------------------------------------------------------------
  localparam int unsigned GAP_W = CYCLE_W + 1;

  logic [  GAP_W-1:0] build_gap_q;
  logic               built_q;
  logic               valid_q;
  logic               build_q;
  logic [ENTRY_W-1:0] entry_q;

  // Registered with reset rather than $past, so no attempt spans a reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
      build_q <= 1'b0;
      entry_q <= '0;
    end else begin
      valid_q <= merge_all_info.valid;
      build_q <= build;
      entry_q <= build_entry_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      build_gap_q <= '0;
      built_q     <= 1'b0;
    end else if (build) begin
      build_gap_q <= GAP_W'(1);
      built_q     <= 1'b1;
    end else if (build_gap_q != '1) begin
      build_gap_q <= build_gap_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Start strobes
  // ---------------------------------------------------------------------------
  start_matches_timebase :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_q == (timebase_q.running && timebase_q.start));

  for (genvar copy = 0; copy < STROBE_COPIES; copy++) begin : g_copy
    group_start_matches_timebase :
    assert property (@(posedge clk) disable iff (!rst_n)
        group_start_q[copy] == (timebase_q.running && timebase_q.start));

    group_build_matches_build :
    assert property (@(posedge clk) disable iff (!rst_n) group_build[copy] == build);
  end

  // ---------------------------------------------------------------------------
  // Build
  // ---------------------------------------------------------------------------
  build_in_start_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      build |-> timebase_q.running && timebase_q.start);

  build_needs_matching :
  assert property (@(posedge clk) disable iff (!rst_n)
      build == (timebase_q.running && timebase_q.start && merge_all_info.valid));

  matching_stays_valid :
  assert property (@(posedge clk) disable iff (!rst_n) valid_q |-> merge_all_info.valid);

  // A slot is never shorter than S - 1 cycles, which sizes the buffers
  build_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      build && built_q |-> (build_gap_q >= GAP_W'(SLOT_CYCLES - 1)));

  build_entry_advances :
  assert property (@(posedge clk) disable iff (!rst_n)
      build_q |-> (build_entry_q == entry_q + 1'b1));

  for (genvar port = 0; port < PORTS; port++) begin : g_port
    offset_in_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        build |-> (slot_ctx_offset[port] <= OFFSET_W'(OFFSET_MAX)));

    idle_while_stopped :
    assert property (@(posedge clk) disable iff (!rst_n)
        !timebase_q.running |-> (gnt_word_o[port] == IDLE_WORD));
  end

  // ---------------------------------------------------------------------------
  // Plane field
  // ---------------------------------------------------------------------------
  if (PLANES == 1) begin : g_single_plane
    no_plane :
    assert property (@(posedge clk) disable iff (!rst_n) ring_plane_q == '0);
  end else begin : g_planes
    plane_t plane_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        plane_q <= '0;
      end else begin
        plane_q <= merge_all_info.turn.plane[0];
      end
    end

    plane_of_matching_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
        build_q |-> (ring_plane_q[entry_q] == plane_q));
  end

  // ---------------------------------------------------------------------------
  // Launch
  // ---------------------------------------------------------------------------
  // The offset rule leaves the sender free at every stamp, so every message
  // starts on its stamp here. The checker of each port ties the event to a start
  // after the stamp.
  no_late_launch :
  assert property (@(posedge clk) disable iff (!rst_n) ctx_csr_event == '0);

endmodule

bind lx_ctx lx_ctx_chk #(
    .ENTRY_W(GRANT_ENTRY_W)
) u_lx_ctx_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .slot_all_ahead (slot_all_ahead),
    .slot_ctx_offset(slot_ctx_offset),
    .merge_all_info (merge_all_info),
    .start_q        (start_q),
    .group_start_q  (group_start_q),
    .build          (build),
    .group_build    (group_build),
    .build_entry_q  (build_entry_q),
    .ring_plane_q   (ring_plane_q),
    .gnt_word_o     (gnt_word_o),
    .ctx_csr_event  (ctx_csr_event)
);
