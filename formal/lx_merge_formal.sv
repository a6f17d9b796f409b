// =============================================================================
// lx_merge_formal.sv : lx_merge proof harness
// =============================================================================

// Each assertion below is also a concurrent assertion of lx_merge_chk, which
// runs in simulation:
//   output_one_source  a_output_once
//   input_one_kind     a_input_one_kind
//   ratio_strobe       a_ratio_strobe
//   plan_strobe        a_plan_strobe
//   merge_strobe       a_merge_strobe
//   mc_slots_copy      a_mc_slots_copy
//   owned_once         a_owned_once
//   empty_when_taken   a_empty_only_when_taken
//   reserve_empty      a_reserve_owns_nothing
//   reserved_slot      a_reserved_slot

module lx_merge_formal
  import lx_pkg::*;
(
    input logic                       clk,
    input logic                       start_request,
    input logic         [        1:0] length_choice,
    input lx_cfg_t                    cfg_ahead_in,
    input logic         [DELAY_W-1:0] delay_in,
    input logic                       rise_ahead_in,
    input lx_uc_match_t [  PORTS-1:0] match_in,
    input port_vec_t    [  PORTS-1:0] mc_grant_in,
    input port_vec_t                  in_mask_in,
    input port_vec_t                  out_mask_in,
    input port_vec_t                  live_in
);

  logic                         rst_n;
  lx_timebase_t                 timebase;
  lx_timebase_t                 ahead;
  lx_match_info_t               info;
  lx_in_grant_t   [  PORTS-1:0] in_grant;
  lx_out_grant_t  [  PORTS-1:0] out_grant;
  port_vec_t                    idle;
  port_vec_t                    live;
  slot_t                        reserved;
  lx_cfg_t                      cfg_q;
  logic           [DELAY_W-1:0] delay_q;
  logic                         merge_cycle;

  lx_formal_timebase u_timebase (
      .clk          (clk),
      .start_request(start_request),
      .length_choice(length_choice),
      .rst_n        (rst_n),
      .timebase     (timebase),
      .ahead        (ahead)
  );

  lx_merge u_merge (
      .clk                 (clk),
      .rst_n               (rst_n),
      .slot_all_timebase   (timebase),
      .slot_all_ahead      (ahead),
      .csr_all_cfg_ahead   (cfg_ahead_in),
      .slot_all_delay      (delay_in),
      .csr_merge_rise_ahead(rise_ahead_in),
      .ucm_merge_match     (match_in),
      .mcsel_merge_grant   (mc_grant_in),
      .cred_all_in_mask    (in_mask_in),
      .cred_all_out_mask   (out_mask_in),
      .crx_all_live        (live_in),
      .merge_all_info      (info),
      .merge_all_in_grant  (in_grant),
      .merge_all_out_grant (out_grant),
      .merge_all_idle      (idle),
      .merge_all_live      (live),
      .merge_csr_reserved  (reserved)
  );

  // ---------------------------------------------------------------------------
  // Input constraints
  // ---------------------------------------------------------------------------
  assign merge_cycle = timebase.running && (timebase.cycle == CYCLE_W'(MERGE_CYCLE));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_q <= CFG_RESET;
    end else begin
      cfg_q <= cfg_ahead_in;
    end
  end

  always_ff @(posedge clk) begin
    delay_q <= delay_in;
  end

  // Registers and D(m) change only at a boundary, so the next configuration
  // differs from the active one only before a start cycle. At the merge the
  // unicast pairs form a matching and each multicast column is one-hot or
  // empty.
  always_comb begin
    if (rst_n && !ahead.start) begin
      assume (cfg_ahead_in == cfg_q);
    end
    if (rst_n && !timebase.start) begin
      assume (delay_in == delay_q);
    end
    if (rst_n) begin
      assume (delay_in >= DELAY_W'(DELAY_MIN));
    end
    for (int output_port = 0; output_port < PORTS; output_port++) begin
      if (rst_n && merge_cycle) begin
        assume ((mc_grant_in[output_port] & (mc_grant_in[output_port] - 1'b1)) == '0);
      end
    end
    for (int first = 0; first < PORTS; first++) begin
      for (int second = first + 1; second < PORTS; second++) begin
        if (rst_n && merge_cycle && match_in[first].valid && match_in[second].valid) begin
          assume (match_in[first].port != match_in[second].port);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Final matching properties
  // ---------------------------------------------------------------------------
  port_vec_t [PORTS-1:0] claims;

  always_comb begin
    for (int output_port = 0; output_port < PORTS; output_port++) begin
      for (int input_port = 0; input_port < PORTS; input_port++) begin
        claims[output_port][input_port] = in_grant[input_port].mc_served[output_port]
            || (in_grant[input_port].uc[0].valid
                && (in_grant[input_port].uc[0].port == PORT_W'(output_port)));
      end
    end
  end

  for (genvar port = 0; port < PORTS; port++) begin : g_port
    always_comb begin
      if (rst_n) begin
        output_one_source : assert ((claims[port] & (claims[port] - 1'b1)) == '0);
        input_one_kind : assert (!(in_grant[port].uc[0].valid && (in_grant[port].mc_served != '0)));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Data slot ownership
  // ---------------------------------------------------------------------------
  // The highest data slot owned or reserved is kept from the plan of each
  // matching and taken at its merge. A CFG_LEAD rise may come at any boundary.
  logic  taken_any_q;
  slot_t taken_q;
  slot_t meant_distance;
  slot_t reserved_distance;
  logic  meant_above;
  logic  reserved_above;

  assign meant_distance = u_merge.data_slot_q - taken_q;
  assign reserved_distance = reserved - taken_q;
  assign meant_above = !taken_any_q || ((meant_distance != '0) && !meant_distance[SLOT_W-1]);
  assign reserved_above    = !taken_any_q
                             || ((reserved_distance != '0) && !reserved_distance[SLOT_W-1]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_any_q <= 1'b0;
      taken_q     <= '0;
    end else if (merge_cycle && (u_merge.owns_slot_q || u_merge.reserve_q)) begin
      taken_any_q <= 1'b1;
      taken_q     <= u_merge.reserve_q ? reserved : u_merge.data_slot_q;
    end
  end

  always_comb begin
    if (rst_n) begin
      taken_link :
      assert (taken_any_q == u_merge.owned_any_q
                           && (!taken_any_q || taken_q == u_merge.highest_owned_q));
    end
    if (rst_n && merge_cycle) begin
      owned_once : assert (!u_merge.owns_slot_q || meant_above);
      empty_when_taken : assert (u_merge.owns_slot_q || u_merge.reserve_q || !meant_above);
      reserve_empty : assert (!u_merge.reserve_q || !u_merge.owns_slot_q);
      reserved_slot :
      assert (!u_merge.reserve_q || (reserved_above && (reserved == (meant_above ?
          u_merge.data_slot_q : taken_q + SLOT_W'(1)))));
    end
  end

  // ---------------------------------------------------------------------------
  // Stage strobes and configuration copy
  // ---------------------------------------------------------------------------
  always_comb begin
    if (rst_n) begin
      ratio_strobe : assert (u_merge.ratio_enable_q == (timebase.running && timebase.start));
      plan_strobe :
      assert (u_merge.plan_enable_q == (timebase.running && (timebase.cycle == CYCLE_W'(1))));
      merge_strobe : assert (u_merge.merge_strobe_q == {STROBE_COPIES{merge_cycle}});
      mc_slots_copy : assert (u_merge.mc_slots_q == cfg_q.mc_slots);
    end
  end

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  // A final matching that mixes both kinds must be reachable, so that the
  // proof is not vacuous.
  always_comb begin
    if (rst_n && info.valid) begin
      mixed_matching : cover (in_grant[0].uc[0].valid && (in_grant[1].mc_served != '0));
    end
    if (rst_n && merge_cycle) begin
      reserve_above_meant : cover (u_merge.reserve_q && !meant_above);
    end
  end

endmodule
