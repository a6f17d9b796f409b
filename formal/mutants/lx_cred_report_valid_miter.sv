// =============================================================================
// lx_cred_report_valid_miter.sv : lx_cred against its mutated copy
// =============================================================================

module lx_cred_report_valid_miter
  import lx_pkg::*;
(
    input logic                                     clk,
    input logic                                     start_request,
    input logic           [         1:0]            length_choice,
    input lx_cfg_t                                  cfg_ahead,
    input lx_update_t     [   PORTS-1:0]            update,
    input port_vec_t                                live,
    input lx_match_info_t                           info,
    input lx_out_grant_t  [SUBSLOTS-1:0][PORTS-1:0] out_grant
);

  // ---------------------------------------------------------------------------
  // Timebase and both copies
  // ---------------------------------------------------------------------------
  logic                          rst_n;
  lx_timebase_t                  timebase;
  lx_timebase_t                  ahead;
  port_vec_t                     gold_in_mask;
  port_vec_t                     gold_out_mask;
  port_vec_t                     gold_out_mask_second;
  logic         [1:0][PORTS-1:0] gold_event;
  port_vec_t                     mutant_in_mask;
  port_vec_t                     mutant_out_mask;
  port_vec_t                     mutant_out_mask_second;
  logic         [1:0][PORTS-1:0] mutant_event;

  lx_formal_timebase u_timebase (
      .clk          (clk),
      .start_request(start_request),
      .length_choice(length_choice),
      .rst_n        (rst_n),
      .timebase     (timebase),
      .ahead        (ahead)
  );

  lx_cred u_gold (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .slot_all_ahead          (ahead),
      .csr_all_cfg_ahead       (cfg_ahead),
      .crx_all_update          (update),
      .crx_all_live            (live),
      .merge_all_info          (info),
      .merge_all_out_grant     (out_grant),
      .cred_all_in_mask        (gold_in_mask),
      .cred_all_out_mask       (gold_out_mask),
      .cred_all_out_mask_second(gold_out_mask_second),
      .cred_csr_event          (gold_event)
  );

  lx_cred_mutant u_mutant (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .slot_all_ahead          (ahead),
      .csr_all_cfg_ahead       (cfg_ahead),
      .crx_all_update          (update),
      .crx_all_live            (live),
      .merge_all_info          (info),
      .merge_all_out_grant     (out_grant),
      .cred_all_in_mask        (mutant_in_mask),
      .cred_all_out_mask       (mutant_out_mask),
      .cred_all_out_mask_second(mutant_out_mask_second),
      .cred_csr_event          (mutant_event)
  );

  // ---------------------------------------------------------------------------
  // Input assumptions
  // ---------------------------------------------------------------------------
  // Set at the edge that ends b(0), the first credit capture after reset
  logic seen_start_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_start_q <= 1'b0;
    end else if (timebase.running && timebase.start) begin
      seen_start_q <= 1'b1;
    end
  end

  // Interface specification, section 19.3: the final matching registers hold
  // an empty matching with valid 0 until M(0) is merged in slot 0.
  always_comb begin
    if (!seen_start_q) begin
      assume (!info.valid);
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs and state equal
  // ---------------------------------------------------------------------------
  // The strobes of both copies follow the timebase, which the first-capture
  // invariants below rely on.
  always_comb begin
    if (rst_n) begin
      assert (u_gold.capture_q == {STROBE_COPIES{timebase.running && timebase.start}});
      assert (u_gold.window_enable == (timebase.running && (timebase.cycle == CYCLE_W'(1))));
      assert (u_gold.count_enable == (timebase.running && (timebase.cycle == CYCLE_W'(2))));
      assert (u_gold.balance_enable == (timebase.running && (timebase.cycle == CYCLE_W'(3))));
      assert (u_gold.capture_q == u_mutant.capture_q);
      assert (u_gold.window_enable == u_mutant.window_enable);
      assert (u_gold.count_enable == u_mutant.count_enable);
      assert (u_gold.balance_enable == u_mutant.balance_enable);
      assert (u_gold.enable_q == u_mutant.enable_q);
      assert (u_gold.speedup_q == u_mutant.speedup_q);
      assert (u_gold.in_enable_q == u_mutant.in_enable_q);
      assert (u_gold.out_enable_q == u_mutant.out_enable_q);
      assert (gold_in_mask == mutant_in_mask);
      assert (gold_out_mask == mutant_out_mask);
      assert (gold_out_mask_second == mutant_out_mask_second);
      assert (gold_event == mutant_event);
      assert (u_gold.highest_q == u_mutant.highest_q);
      assert (u_gold.report_free_q == u_mutant.report_free_q);
      assert (u_gold.report_tag_q == u_mutant.report_tag_q);
      assert (u_gold.in_mask_q == u_mutant.in_mask_q);
      assert (u_gold.out_mask_q == u_mutant.out_mask_q);
      assert (u_gold.out_mask_second_q == u_mutant.out_mask_second_q);
      assert (u_gold.drop_event_q == u_mutant.drop_event_q);
      assert (u_gold.clip_event_q == u_mutant.clip_event_q);
    end
  end

  // The mutated report_valid_q may differ only until the first capture, while
  // the report that it qualifies still holds its reset value.
  always_comb begin
    if (rst_n) begin
      if (seen_start_q) begin
        assert (u_gold.report_valid_q == u_mutant.report_valid_q);
      end else begin
        assert (u_gold.report_valid_q == '0);
        assert (u_gold.report_free_q == '0);
        assert (u_gold.report_tag_q == '0);
        assert (u_gold.highest_q == '0);
        assert (!timebase.running || timebase.start);
      end
    end
  end

  for (genvar output_port = 0; output_port < PORTS; output_port++) begin : g_output
    always_comb begin
      if (rst_n) begin
        assert (u_gold.g_output[output_port].history_q == u_mutant.g_output[output_port].history_q);
        assert (u_gold.g_output[output_port].history_twice_q
                == u_mutant.g_output[output_port].history_twice_q);
        assert (u_gold.credit_q[output_port] == u_mutant.credit_q[output_port]);
        assert (u_gold.g_output[output_port].window_q == u_mutant.g_output[output_port].window_q);
        assert (u_gold.g_output[output_port].window_twice_q
                == u_mutant.g_output[output_port].window_twice_q);
        assert (u_gold.g_output[output_port].grants_q == u_mutant.g_output[output_port].grants_q);
        assert (u_gold.g_output[output_port].balance_q == u_mutant.g_output[output_port].balance_q);
        assert (u_gold.g_output[output_port].balance_less_q
                == u_mutant.g_output[output_port].balance_less_q);
        assert (u_gold.g_output[output_port].balance_less_two_q
                == u_mutant.g_output[output_port].balance_less_two_q);
        if (!seen_start_q) begin
          assert (u_gold.g_output[output_port].balance_q == '0);
          assert (u_gold.credit_q[output_port] == '0);
        end
      end
    end
  end

endmodule
