// =============================================================================
// lx_mcsel_rank_reset_miter.sv : lx_mcsel against its mutated copy
// =============================================================================

module lx_mcsel_rank_reset_miter
  import lx_pkg::*;
(
    input logic                       clk,
    input logic                       start_request,
    input logic           [      1:0] length_choice,
    input lx_cfg_t                    cfg,
    input lx_mc_request_t [PORTS-1:0] request
);

  // ---------------------------------------------------------------------------
  // Timebase and both copies
  // ---------------------------------------------------------------------------
  // No input assumption is needed beyond the timebase, because every reader
  // of rank works in c4 or later of a running slot and rank loads in c3.
  logic                     rst_n;
  lx_timebase_t             timebase;
  port_vec_t    [PORTS-1:0] gold_grant;
  port_vec_t    [PORTS-1:0] mutant_grant;

  lx_formal_timebase u_timebase (
      .clk          (clk),
      .start_request(start_request),
      .length_choice(length_choice),
      .rst_n        (rst_n),
      .timebase     (timebase)
  );

  lx_mcsel u_gold (
      .clk               (clk),
      .rst_n             (rst_n),
      .slot_all_timebase (timebase),
      .csr_all_cfg       (cfg),
      .mcib_mcsel_request(request),
      .mcsel_merge_grant (gold_grant)
  );

  lx_mcsel_mutant u_mutant (
      .clk               (clk),
      .rst_n             (rst_n),
      .slot_all_timebase (timebase),
      .csr_all_cfg       (cfg),
      .mcib_mcsel_request(request),
      .mcsel_merge_grant (mutant_grant)
  );

  // Set at the edge that ends the first rank stage after reset
  logic ranked_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ranked_q <= 1'b0;
    end else if (u_gold.rank_stage) begin
      ranked_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs and state equal
  // ---------------------------------------------------------------------------
  always_comb begin
    if (rst_n) begin
      assert (gold_grant == mutant_grant);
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
