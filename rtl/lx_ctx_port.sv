// =============================================================================
// lx_ctx_port.sv : grant message buffer and sender of one link
// =============================================================================

module lx_ctx_port
  import lx_pkg::*;
#(
    parameter int unsigned ENTRY_W = GRANT_ENTRY_W,
    parameter int unsigned STAMP_W = GRANT_STAMP_W
) (
    input  logic                                                     clk,
    input  logic                                                     rst_n,
    input  logic                                                     build,
    input  logic          [      ENTRY_W-1:0]                        build_entry,
    input  logic          [      STAMP_W-1:0]                        timer,
    input  offset_t                                                  slot_ctx_offset,
    input  logic                                                     merge_all_live,
    input  logic          [REQUEST_SEQ_W-1:0]                        echo_seq,
    input  lx_in_grant_t                                             merge_all_in_grant,
    input  lx_mc_status_t                                            mcib_ctx_status,
    input  tag_t          [ GRANT_BUFFER-1:0]                        ring_slot_tag,
    input  tag_t          [ GRANT_BUFFER-1:0]                        ring_data_tag,
    input  logic          [ GRANT_BUFFER-1:0][DATA_SLOT_DELAY_W-1:0] ring_ds_base,
    // Read only with PLANES > 1
    /* verilator lint_off UNUSEDSIGNAL */
    input  plane_t        [ GRANT_BUFFER-1:0]                        ring_plane,
    /* verilator lint_on UNUSEDSIGNAL */
    output word_t                                                    gnt_word_o,
    output logic                                                     late_event_q
);

  // Grant message words
  localparam int unsigned INDEX_W = $clog2(GRANT_WORDS);
  localparam logic [INDEX_W-1:0] HEADER_INDEX = INDEX_W'(0);
  localparam logic [INDEX_W-1:0] GRANT_INDEX = INDEX_W'(1);
  localparam logic [INDEX_W-1:0] MULTICAST_INDEX = INDEX_W'(2);
  localparam logic [INDEX_W-1:0] SERVED_HIGH_INDEX = INDEX_W'(3);
  localparam logic [INDEX_W-1:0] SERVED_LOW_INDEX = INDEX_W'(4);
  localparam logic [INDEX_W-1:0] RESIDUE_HIGH_INDEX = INDEX_W'(5);
  localparam logic [INDEX_W-1:0] RESIDUE_LOW_INDEX = INDEX_W'(6);
  localparam logic [INDEX_W-1:0] CRC_INDEX = INDEX_W'(GRANT_WORDS - 1);
  localparam logic [INDEX_W-1:0] LAST_DATA_INDEX = INDEX_W'(GRANT_WORDS - 2);

  // ---------------------------------------------------------------------------
  // Message entry
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic   valid;
    port_t  port;
    class_t cls;
  } unicast_t;

  typedef struct packed {
    logic [STAMP_W-1:0]       stamp;
    logic [REQUEST_SEQ_W-1:0] echo_seq;
    logic                     restart;
    logic                     uc_valid;
    port_t                    uc_port;
    class_t                   uc_class;
    unicast_t                 uc_second;
    offset_t                  offset;
    logic                     mc_hol;
    logic                     mc_retire;
    class_t                   mc_class;
    logic [MC_SEQ_W-1:0]      mc_hol_seq;
    logic [MC_SEQ_W-1:0]      mc_expected_seq;
    logic [SUBSLOTS-1:0]      mc_subslot;
    port_vec_t                mc_served;
    port_vec_t                mc_residue;
  } entry_t;

  entry_t                    entry_d;
  entry_t [GRANT_BUFFER-1:0] entry_q;
  logic   [GRANT_BUFFER-1:0] entry_valid_q;
  logic   [     ENTRY_W-1:0] head_q;

  // ---------------------------------------------------------------------------
  // Build
  // ---------------------------------------------------------------------------
  // Fields that the wire shows as zero when their valid bit is clear are
  // cleared here, so the sender only packs bits.
  always_comb begin
    entry_d                 = '0;
    entry_d.stamp           = timer + STAMP_W'(1) + STAMP_W'(slot_ctx_offset);
    entry_d.echo_seq        = echo_seq;
    entry_d.restart         = ~merge_all_live;
    entry_d.uc_valid        = merge_all_in_grant.uc[0].valid;
    entry_d.uc_second.valid = merge_all_in_grant.uc[1].valid;
    entry_d.offset          = slot_ctx_offset;
    entry_d.mc_expected_seq = mcib_ctx_status.expected_seq;
    if (merge_all_in_grant.uc[0].valid) begin
      entry_d.uc_port  = merge_all_in_grant.uc[0].port;
      entry_d.uc_class = merge_all_in_grant.uc[0].cls;
    end
    if (merge_all_in_grant.uc[1].valid) begin
      entry_d.uc_second.port = merge_all_in_grant.uc[1].port;
      entry_d.uc_second.cls  = merge_all_in_grant.uc[1].cls;
    end
    if (mcib_ctx_status.hol_valid) begin
      entry_d.mc_hol     = 1'b1;
      entry_d.mc_retire  = mcib_ctx_status.retire;
      entry_d.mc_class   = mcib_ctx_status.cls;
      entry_d.mc_hol_seq = mcib_ctx_status.hol_seq;
      entry_d.mc_subslot = merge_all_in_grant.mc_subslot;
      entry_d.mc_served  = merge_all_in_grant.mc_served;
      entry_d.mc_residue = mcib_ctx_status.residue_left;
    end
  end

  // Not reset, because the sender reads only valid entries
  always_ff @(posedge clk) begin
    if (build) begin
      entry_q[build_entry] <= entry_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Launch and word sequence
  // ---------------------------------------------------------------------------
  // The stamp of the head is compared in entry_stamp_hit
  /* verilator lint_off UNUSEDSIGNAL */
  entry_t                    head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic   [GRANT_BUFFER-1:0] entry_stamp_hit;
  logic   [GRANT_BUFFER-1:0] entry_due_q;
  logic   [GRANT_BUFFER-1:0] entry_due;
  logic                      head_due;
  logic                      send_active_q;
  logic   [     INDEX_W-1:0] send_index_q;
  logic                      send_continue;
  logic                      send_start;
  logic                      send_next_active;
  logic   [     INDEX_W-1:0] send_next_index;
  logic                      head_pop;

  // The timer equals a stamp in one cycle only. The due flag holds that cycle for an entry
  // whose sender is still busy, so the message starts late once instead of a timer wrap later.
  always_comb begin
    for (int entry = 0; entry < GRANT_BUFFER; entry++) begin
      entry_stamp_hit[entry] = entry_valid_q[entry] && (entry_q[entry].stamp == timer);
    end
  end

  assign entry_due        = entry_stamp_hit | entry_due_q;
  assign head             = entry_q[head_q];
  assign head_due         = entry_due[head_q];
  assign send_continue    = send_active_q && (send_index_q != CRC_INDEX);
  assign send_start       = head_due && !send_continue;
  assign send_next_active = send_continue || send_start;
  assign send_next_index  = send_continue ? send_index_q + 1'b1 : '0;

  // The entry is released as its CRC word is loaded, because that word needs
  // nothing from it, so the next message can follow back to back.
  assign head_pop         = send_continue && (send_index_q == LAST_DATA_INDEX);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      send_active_q <= 1'b0;
      send_index_q  <= '0;
    end else begin
      send_active_q <= send_next_active;
      send_index_q  <= send_next_index;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q <= '0;
    end else if (head_pop) begin
      head_q <= head_q + 1'b1;
    end
  end

  for (genvar entry = 0; entry < GRANT_BUFFER; entry++) begin : g_valid
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        entry_valid_q[entry] <= 1'b0;
      end else if (build && build_entry == ENTRY_W'(entry)) begin
        entry_valid_q[entry] <= 1'b1;
      end else if (head_pop && head_q == ENTRY_W'(entry)) begin
        entry_valid_q[entry] <= 1'b0;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        entry_due_q[entry] <= 1'b0;
      end else if (build && build_entry == ENTRY_W'(entry)) begin
        entry_due_q[entry] <= 1'b0;
      end else if (head_pop && head_q == ENTRY_W'(entry)) begin
        entry_due_q[entry] <= 1'b0;
      end else if (entry_stamp_hit[entry]) begin
        entry_due_q[entry] <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Late start event
  // ---------------------------------------------------------------------------
  // A head whose flag is already set passed its stamp before this cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_event_q <= 1'b0;
    end else begin
      late_event_q <= send_start && entry_due_q[head_q];
    end
  end

  // ---------------------------------------------------------------------------
  // CRC over the words on the pin
  // ---------------------------------------------------------------------------
  logic [15:0] crc_q;
  logic [15:0] crc_after;
  logic [15:0] crc_final;
  logic        crc_accumulate;

  assign crc_after      = crc16_word(crc_q, gnt_word_o);
  assign crc_final      = crc16_half(crc_after, 16'h0000);
  assign crc_accumulate = send_active_q && (send_index_q < LAST_DATA_INDEX);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_q <= CRC_INIT;
    end else begin
      crc_q <= crc_accumulate ? crc_after : CRC_INIT;
    end
  end

  // ---------------------------------------------------------------------------
  // Word mux
  // ---------------------------------------------------------------------------
  logic  [DATA_SLOT_DELAY_W-1:0] ds_delay;
  word_t                         word_next;

  assign ds_delay = ring_ds_base[head_q] - DATA_SLOT_DELAY_W'(head.offset);

  always_comb begin
    word_next = IDLE_WORD;
    if (send_next_active) begin
      unique case (send_next_index)
        HEADER_INDEX: word_next = {GRANT_START_CODE, ring_slot_tag[head_q], ring_data_tag[head_q]};
        GRANT_INDEX: begin
          word_next                                                 = '0;
          word_next[GRANT_WORD1_ECHO_SEQ+:REQUEST_SEQ_W]            = head.echo_seq;
          word_next[GRANT_WORD1_RESTART]                            = head.restart;
          word_next[GRANT_WORD1_UC_VALID]                           = head.uc_valid;
          word_next[GRANT_WORD1_UC_PORT+:WIRE_PORT_W]               = WIRE_PORT_W'(head.uc_port);
          word_next[GRANT_WORD1_UC_CLASS+:WIRE_CLASS_W]             = WIRE_CLASS_W'(head.uc_class);
          word_next[GRANT_WORD1_OFFSET+:OFFSET_W]                   = head.offset;
          word_next[GRANT_WORD1_DATA_SLOT_DELAY+:DATA_SLOT_DELAY_W] = ds_delay;
        end
        MULTICAST_INDEX: begin
          word_next                                            = '0;
          word_next[GRANT_WORD2_MC_GRANT]                      = |head.mc_served;
          word_next[GRANT_WORD2_MC_RETIRE]                     = head.mc_retire;
          word_next[GRANT_WORD2_MC_HOL]                        = head.mc_hol;
          word_next[GRANT_WORD2_MC_CLASS+:WIRE_CLASS_W]        = WIRE_CLASS_W'(head.mc_class);
          word_next[GRANT_WORD2_MC_HOL_SEQ+:MC_SEQ_W]          = head.mc_hol_seq;
          word_next[GRANT_WORD2_MC_EXPECTED_SEQ+:MC_SEQ_W]     = head.mc_expected_seq;

          // Sub-slot 1 of speedup mode
          word_next[GRANT_WORD2_UC_SECOND_VALID]               = head.uc_second.valid;
          word_next[GRANT_WORD2_UC_SECOND_PORT+:WIRE_PORT_W]   = WIRE_PORT_W'(head.uc_second.port);
          word_next[GRANT_WORD2_UC_SECOND_CLASS+:WIRE_CLASS_W] = WIRE_CLASS_W'(head.uc_second.cls);
          word_next[GRANT_WORD2_MC_SUBSLOT+:SUBSLOTS]          = head.mc_subslot;
          if (PLANES > 1) begin
            word_next[GRANT_WORD2_PLANE+:PLANE_W] = ring_plane[head_q];
          end
        end
        SERVED_HIGH_INDEX: word_next = wire_bitmap(head.mc_served, 1'b1);
        SERVED_LOW_INDEX: word_next = wire_bitmap(head.mc_served, 1'b0);
        RESIDUE_HIGH_INDEX: word_next = wire_bitmap(head.mc_residue, 1'b1);
        RESIDUE_LOW_INDEX: word_next = wire_bitmap(head.mc_residue, 1'b0);
        default: word_next = {16'h0000, crc_final};
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gnt_word_o <= IDLE_WORD;
    end else begin
      gnt_word_o <= word_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Bitmap halves on the 64-bit wire field
  // ---------------------------------------------------------------------------
  function automatic word_t wire_bitmap(input port_vec_t bitmap, input logic upper);
    logic [WIRE_BITMAP_W-1:0] wide;
    wide = WIRE_BITMAP_W'(bitmap);
    return upper ? wide[WIRE_BITMAP_W-1:WORD_W] : wide[WORD_W-1:0];
  endfunction

endmodule
