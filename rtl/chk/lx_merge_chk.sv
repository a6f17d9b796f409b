// =============================================================================
// lx_merge_chk.sv : final matching assertions
// =============================================================================

module lx_merge_chk
  import lx_pkg::*;
(
    input logic                               clk,
    input logic                               rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    input lx_timebase_t                       slot_all_timebase,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic           [      DELAY_W-1:0] slot_all_delay,
    input lx_uc_match_t   [        PORTS-1:0] ucm_merge_match,
    input port_vec_t      [        PORTS-1:0] mcsel_merge_grant,
    input port_vec_t                          cred_all_in_mask,
    input port_vec_t                          cred_all_out_mask,
    input logic                               owns_slot,
    input logic                               mc_first,
    input lx_match_info_t                     merge_all_info,
    input lx_in_grant_t   [        PORTS-1:0] merge_all_in_grant,
    input lx_out_grant_t  [        PORTS-1:0] merge_all_out_grant,
    input port_vec_t                          merge_all_idle,
    // Only MC_SLOTS is compared
    /* verilator lint_off UNUSEDSIGNAL */
    input lx_cfg_t                            csr_all_cfg_ahead,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                               ratio_enable_q,
    input logic                               plan_enable_q,
    input logic           [STROBE_COPIES-1:0] merge_strobe_q,
    input logic           [   MC_SLOTS_W-1:0] mc_slots_q,
    input logic                               reserve,
    input slot_t                              merge_csr_reserved
);

  localparam int unsigned PLAN_CYCLE = 1;

  logic merge_cycle;

  assign merge_cycle = slot_all_timebase.running
                       && (slot_all_timebase.cycle == CYCLE_W'(MERGE_CYCLE));

  // The first cycle after reset shows the reset state, not the ahead view
  logic armed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q <= 1'b0;
    end else begin
      armed_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Views of the final matching
  // ---------------------------------------------------------------------------
  port_vec_t in_granted;
  port_vec_t out_granted;
  logic      any_grant;
  logic      output_twice;
  logic      input_both;
  logic      views_differ;
  logic      idle_wrong;

  always_comb begin
    out_granted  = '0;
    output_twice = 1'b0;
    input_both   = 1'b0;
    views_differ = 1'b0;
    idle_wrong   = 1'b0;

    // Input view
    for (int input_port = 0; input_port < PORTS; input_port++) begin
      lx_in_grant_t grant;
      grant                  = merge_all_in_grant[input_port];
      in_granted[input_port] = grant.uc[0].valid || (grant.mc_served != '0);
      if (grant.uc[0].valid && (grant.mc_served != '0)) begin
        input_both = 1'b1;
      end
      if (merge_all_idle[input_port] == in_granted[input_port]) begin
        idle_wrong = 1'b1;
      end
      for (int output_port = 0; output_port < PORTS; output_port++) begin
        logic claims;
        claims = grant.mc_served[output_port]
                 || (grant.uc[0].valid && (grant.uc[0].port == PORT_W'(output_port)));
        if (claims) begin
          if (out_granted[output_port]) begin
            output_twice = 1'b1;
          end
          out_granted[output_port] = 1'b1;
        end
      end
      if (grant.uc[0].valid && (32'(grant.uc[0].port) >= PORTS)) begin
        views_differ = 1'b1;
      end
    end

    // Output view against the input view
    for (int output_port = 0; output_port < PORTS; output_port++) begin
      lx_out_grant_t out_grant;
      lx_in_grant_t  source_grant;
      out_grant    = merge_all_out_grant[output_port];
      source_grant = merge_all_in_grant[out_grant.source];
      if (out_grant.valid != out_granted[output_port]) begin
        views_differ = 1'b1;
      end
      if (out_grant.valid) begin
        if (32'(out_grant.source) >= PORTS) begin
          views_differ = 1'b1;
        end else if (out_grant.mc && !source_grant.mc_served[output_port]) begin
          views_differ = 1'b1;
        end else if (!out_grant.mc && !(source_grant.uc[0].valid
                                        && (source_grant.uc[0].port == PORT_W'(output_port)))) begin
          views_differ = 1'b1;
        end
      end
    end

    any_grant = (in_granted != '0) || (out_granted != '0);
  end

  // ---------------------------------------------------------------------------
  // Conflicts and consistency
  // ---------------------------------------------------------------------------
  a_output_once :
  assert property (@(posedge clk) disable iff (!rst_n) !output_twice);

  a_input_one_kind :
  assert property (@(posedge clk) disable iff (!rst_n) !input_both);

  a_views_agree :
  assert property (@(posedge clk) disable iff (!rst_n) !views_differ);

  a_idle_vector :
  assert property (@(posedge clk) disable iff (!rst_n) !idle_wrong);

  // ---------------------------------------------------------------------------
  // Reference merge
  // ---------------------------------------------------------------------------
  // Formed from the inputs of the merge cycle in the order of the slot ratio
  // rule, one side after the other.
  lx_in_grant_t [PORTS-1:0] in_grant_expected;

  always_comb begin
    port_vec_t [PORTS-1:0] mc_eligible;
    port_vec_t             uc_eligible;
    port_vec_t             mc_input_used;
    port_vec_t             mc_output_used;
    port_vec_t             uc_input_used;
    port_vec_t             uc_output_used;

    mc_input_used  = '0;
    mc_output_used = '0;
    uc_input_used  = '0;
    uc_output_used = '0;
    for (int input_port = 0; input_port < PORTS; input_port++) begin
      uc_eligible[input_port] = owns_slot && ucm_merge_match[input_port].valid
          && (32'(ucm_merge_match[input_port].port) < PORTS) && cred_all_in_mask[input_port]
          && cred_all_out_mask[ucm_merge_match[input_port].port];
      for (int output_port = 0; output_port < PORTS; output_port++) begin
        mc_eligible[output_port][input_port] = owns_slot
            && mcsel_merge_grant[output_port][input_port]
            && cred_all_in_mask[input_port] && cred_all_out_mask[output_port];
        if (mc_eligible[output_port][input_port]) begin
          mc_input_used[input_port]   = 1'b1;
          mc_output_used[output_port] = 1'b1;
        end
      end
      if (uc_eligible[input_port]) begin
        uc_input_used[input_port] = 1'b1;
        uc_output_used[ucm_merge_match[input_port].port] = 1'b1;
      end
    end

    for (int input_port = 0; input_port < PORTS; input_port++) begin
      logic uc_stands;
      uc_stands = uc_eligible[input_port] && (!mc_first || (!mc_input_used[input_port]
          && !mc_output_used[ucm_merge_match[input_port].port]));
      in_grant_expected[input_port].mc_subslot = '0;
      in_grant_expected[input_port].uc[1] = '0;
      in_grant_expected[input_port].uc[0] = uc_stands ? ucm_merge_match[input_port] : '0;
      for (int output_port = 0; output_port < PORTS; output_port++) begin
        in_grant_expected[input_port].mc_served[output_port] =
            mc_eligible[output_port][input_port] && (mc_first
            || (!uc_input_used[input_port] && !uc_output_used[output_port]));
      end
    end
  end

  a_reference_merge :
  assert property (@(posedge clk) disable iff (!rst_n) merge_cycle |=> merge_all_in_grant == $past(
      in_grant_expected
  ));

  // ---------------------------------------------------------------------------
  // Eligibility, seen against the masks of the merge cycle
  // ---------------------------------------------------------------------------
  a_inputs_eligible :
  assert property (@(posedge clk) disable iff (!rst_n) merge_cycle |=> (in_granted & ~$past(
      cred_all_in_mask
  )) == '0);

  a_outputs_eligible :
  assert property (@(posedge clk) disable iff (!rst_n) merge_cycle |=> (out_granted & ~$past(
      cred_all_out_mask
  )) == '0);

  // ---------------------------------------------------------------------------
  // Empty matchings and timing
  // ---------------------------------------------------------------------------
  a_no_grant_stopped :
  assert property (@(posedge clk) disable iff (!rst_n) !merge_all_info.valid |-> !any_grant);

  a_valid_while_running :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_all_info.valid |-> slot_all_timebase.running);

  a_empty_grants_nothing :
  assert property (@(posedge clk) disable iff (!rst_n) !merge_all_info.owns_slot |-> !any_grant);

  a_valid_stays :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_all_info.valid |=> merge_all_info.valid);

  a_data_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_all_info.valid |-> merge_all_info.data_slot - merge_all_info.slot
                               inside {[SLOT_W'(1 + DELAY_MIN) : SLOT_W'(1 + DELAY_MAX)]});

  a_merge_edge_only :
  assert property (@(posedge clk) disable iff (!rst_n) !merge_cycle |=> $stable(
      merge_all_info
  ) && $stable(
      merge_all_in_grant
  ) && $stable(
      merge_all_out_grant
  ) && $stable(
      merge_all_idle
  ));

  a_delay_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_cycle |-> slot_all_delay >= DELAY_W'(DELAY_MIN));

  // ---------------------------------------------------------------------------
  // Data slot ownership
  // ---------------------------------------------------------------------------
  // The highest data slot owned or reserved so far is kept here from the
  // final matching, one cycle after each merge. Every data slot is taken at
  // most once, and a reserved data slot is never owned.
  logic  merge_seen_q;
  logic  taken_any_q;
  slot_t taken_q;
  slot_t meant_distance;
  slot_t reserved_distance;
  logic  meant_above;
  logic  reserved_above;

  assign meant_distance = merge_all_info.data_slot - taken_q;
  assign reserved_distance = merge_csr_reserved - taken_q;
  assign meant_above = !taken_any_q || ((meant_distance != '0) && !meant_distance[SLOT_W-1]);
  assign reserved_above    = !taken_any_q
                             || ((reserved_distance != '0) && !reserved_distance[SLOT_W-1]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merge_seen_q <= 1'b0;
      taken_any_q  <= 1'b0;
      taken_q      <= '0;
    end else begin
      merge_seen_q <= merge_cycle;
      if (merge_seen_q && (merge_all_info.owns_slot || reserve)) begin
        taken_any_q <= 1'b1;
        taken_q     <= reserve ? merge_csr_reserved : merge_all_info.data_slot;
      end
    end
  end

  a_owned_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_seen_q && merge_all_info.owns_slot |-> meant_above);

  a_empty_only_when_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_seen_q && !merge_all_info.owns_slot && !reserve |-> !meant_above);

  a_reserve_owns_nothing :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_seen_q && reserve |-> !merge_all_info.owns_slot);

  // x0 is the data slot that the matching is meant for, or the first one above
  // every data slot taken before it
  a_reserved_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_seen_q && reserve |->
      reserved_above && (merge_csr_reserved == (meant_above ? merge_all_info.data_slot
                                                            : taken_q + SLOT_W'(1))));

  // ---------------------------------------------------------------------------
  // Stage strobes and configuration copy
  // ---------------------------------------------------------------------------
  a_ratio_strobe :
  assert property (@(posedge clk) disable iff (!rst_n)
      ratio_enable_q == (slot_all_timebase.running && slot_all_timebase.start));

  a_plan_strobe :
  assert property (@(posedge clk) disable iff (!rst_n)
      plan_enable_q == (slot_all_timebase.running
                        && (slot_all_timebase.cycle == CYCLE_W'(PLAN_CYCLE))));

  a_merge_strobe :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_strobe_q == {STROBE_COPIES{merge_cycle}});

  a_mc_slots_reset :
  assert property (@(posedge clk) disable iff (!rst_n) !armed_q |-> mc_slots_q == CFG_RESET.mc_slots);

  a_mc_slots_copy :
  assert property (@(posedge clk) disable iff (!rst_n) armed_q |-> mc_slots_q == $past(
      csr_all_cfg_ahead.mc_slots
  ));

endmodule

bind lx_merge lx_merge_chk u_lx_merge_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .slot_all_timebase  (slot_all_timebase),
    .slot_all_delay     (slot_all_delay),
    .ucm_merge_match    (ucm_merge_match),
    .mcsel_merge_grant  (mcsel_merge_grant),
    .cred_all_in_mask   (cred_all_in_mask),
    .cred_all_out_mask  (cred_all_out_mask),
    .owns_slot          (owns_slot_q),
    .mc_first           (mc_first_q),
    .merge_all_info     (merge_all_info),
    .merge_all_in_grant (merge_all_in_grant),
    .merge_all_out_grant(merge_all_out_grant),
    .merge_all_idle     (merge_all_idle),
    .csr_all_cfg_ahead  (csr_all_cfg_ahead),
    .ratio_enable_q     (ratio_enable_q),
    .plan_enable_q      (plan_enable_q),
    .merge_strobe_q     (merge_strobe_q),
    .mc_slots_q         (mc_slots_q),
    .reserve            (reserve_q),
    .merge_csr_reserved (merge_csr_reserved)
);
