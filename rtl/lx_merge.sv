// =============================================================================
// lx_merge.sv : multicast and unicast merge into the final matching
// =============================================================================

module lx_merge
  import lx_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     rst_n,
    // The timebase gives only the slot number and the ahead view only running,
    // start and cycle. MC_SLOTS and SPEEDUP are the only configuration fields
    // read, because lx_cred applies the enables.
    /* verilator lint_off UNUSEDSIGNAL */
    input  lx_timebase_t                             slot_all_timebase,
    input  lx_timebase_t                             slot_all_ahead,
    input  lx_cfg_t                                  csr_all_cfg_ahead,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           [ DELAY_W-1:0]            slot_all_delay,
    input  logic                                     csr_merge_rise_ahead,
    // The turn and the masks per matching are read only in builds with planes
    /* verilator lint_off UNUSEDSIGNAL */
    input  lx_turn_t                                 slot_all_turn_ahead,
    input  port_vec_t      [SUBSLOTS-1:0]            cred_all_in_match,
    input  port_vec_t      [SUBSLOTS-1:0]            cred_all_out_match,
    /* verilator lint_on UNUSEDSIGNAL */
    // Sub-slot 1 is read only in builds that have the speedup mode
    /* verilator lint_off UNUSEDSIGNAL */
    input  lx_uc_match_t   [SUBSLOTS-1:0][PORTS-1:0] ucm_merge_match,
    input  port_vec_t      [SUBSLOTS-1:0]            ucm_merge_taken,
    input  port_vec_t      [SUBSLOTS-1:0][PORTS-1:0] mcsel_merge_grant,
    input  port_vec_t                                cred_all_out_mask_second,
    /* verilator lint_on UNUSEDSIGNAL */
    input  port_vec_t                                cred_all_in_mask,
    input  port_vec_t                                cred_all_out_mask,
    input  port_vec_t                                crx_all_live,
    output lx_match_info_t                           merge_all_info,
    output lx_in_grant_t   [   PORTS-1:0]            merge_all_in_grant,
    output lx_out_grant_t  [SUBSLOTS-1:0][PORTS-1:0] merge_all_out_grant,
    output port_vec_t      [SUBSLOTS-1:0]            merge_all_idle,
    output port_vec_t                                merge_all_live,
    output slot_t                                    merge_csr_reserved
);

  localparam int unsigned PLAN_CYCLE = 1;
  localparam int unsigned ACC_W = $clog2(MC_SLOTS_PERIOD);
  localparam int unsigned ACC_SUM_W = ACC_W + 1;

  // ---------------------------------------------------------------------------
  // Stage strobes and configuration
  // ---------------------------------------------------------------------------
  logic                     ratio_next;
  logic                     ratio_enable_q;
  logic                     plan_enable_q;
  logic [STROBE_COPIES-1:0] merge_strobe_q;
  logic                     merge_enable;
  logic [   MC_SLOTS_W-1:0] mc_slots_q;

  assign ratio_next = slot_all_ahead.running && slot_all_ahead.start;

  (* keep *)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ratio_enable_q <= 1'b0;
      mc_slots_q     <= CFG_RESET.mc_slots;
    end else begin
      ratio_enable_q <= ratio_next;
      mc_slots_q     <= csr_all_cfg_ahead.mc_slots;
    end
  end

  // Builds without the mode tie it low, so their merge keeps one sub-slot.
  // The per-port logic reads one copy of the mode per port group.
  logic      speedup;
  port_vec_t speedup_port;

  if (SPEEDUP_AVAILABLE) begin : g_mode
    logic                     speedup_q;
    logic [STROBE_COPIES-1:0] speedup_copy_q;

    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        speedup_q <= CFG_RESET.speedup;
      end else begin
        speedup_q <= csr_all_cfg_ahead.speedup;
      end
    end

    for (genvar copy = 0; copy < STROBE_COPIES; copy++) begin : g_copy
      (* keep *)
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          speedup_copy_q[copy] <= CFG_RESET.speedup;
        end else begin
          speedup_copy_q[copy] <= csr_all_cfg_ahead.speedup;
        end
      end
    end

    for (genvar port = 0; port < PORTS; port++) begin : g_port
      assign speedup_port[port] = speedup_copy_q[port/STROBE_GROUP];
    end

    assign speedup = speedup_q;
  end else begin : g_no_mode
    assign speedup      = 1'b0;
    assign speedup_port = '0;
  end

  lx_stage_strobe #(
      .COPIES(1),
      .CYCLE (PLAN_CYCLE)
  ) u_plan_strobe (
      .clk           (clk),
      .rst_n         (rst_n),
      .slot_all_ahead(slot_all_ahead),
      .stage_q       (plan_enable_q)
  );

  // The final matching loads from one copy per port group, and the registers
  // shared by all ports from the first copy.
  lx_stage_strobe #(
      .COPIES(STROBE_COPIES),
      .CYCLE (MERGE_CYCLE)
  ) u_merge_strobe (
      .clk           (clk),
      .rst_n         (rst_n),
      .slot_all_ahead(slot_all_ahead),
      .stage_q       (merge_strobe_q)
  );

  assign merge_enable = merge_strobe_q[0];

  // With planes the accumulator steps at the first matching of each run of T
  // matchings, and T follows the acting mode.
  logic ratio_step;

  if (PLANES > 1) begin : g_ratio_turns
    logic  ratio_step_q;
    slot_t turn_mask;

    assign turn_mask = slot_t'((1 << turn_shift(
        SPEEDUP_AVAILABLE && csr_all_cfg_ahead.speedup
    )) - 1);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ratio_step_q <= 1'b0;
      end else begin
        ratio_step_q <= ratio_next && ((slot_all_ahead.slot & turn_mask) == '0);
      end
    end

    assign ratio_step = ratio_step_q;
  end else begin : g_ratio_slots
    assign ratio_step = ratio_enable_q;
  end

  // Turn of the matching, loaded at b(m)
  lx_turn_t turn_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_q <= '0;
    end else if (slot_all_ahead.start) begin
      turn_q <= slot_all_turn_ahead;
    end
  end

  // ---------------------------------------------------------------------------
  // Slot ratio accumulator, at b(m)
  // ---------------------------------------------------------------------------
  logic [    ACC_W-1:0] accumulator_q;
  logic                 mc_first_q;
  logic [ACC_SUM_W-1:0] accumulator_sum;
  logic                 mc_first_d;

  // MC_SLOTS is at most 16, so the sum needs one carry bit
  assign accumulator_sum = ACC_SUM_W'(accumulator_q) + ACC_SUM_W'(mc_slots_q);
  assign mc_first_d      = accumulator_sum[ACC_W];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accumulator_q <= '0;
      mc_first_q    <= 1'b0;
    end else if (ratio_step) begin
      accumulator_q <= accumulator_sum[ACC_W-1:0];
      mc_first_q    <= mc_first_d;
    end
  end

  // The placement and conflict logic of each port group reads its own copy of
  // the slot's order, because one flop cannot drive every port in the cycle.
  logic      [STROBE_COPIES-1:0] mc_first_copy_q;
  port_vec_t                     mc_first_port;

  for (genvar copy = 0; copy < STROBE_COPIES; copy++) begin : g_mc_first_copy
    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        mc_first_copy_q[copy] <= 1'b0;
      end else if (ratio_step) begin
        mc_first_copy_q[copy] <= mc_first_d;
      end
    end
  end

  for (genvar port = 0; port < PORTS; port++) begin : g_mc_first_port
    assign mc_first_port[port] = mc_first_copy_q[port/STROBE_GROUP];
  end

  // ---------------------------------------------------------------------------
  // Data slot and ownership, in c1
  // ---------------------------------------------------------------------------
  logic  lead_rise_q;
  slot_t slot_q;
  slot_t data_slot_q;
  logic  owns_slot_q;
  logic  reserve_q;
  slot_t reserved_q;
  slot_t highest_owned_q;
  logic  owned_any_q;
  slot_t data_slot_d;
  slot_t owned_distance;
  logic  slot_free_d;
  logic  owns_slot_d;
  slot_t reserved_d;
  slot_t reserve_span;
  slot_t reserved_last;

  // A rise with planes reserves one data slot per turn group, and the last of
  // them is kept, because the new lead takes effect at its boundary.
  if (PLANES > 1) begin : g_reserve_turn
    assign reserve_span = slot_t'((1 << turn_shift(speedup)) - 1);
  end else begin : g_reserve_slot
    assign reserve_span = '0;
  end

  // Set for the slot whose boundary took a CFG_LEAD rise
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lead_rise_q <= 1'b0;
    end else if (slot_all_ahead.start) begin
      lead_rise_q <= csr_merge_rise_ahead;
    end
  end

  // Slot numbers wrap, so the data slot is above the highest owned one when
  // their difference is positive as a signed number. A reserved data slot
  // counts as owned.
  always_comb begin
    data_slot_d    = slot_all_timebase.slot + SLOT_W'(1) + SLOT_W'(slot_all_delay);
    owned_distance = data_slot_d - highest_owned_q;
    slot_free_d    = !owned_any_q || ((owned_distance != '0) && !owned_distance[SLOT_W-1]);
    owns_slot_d    = slot_free_d && !lead_rise_q;
    reserved_d     = slot_free_d ? data_slot_d : highest_owned_q + SLOT_W'(1);
    reserved_last  = reserved_d + reserve_span;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_q      <= '0;
      data_slot_q <= '0;
      owns_slot_q <= 1'b0;
      reserve_q   <= 1'b0;
    end else if (plan_enable_q) begin
      slot_q      <= slot_all_timebase.slot;
      data_slot_q <= data_slot_d;
      owns_slot_q <= owns_slot_d;
      reserve_q   <= lead_rise_q;
    end
  end

  // Held until the next rise, because lx_csr applies the lead at the boundary
  // of the last reserved data slot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserved_q <= '0;
    end else if (plan_enable_q && lead_rise_q) begin
      reserved_q <= reserved_last;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      highest_owned_q <= '0;
      owned_any_q     <= 1'b0;
    end else if (merge_enable && (owns_slot_q || reserve_q)) begin
      highest_owned_q <= reserve_q ? reserved_q : data_slot_q;
      owned_any_q     <= 1'b1;
    end
  end

  assign merge_csr_reserved = reserved_q;

  // ---------------------------------------------------------------------------
  // Eligible pairs and unicast sources
  // ---------------------------------------------------------------------------
  // The multicast pick arrives late in this cycle, and at S = 10 after the
  // final select of lx_mcsel. Everything taken from the unicast match and
  // the masks is formed beside it, the sources of both sides included.
  port_vec_t [SUBSLOTS-1:0]            in_eligible;
  port_vec_t [SUBSLOTS-1:0]            out_eligible;
  port_vec_t [SUBSLOTS-1:0][PORTS-1:0] eligible;
  port_vec_t [SUBSLOTS-1:0][PORTS-1:0] uc_target;
  port_vec_t [SUBSLOTS-1:0][PORTS-1:0] uc_source;
  port_vec_t [SUBSLOTS-1:0]            uc_valid;
  port_vec_t [SUBSLOTS-1:0]            uc_output_taken;
  port_t     [SUBSLOTS-1:0][PORTS-1:0] uc_index;

  // The masks of lx_cred are loaded in c0 and held through the slot. The
  // merge takes its own copies in c1, so that their fanout over the eligible
  // pairs starts at its own flops. With planes each matching has its own
  // lanes and credit places, and a matching without a working plane grants
  // nothing. Each port group keeps its own copy of the working bits, loaded
  // with the turn at b(m).
  port_vec_t [SUBSLOTS-1:0] in_mask_d;
  port_vec_t [SUBSLOTS-1:0] out_mask_d;
  port_vec_t [SUBSLOTS-1:0] in_mask_q;
  port_vec_t [SUBSLOTS-1:0] out_mask_q;
  port_vec_t                plane_pairs;

  if (PLANES > 1) begin : g_plane_masks
    logic [STROBE_COPIES-1:0][SUBSLOTS-1:0] working_copy_q;

    for (genvar copy = 0; copy < STROBE_COPIES; copy++) begin : g_copy
      (* keep *)
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          working_copy_q[copy] <= '0;
        end else if (slot_all_ahead.start) begin
          working_copy_q[copy][0] <= slot_all_turn_ahead.working[0];
          working_copy_q[copy][1] <= slot_all_turn_ahead.working[1] && SPEEDUP_AVAILABLE
              && csr_all_cfg_ahead.speedup;
        end
      end
    end

    always_comb begin
      for (int matching = 0; matching < SUBSLOTS; matching++) begin
        for (int port = 0; port < PORTS; port++) begin
          in_mask_d[matching][port] = cred_all_in_match[matching][port]
              && working_copy_q[port/STROBE_GROUP][matching];
          out_mask_d[matching][port] = cred_all_out_match[matching][port]
              && working_copy_q[port/STROBE_GROUP][matching];
        end
      end
    end

    assign plane_pairs = speedup_port;
  end else begin : g_port_masks
    // The mode is fixed from b(0) on, so it can gate the copy
    assign in_mask_d     = {SUBSLOTS{cred_all_in_mask}};
    assign out_mask_d[0] = cred_all_out_mask;
    assign out_mask_d[1] = cred_all_out_mask_second & speedup_port;
    assign plane_pairs   = '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_mask_q  <= '0;
      out_mask_q <= '0;
    end else if (plan_enable_q) begin
      in_mask_q  <= in_mask_d;
      out_mask_q <= out_mask_d;
    end
  end

  assign in_eligible  = in_mask_q;
  assign out_eligible = out_mask_q;

  always_comb begin
    for (int subslot = 0; subslot < SUBSLOTS; subslot++) begin
      for (int output_port = 0; output_port < PORTS; output_port++) begin
        for (int input_port = 0; input_port < PORTS; input_port++) begin
          eligible[subslot][output_port][input_port] = owns_slot_q
              && in_eligible[subslot][input_port] && out_eligible[subslot][output_port];
          uc_target[subslot][input_port][output_port] = eligible[subslot][output_port][input_port]
              && ucm_merge_match[subslot][input_port].valid
              && (ucm_merge_match[subslot][input_port].port == PORT_W'(output_port));
          uc_source[subslot][output_port][input_port] = uc_target[subslot][input_port][output_port];
        end
      end

      uc_output_taken[subslot] = '0;
      for (int port = 0; port < PORTS; port++) begin
        uc_valid[subslot][port] = |uc_target[subslot][port];
        for (int other = 0; other < PORTS; other++) begin
          uc_output_taken[subslot][port] = uc_output_taken[subslot][port]
              | uc_target[subslot][other][port];
        end
        uc_index[subslot][port] = one_hot_index(uc_source[subslot][port]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Multicast picks
  // ---------------------------------------------------------------------------
  // Pick 0 of an output is its heavier grant. The taken views mask pick k by
  // sub-slot k, which is right because only a multicast-first slot reads them
  // and it sends pick k in sub-slot k.
  port_vec_t [SUBSLOTS-1:0][PORTS-1:0] mc_allowed;
  port_vec_t [SUBSLOTS-1:0]            mc_output_open;
  port_vec_t [SUBSLOTS-1:0]            mc_input_open;
  port_vec_t [SUBSLOTS-1:0][PORTS-1:0] pick_grant;
  port_vec_t [SUBSLOTS-1:0]            pick_input_taken;
  port_vec_t [SUBSLOTS-1:0]            pick_output_taken;

  // The open ports read the unicast pairs unmasked, from flops of lx_ucm,
  // because the match is final only in this cycle at odd S. lx_ucm pairs
  // eligible ports only.
  always_comb begin
    // A unicast-first slot keeps a multicast grant only off every unicast pair
    for (int subslot = 0; subslot < SUBSLOTS; subslot++) begin
      for (int port = 0; port < PORTS; port++) begin
        mc_output_open[subslot][port] = mc_first_port[port] || !ucm_merge_taken[subslot][port];
        mc_input_open[subslot][port] = mc_first_port[port] || !ucm_merge_match[subslot][port].valid;
      end
      for (int output_port = 0; output_port < PORTS; output_port++) begin
        for (int input_port = 0; input_port < PORTS; input_port++) begin
          mc_allowed[subslot][output_port][input_port] = eligible[subslot][output_port][input_port]
              && mc_output_open[subslot][output_port] && mc_input_open[subslot][input_port];
        end
      end
    end

    for (int pick = 0; pick < SUBSLOTS; pick++) begin
      for (int output_port = 0; output_port < PORTS; output_port++) begin
        pick_grant[pick][output_port] = mcsel_merge_grant[pick][output_port]
            & eligible[pick][output_port];
        pick_output_taken[pick][output_port] = |pick_grant[pick][output_port];
      end

      pick_input_taken[pick] = '0;
      for (int port = 0; port < PORTS; port++) begin
        for (int other = 0; other < PORTS; other++) begin
          pick_input_taken[pick][port] = pick_input_taken[pick][port]
              | pick_grant[pick][other][port];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Multicast placement
  // ---------------------------------------------------------------------------
  // A multicast-first slot keeps pick k in sub-slot k. A unicast-first slot,
  // and every slot of a build with planes in speedup mode, places each
  // output's picks by the first placement that fits.
  port_vec_t [SUBSLOTS-1:0][PORTS-1:0] mc_keep;
  port_vec_t [SUBSLOTS-1:0]            mc_output_kept;
  port_t     [SUBSLOTS-1:0][PORTS-1:0] mc_source;
  port_vec_t [SUBSLOTS-1:0]            mc_sent;

  for (genvar output_port = 0; output_port < PORTS; output_port++) begin : g_place
    port_vec_t [SUBSLOTS-1:0] pick;
    port_vec_t [SUBSLOTS-1:0] allowed;
    port_vec_t [SUBSLOTS-1:0] keep;
    logic      [SUBSLOTS-1:0] kept;
    port_t     [SUBSLOTS-1:0] source;

    for (genvar subslot = 0; subslot < SUBSLOTS; subslot++) begin : g_subslot
      assign pick[subslot]                        = mcsel_merge_grant[subslot][output_port];
      assign allowed[subslot]                     = mc_allowed[subslot][output_port];
      assign mc_keep[subslot][output_port]        = keep[subslot];
      assign mc_output_kept[subslot][output_port] = kept[subslot];
      assign mc_source[subslot][output_port]      = source[subslot];
    end

    lx_merge_place u_place (
        .fixed        (mc_first_port[output_port] && !plane_pairs[output_port]),
        .second_enable(speedup_port[output_port]),
        .pick         (pick),
        .allowed      (allowed),
        .keep         (keep),
        .kept         (kept),
        .source       (source)
    );
  end

  always_comb begin
    for (int subslot = 0; subslot < SUBSLOTS; subslot++) begin
      mc_sent[subslot] = '0;
      for (int port = 0; port < PORTS; port++) begin
        for (int other = 0; other < PORTS; other++) begin
          mc_sent[subslot][port] = mc_sent[subslot][port] | mc_keep[subslot][other][port];
        end
      end
    end
  end

  // With planes the unicast conflicts of a multicast-first slot read a second
  // placement that sees the eligible pairs alone. It gives the placement of
  // that slot, and keeps the unicast result off the path into the conflicts.
  port_vec_t [SUBSLOTS-1:0] first_sent;
  port_vec_t [SUBSLOTS-1:0] first_kept;

  if (PLANES > 1) begin : g_place_first
    port_vec_t [SUBSLOTS-1:0][PORTS-1:0] first_keep;

    for (genvar output_port = 0; output_port < PORTS; output_port++) begin : g_output
      port_vec_t [SUBSLOTS-1:0] pick;
      port_vec_t [SUBSLOTS-1:0] allowed;
      port_vec_t [SUBSLOTS-1:0] keep;
      logic      [SUBSLOTS-1:0] kept;
      /* verilator lint_off UNUSEDSIGNAL */
      port_t     [SUBSLOTS-1:0] source;
      /* verilator lint_on UNUSEDSIGNAL */

      for (genvar subslot = 0; subslot < SUBSLOTS; subslot++) begin : g_subslot
        assign pick[subslot]                    = mcsel_merge_grant[subslot][output_port];
        assign allowed[subslot]                 = eligible[subslot][output_port];
        assign first_keep[subslot][output_port] = keep[subslot];
        assign first_kept[subslot][output_port] = kept[subslot];
      end

      lx_merge_place u_place (
          .fixed        (1'b0),
          .second_enable(speedup_port[output_port]),
          .pick         (pick),
          .allowed      (allowed),
          .keep         (keep),
          .kept         (kept),
          .source       (source)
      );
    end

    always_comb begin
      for (int subslot = 0; subslot < SUBSLOTS; subslot++) begin
        first_sent[subslot] = '0;
        for (int port = 0; port < PORTS; port++) begin
          for (int other = 0; other < PORTS; other++) begin
            first_sent[subslot][port] = first_sent[subslot][port]
                | first_keep[subslot][other][port];
          end
        end
      end
    end
  end else begin : g_no_place_first
    assign first_sent = '0;
    assign first_kept = '0;
  end

  // ---------------------------------------------------------------------------
  // Unicast conflicts
  // ---------------------------------------------------------------------------
  // A multicast-first slot drops a unicast pair whose input or output took a
  // multicast grant in the same sub-slot. Without placement the picks show
  // those grants early, and with it only the placed grants count.
  port_vec_t [SUBSLOTS-1:0] uc_keep;
  port_vec_t [SUBSLOTS-1:0] uc_output_kept;
  port_vec_t [SUBSLOTS-1:0] mc_input_taken;
  port_vec_t [SUBSLOTS-1:0] mc_output_taken;

  always_comb begin
    for (int subslot = 0; subslot < SUBSLOTS; subslot++) begin
      mc_input_taken[subslot] = (plane_pairs & first_sent[subslot])
          | (~plane_pairs & pick_input_taken[subslot]);
      mc_output_taken[subslot] = (plane_pairs & first_kept[subslot])
          | (~plane_pairs & pick_output_taken[subslot]);

      for (int input_port = 0; input_port < PORTS; input_port++) begin
        if (mc_first_port[input_port]) begin
          uc_keep[subslot][input_port] = uc_valid[subslot][input_port]
              && !mc_input_taken[subslot][input_port]
              && !(|(uc_target[subslot][input_port] & mc_output_taken[subslot]));
        end else begin
          uc_keep[subslot][input_port] = uc_valid[subslot][input_port];
        end
      end
      for (int output_port = 0; output_port < PORTS; output_port++) begin
        if (mc_first_port[output_port]) begin
          uc_output_kept[subslot][output_port] = !mc_output_taken[subslot][output_port]
              && (|(uc_source[subslot][output_port] & ~mc_input_taken[subslot]));
        end else begin
          uc_output_kept[subslot][output_port] = uc_output_taken[subslot][output_port];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Final matching, both views
  // ---------------------------------------------------------------------------
  lx_in_grant_t  [   PORTS-1:0]            in_grant_d;
  lx_out_grant_t [SUBSLOTS-1:0][PORTS-1:0] out_grant_d;
  port_vec_t     [SUBSLOTS-1:0]            idle_d;

  always_comb begin
    for (int input_port = 0; input_port < PORTS; input_port++) begin
      for (int output_port = 0; output_port < PORTS; output_port++) begin
        in_grant_d[input_port].mc_served[output_port] = mc_keep[0][output_port][input_port]
            || mc_keep[1][output_port][input_port];
      end
      for (int subslot = 0; subslot < SUBSLOTS; subslot++) begin
        in_grant_d[input_port].mc_subslot[subslot] = speedup_port[input_port]
            && mc_sent[subslot][input_port];
        if (uc_keep[subslot][input_port]) begin
          in_grant_d[input_port].uc[subslot] = ucm_merge_match[subslot][input_port];
        end else begin
          in_grant_d[input_port].uc[subslot] = '0;
        end
        idle_d[subslot][input_port] = !uc_keep[subslot][input_port]
            && !mc_sent[subslot][input_port];
      end
    end

    // At most one side stands
    for (int subslot = 0; subslot < SUBSLOTS; subslot++) begin
      for (int output_port = 0; output_port < PORTS; output_port++) begin
        out_grant_d[subslot][output_port].valid = mc_output_kept[subslot][output_port]
            || uc_output_kept[subslot][output_port];
        out_grant_d[subslot][output_port].mc = mc_output_kept[subslot][output_port];
        out_grant_d[subslot][output_port].source = mc_source[subslot][output_port]
            | (uc_output_kept[subslot][output_port] ? uc_index[subslot][output_port] : '0);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Final matching registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merge_all_info <= '0;
    end else if (merge_enable) begin
      merge_all_info.valid     <= 1'b1;
      merge_all_info.owns_slot <= owns_slot_q;
      merge_all_info.mc_first  <= mc_first_q;
      merge_all_info.slot      <= slot_q;
      merge_all_info.data_slot <= data_slot_q;
      merge_all_info.turn      <= turn_q;
    end
  end

  for (genvar port = 0; port < PORTS; port++) begin : g_final
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        merge_all_in_grant[port] <= '0;
        merge_all_live[port]     <= 1'b0;
        for (int subslot = 0; subslot < SUBSLOTS; subslot++) begin
          merge_all_out_grant[subslot][port] <= '0;
          merge_all_idle[subslot][port]      <= 1'b1;
        end
      end else if (merge_strobe_q[port/STROBE_GROUP]) begin
        merge_all_in_grant[port] <= in_grant_d[port];
        merge_all_live[port]     <= crx_all_live[port];
        for (int subslot = 0; subslot < SUBSLOTS; subslot++) begin
          merge_all_out_grant[subslot][port] <= out_grant_d[subslot][port];
          merge_all_idle[subslot][port]      <= idle_d[subslot][port];
        end
      end
    end
  end

endmodule
