// =============================================================================
// lx_mcsel_rank_reset_miter.sv : lx_mcsel against its mutated copy
// =============================================================================

module lx_mcsel_rank_reset_miter
  import lx_pkg::*;
(
    input logic                       clk,
    input logic                       start_request,
    input logic           [      1:0] length_choice,
    input lx_cfg_t                    cfg_ahead,
    input lx_mc_request_t [PORTS-1:0] request
);

  // ---------------------------------------------------------------------------
  // Timebase and both copies
  // ---------------------------------------------------------------------------
  // No input assumption is needed beyond the timebase, because every reader
  // of rank works in c4 or later of a running slot and rank loads in c3.
  logic                     rst_n;
  lx_timebase_t             timebase;
  lx_timebase_t             ahead;
  port_vec_t    [PORTS-1:0] gold_grant;
  port_vec_t    [PORTS-1:0] mutant_grant;

  lx_formal_timebase u_timebase (
      .clk          (clk),
      .start_request(start_request),
      .length_choice(length_choice),
      .rst_n        (rst_n),
      .timebase     (timebase),
      .ahead        (ahead)
  );

  lx_mcsel u_gold (
      .clk               (clk),
      .rst_n             (rst_n),
      .slot_all_ahead    (ahead),
      .csr_all_cfg_ahead (cfg_ahead),
      .mcib_mcsel_request(request),
      .mcsel_merge_grant (gold_grant)
  );

  lx_mcsel_mutant u_mutant (
      .clk               (clk),
      .rst_n             (rst_n),
      .slot_all_ahead    (ahead),
      .csr_all_cfg_ahead (cfg_ahead),
      .mcib_mcsel_request(request),
      .mcsel_merge_grant (mutant_grant)
  );

  // Set at the edge that ends the first rank stage after reset
  logic ranked_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ranked_q <= 1'b0;
    end else if (u_gold.rank_stage_q) begin
      ranked_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs and state equal
  // ---------------------------------------------------------------------------
  // The strobes of both copies follow the timebase
  function automatic logic at_cycle(input int unsigned stage_cycle);
    return timebase.running && (timebase.cycle == cycle_t'(stage_cycle));
  endfunction

  always_comb begin
    if (rst_n) begin
      assert (u_gold.boundary_stage_q == (timebase.running && timebase.start));
      assert (u_gold.pointer_stage_q == at_cycle(1));
      assert (u_gold.compare_stage_q == {STROBE_COPIES{at_cycle(2)}});
      assert (u_gold.rank_stage_q == at_cycle(3));
      assert (u_gold.tree_stage_q == {STROBE_COPIES{at_cycle(4)}});
      assert (u_gold.root_stage_q == at_cycle(5));
      assert (u_gold.count_stage_q == at_cycle(6));
      assert (u_gold.window_stage_q == at_cycle(7));
      assert (u_gold.pick_stage_q == {STROBE_COPIES{(MERGE_CYCLE > 8) && at_cycle(8)}});
      assert (u_mutant.boundary_stage_q == u_gold.boundary_stage_q);
      assert (u_mutant.pointer_stage_q == u_gold.pointer_stage_q);
      assert (u_mutant.compare_stage_q == u_gold.compare_stage_q);
      assert (u_mutant.rank_stage_q == u_gold.rank_stage_q);
      assert (u_mutant.tree_stage_q == u_gold.tree_stage_q);
      assert (u_mutant.root_stage_q == u_gold.root_stage_q);
      assert (u_mutant.count_stage_q == u_gold.count_stage_q);
      assert (u_mutant.window_stage_q == u_gold.window_stage_q);
      assert (u_mutant.pick_stage_q == u_gold.pick_stage_q);
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (gold_grant == mutant_grant);
      assert (u_gold.mc_j_q == u_mutant.mc_j_q);
      assert (u_gold.started_q == u_mutant.started_q);
      assert (u_gold.rotate_q == u_mutant.rotate_q);
      assert (u_gold.iterations_q == u_mutant.iterations_q);
      assert (u_gold.rotate_above_q == u_mutant.rotate_above_q);
      assert (u_gold.rotate_after_q == u_mutant.rotate_after_q);
      assert (u_gold.u_rank.lower_wins_q == u_mutant.u_rank.lower_wins_q);
      assert (u_gold.u_threshold.effective_q == u_mutant.u_threshold.effective_q);
      assert (u_gold.u_threshold.rank_weighted == u_mutant.u_threshold.rank_weighted);
      assert (u_gold.u_threshold.threshold_q == u_mutant.u_threshold.threshold_q);
      assert (u_gold.u_threshold.pointer_after == u_mutant.u_threshold.pointer_after);
    end
  end

  // The mutated rank may differ only until its first load, and no reader
  // works before then.
  always_comb begin
    if (rst_n) begin
      if (ranked_q) begin
        assert (u_gold.rank == u_mutant.rank);
      end else begin
        assert (u_gold.rank == '0);
        assert (!timebase.running || (timebase.cycle <= CYCLE_W'(3)));
      end
    end
  end

  for (genvar output_port = 0; output_port < PORTS; output_port++) begin : g_pick
    always_comb begin
      if (rst_n) begin
        assert (u_gold.g_pick[output_port].u_pick.partial_q
                == u_mutant.g_pick[output_port].u_pick.partial_q);
        assert (u_gold.g_pick[output_port].u_pick.root_q == u_mutant.g_pick[output_port].u_pick.root_q);
        assert (u_gold.g_pick[output_port].u_pick.weighted_q
                == u_mutant.g_pick[output_port].u_pick.weighted_q);
        assert (u_gold.g_pick[output_port].u_pick.early_index_q
                == u_mutant.g_pick[output_port].u_pick.early_index_q);
        assert (u_gold.g_pick[output_port].u_pick.early_valid_q
                == u_mutant.g_pick[output_port].u_pick.early_valid_q);
      end
    end
  end

endmodule
