// =============================================================================
// lx_merge.sv : multicast and unicast merge into the final matching
// =============================================================================

module lx_merge
  import lx_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    // The timebase gives only the slot number and the ahead view only running,
    // start and cycle. MC_SLOTS is the only configuration field read, because
    // lx_cred applies the enables.
    /* verilator lint_off UNUSEDSIGNAL */
    input  lx_timebase_t                 slot_all_timebase,
    input  lx_timebase_t                 slot_all_ahead,
    input  lx_cfg_t                      csr_all_cfg_ahead,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           [DELAY_W-1:0] slot_all_delay,
    input  logic                         csr_merge_rise_ahead,
    input  lx_uc_match_t   [  PORTS-1:0] ucm_merge_match,
    input  port_vec_t      [  PORTS-1:0] mcsel_merge_grant,
    input  port_vec_t                    cred_all_in_mask,
    input  port_vec_t                    cred_all_out_mask,
    input  port_vec_t                    crx_all_live,
    output lx_match_info_t               merge_all_info,
    output lx_in_grant_t   [  PORTS-1:0] merge_all_in_grant,
    output lx_out_grant_t  [  PORTS-1:0] merge_all_out_grant,
    output port_vec_t                    merge_all_idle,
    output port_vec_t                    merge_all_live,
    output slot_t                        merge_csr_reserved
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

  // ---------------------------------------------------------------------------
  // Slot ratio accumulator, at b(m)
  // ---------------------------------------------------------------------------
  logic [    ACC_W-1:0] accumulator_q;
  logic                 mc_first_q;
  logic [ACC_SUM_W-1:0] accumulator_sum;
  logic                 mc_first_d;

  // lx_csr applies the specification's limit of 16 to MC_SLOTS. The sum has no room for more.
  assign accumulator_sum = ACC_SUM_W'(accumulator_q) + ACC_SUM_W'(mc_slots_q);
  assign mc_first_d      = accumulator_sum[ACC_W];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accumulator_q <= '0;
      mc_first_q    <= 1'b0;
    end else if (ratio_enable_q) begin
      accumulator_q <= accumulator_sum[ACC_W-1:0];
      mc_first_q    <= mc_first_d;
    end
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

  // Held until the next rise, because lx_csr applies the lead at b(x0)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserved_q <= '0;
    end else if (plan_enable_q && lead_rise_q) begin
      reserved_q <= reserved_d;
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
  // Eligible grants and sources
  // ---------------------------------------------------------------------------
  // The multicast pick arrives late in this cycle, and at S = 10 it comes
  // straight from the pick logic. Everything taken from the unicast match and
  // the masks is formed beside it, the sources of both sides included.
  port_vec_t [PORTS-1:0] eligible;
  port_vec_t [PORTS-1:0] mc_allowed;
  port_vec_t [PORTS-1:0] mc_grant;
  port_vec_t [PORTS-1:0] uc_target;
  port_vec_t [PORTS-1:0] uc_source;
  port_vec_t             uc_valid;
  port_vec_t             mc_in;
  port_vec_t             mc_out;
  port_vec_t             uc_out;
  port_t     [PORTS-1:0] mc_index;
  port_t     [PORTS-1:0] uc_index;

  always_comb begin
    for (int output_port = 0; output_port < PORTS; output_port++) begin
      for (int input_port = 0; input_port < PORTS; input_port++) begin
        eligible[output_port][input_port] = owns_slot_q && cred_all_in_mask[input_port]
            && cred_all_out_mask[output_port];
        uc_target[input_port][output_port] = eligible[output_port][input_port]
            && ucm_merge_match[input_port].valid
            && (ucm_merge_match[input_port].port == PORT_W'(output_port));
        uc_source[output_port][input_port] = uc_target[input_port][output_port];
      end
    end

    mc_in  = '0;
    uc_out = '0;
    for (int port = 0; port < PORTS; port++) begin
      uc_valid[port] = |uc_target[port];
      for (int other = 0; other < PORTS; other++) begin
        uc_out[port] = uc_out[port] | uc_target[other][port];
      end
    end

    // A unicast-first slot keeps a multicast grant only off every unicast pair
    for (int output_port = 0; output_port < PORTS; output_port++) begin
      for (int input_port = 0; input_port < PORTS; input_port++) begin
        mc_allowed[output_port][input_port] = eligible[output_port][input_port]
            && (mc_first_q || (!uc_out[output_port] && !uc_valid[input_port]));
      end
      mc_grant[output_port] = mcsel_merge_grant[output_port] & eligible[output_port];
      mc_out[output_port]   = |mc_grant[output_port];
      mc_index[output_port] = one_hot_index(mc_grant[output_port]);
      uc_index[output_port] = one_hot_index(uc_source[output_port]);
    end
    for (int port = 0; port < PORTS; port++) begin
      for (int other = 0; other < PORTS; other++) begin
        mc_in[port] = mc_in[port] | mc_grant[other][port];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Conflict resolution
  // ---------------------------------------------------------------------------
  // A multicast-first slot drops a unicast pair whose input or output took a
  // multicast grant. The input view and the output view are each formed from
  // the multicast rows and columns, so neither waits for the other.
  port_vec_t [PORTS-1:0] mc_keep;
  port_vec_t             mc_keep_out;
  port_vec_t             uc_keep;
  port_vec_t             uc_keep_out;

  always_comb begin
    for (int input_port = 0; input_port < PORTS; input_port++) begin
      if (mc_first_q) begin
        uc_keep[input_port] = uc_valid[input_port] && !mc_in[input_port]
                              && !(|(uc_target[input_port] & mc_out));
      end else begin
        uc_keep[input_port] = uc_valid[input_port];
      end
    end
    for (int output_port = 0; output_port < PORTS; output_port++) begin
      mc_keep[output_port]     = mcsel_merge_grant[output_port] & mc_allowed[output_port];
      mc_keep_out[output_port] = |mc_keep[output_port];
      if (mc_first_q) begin
        uc_keep_out[output_port] = !mc_out[output_port] && (|(uc_source[output_port] & ~mc_in));
      end else begin
        uc_keep_out[output_port] = uc_out[output_port];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Final matching, both views
  // ---------------------------------------------------------------------------
  lx_in_grant_t  [PORTS-1:0] in_grant_d;
  lx_out_grant_t [PORTS-1:0] out_grant_d;
  port_vec_t                 idle_d;

  always_comb begin
    for (int input_port = 0; input_port < PORTS; input_port++) begin
      for (int output_port = 0; output_port < PORTS; output_port++) begin
        in_grant_d[input_port].mc_served[output_port] = mc_keep[output_port][input_port];
      end
      in_grant_d[input_port].mc_subslot = '0;
      in_grant_d[input_port].uc[1] = '0;
      if (uc_keep[input_port]) begin
        in_grant_d[input_port].uc[0] = ucm_merge_match[input_port];
      end else begin
        in_grant_d[input_port].uc[0] = '0;
      end
      idle_d[input_port] = !uc_keep[input_port] && !(|in_grant_d[input_port].mc_served);
    end

    // At most one side stands, so the two sources are merged by an OR
    for (int output_port = 0; output_port < PORTS; output_port++) begin
      out_grant_d[output_port].valid = mc_keep_out[output_port] || uc_keep_out[output_port];
      out_grant_d[output_port].mc = mc_keep_out[output_port];
      out_grant_d[output_port].source = (mc_keep_out[output_port] ? mc_index[output_port] : '0)
          | (uc_keep_out[output_port] ? uc_index[output_port] : '0);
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
    end
  end

  for (genvar port = 0; port < PORTS; port++) begin : g_final
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        merge_all_in_grant[port]  <= '0;
        merge_all_out_grant[port] <= '0;
        merge_all_idle[port]      <= 1'b1;
        merge_all_live[port]      <= 1'b0;
      end else if (merge_strobe_q[port/STROBE_GROUP]) begin
        merge_all_in_grant[port]  <= in_grant_d[port];
        merge_all_out_grant[port] <= out_grant_d[port];
        merge_all_idle[port]      <= idle_d[port];
        merge_all_live[port]      <= crx_all_live[port];
      end
    end
  end

endmodule
