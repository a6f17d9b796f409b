// =============================================================================
// lx_ctx.sv : grant message builder and link launch
// =============================================================================

module lx_ctx
  import lx_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
    // Only running and start are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  lx_timebase_t                           slot_all_ahead,
    /* verilator lint_on UNUSEDSIGNAL */
    input  offset_t        [            PORTS-1:0] slot_ctx_offset,
    input  logic           [DATA_SLOT_DELAY_W-1:0] slot_ctx_ds_cycles,
    // Only valid, the low bits of the slot numbers and the first plane of the
    // turn are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  lx_match_info_t                         merge_all_info,
    /* verilator lint_on UNUSEDSIGNAL */
    input  lx_in_grant_t   [            PORTS-1:0] merge_all_in_grant,
    input  port_vec_t                              merge_all_live,
    input  lx_mc_status_t  [            PORTS-1:0] mcib_ctx_status,
    // Only valid and seq are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  lx_update_t     [            PORTS-1:0] crx_all_update,
    /* verilator lint_on UNUSEDSIGNAL */
    output word_t          [            PORTS-1:0] gnt_word_o,
    output port_vec_t                              ctx_csr_event
);

  // ---------------------------------------------------------------------------
  // Start strobes
  // ---------------------------------------------------------------------------
  // One copy for the shared ring and one per group of links
  logic                     start_q;
  logic [STROBE_COPIES-1:0] group_start_q;
  logic                     start_next;

  assign start_next = slot_all_ahead.running && slot_all_ahead.start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_q <= 1'b0;
    end else begin
      start_q <= start_next;
    end
  end

  for (genvar copy = 0; copy < STROBE_COPIES; copy++) begin : g_start
    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        group_start_q[copy] <= 1'b0;
      end else begin
        group_start_q[copy] <= start_next;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Build strobes and stamp timer
  // ---------------------------------------------------------------------------
  logic                     build;
  logic [STROBE_COPIES-1:0] group_build;
  logic [GRANT_ENTRY_W-1:0] build_entry_q;
  logic [GRANT_STAMP_W-1:0] timer_q;

  assign build       = start_q && merge_all_info.valid;
  assign group_build = group_start_q & {STROBE_COPIES{merge_all_info.valid}};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timer_q <= '0;
    end else begin
      timer_q <= timer_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      build_entry_q <= '0;
    end else if (build) begin
      build_entry_q <= build_entry_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Shared ring of per-matching fields
  // ---------------------------------------------------------------------------
  tag_t   [GRANT_BUFFER-1:0]                        ring_slot_tag_q;
  tag_t   [GRANT_BUFFER-1:0]                        ring_data_tag_q;
  logic   [GRANT_BUFFER-1:0][DATA_SLOT_DELAY_W-1:0] ring_ds_base_q;

  plane_t [GRANT_BUFFER-1:0]                        ring_plane_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_slot_tag_q <= '0;
      ring_data_tag_q <= '0;
      ring_ds_base_q  <= '0;
    end else if (build) begin
      ring_slot_tag_q[build_entry_q] <= merge_all_info.slot[TAG_W-1:0];
      ring_data_tag_q[build_entry_q] <= merge_all_info.data_slot[TAG_W-1:0];
      ring_ds_base_q[build_entry_q]  <= slot_ctx_ds_cycles - DATA_SLOT_DELAY_W'(GRANT_LAUNCH_LATENCY);
    end
  end

  // Plane of matching 0, whose pair is the other plane of the turn
  if (PLANES > 1) begin : g_plane
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ring_plane_q <= '0;
      end else if (build) begin
        ring_plane_q[build_entry_q] <= merge_all_info.turn.plane[0];
      end
    end
  end else begin : g_no_plane
    assign ring_plane_q = '0;
  end

  // ---------------------------------------------------------------------------
  // Echoed request sequence numbers
  // ---------------------------------------------------------------------------
  // Captured at b(m), so the start cycle b(m + 1) still sees the seq of slot m
  // while crx already shows the update of slot m + 1.
  logic [PORTS-1:0][REQUEST_SEQ_W-1:0] echo_seq_q;

  for (genvar port = 0; port < PORTS; port++) begin : g_echo
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        echo_seq_q[port] <= '0;
      end else if (group_start_q[port/STROBE_GROUP] && crx_all_update[port].valid) begin
        echo_seq_q[port] <= crx_all_update[port].seq;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Links
  // ---------------------------------------------------------------------------
  for (genvar port = 0; port < PORTS; port++) begin : g_port
    lx_ctx_port u_port (
        .clk               (clk),
        .rst_n             (rst_n),
        .build             (group_build[port/STROBE_GROUP]),
        .build_entry       (build_entry_q),
        .timer             (timer_q),
        .slot_ctx_offset   (slot_ctx_offset[port]),
        .merge_all_live    (merge_all_live[port]),
        .echo_seq          (echo_seq_q[port]),
        .merge_all_in_grant(merge_all_in_grant[port]),
        .mcib_ctx_status   (mcib_ctx_status[port]),
        .ring_slot_tag     (ring_slot_tag_q),
        .ring_data_tag     (ring_data_tag_q),
        .ring_ds_base      (ring_ds_base_q),
        .ring_plane        (ring_plane_q),
        .gnt_word_o        (gnt_word_o[port]),
        .late_event_q      (ctx_csr_event[port])
    );
  end

endmodule
