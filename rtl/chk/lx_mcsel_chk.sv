// =============================================================================
// lx_mcsel_chk.sv : multicast selector assertions
// =============================================================================

module lx_mcsel_chk
  import lx_pkg::*;
(
    input logic                                      clk,
    // The disable condition samples the asynchronous reset of the design
    /* verilator lint_off SYNCASYNCNET */
    input logic                                      rst_n,
    /* verilator lint_on SYNCASYNCNET */
    // The slot number is not needed
    /* verilator lint_off UNUSEDSIGNAL */
    input lx_timebase_t                              slot_all_timebase,
    /* verilator lint_on UNUSEDSIGNAL */
    input lx_mc_request_t [   PORTS-1:0]             mcib_mcsel_request,
    input port_vec_t      [   PORTS-1:0]             mcsel_merge_grant,
    input logic           [   PORTS-1:0][PORT_W-1:0] rank,
    input logic           [FANOUT_W-1:0]             valid_count,
    input logic           [  MC_J_W-1:0]             iterations_q
);

  logic merge_cycle;

  assign merge_cycle = slot_all_timebase.running &&
      (slot_all_timebase.cycle == CYCLE_W'(MERGE_CYCLE));

  // ---------------------------------------------------------------------------
  // Ranks of valid inputs
  // ---------------------------------------------------------------------------
  port_vec_t          request_valid;
  logic        [64:0] rank_seen;
  logic        [64:0] rank_expected;
  int unsigned        valid_total;

  always_comb begin
    rank_seen   = '0;
    valid_total = 0;
    for (int port = 0; port < PORTS; port++) begin
      request_valid[port] = mcib_mcsel_request[port].valid;
      if (mcib_mcsel_request[port].valid) begin
        rank_seen[7'(rank[port])] = 1'b1;
        valid_total++;
      end
    end
    rank_expected = (65'(1) << valid_total) - 1'b1;
  end

  valid_count_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_cycle |-> 32'(valid_count) == valid_total);

  ranks_distinct_below_valid_count :
  assert property (@(posedge clk) disable iff (!rst_n) merge_cycle |-> rank_seen == rank_expected);

  // ---------------------------------------------------------------------------
  // Grants per output
  // ---------------------------------------------------------------------------
  for (genvar output_port = 0; output_port < PORTS; output_port++) begin : g_output
    port_vec_t              column;
    logic                   weighted_exists;
    logic      [PORT_W-1:0] least_rank;
    port_vec_t              least_input;

    always_comb begin
      weighted_exists = 1'b0;
      least_rank      = '0;
      least_input     = '0;
      for (int input_port = 0; input_port < PORTS; input_port++) begin
        column[input_port] = request_valid[input_port] &&
            mcib_mcsel_request[input_port].request[output_port];
        if (column[input_port] && (MC_J_W'(rank[input_port]) < iterations_q) &&
            (!weighted_exists || (rank[input_port] < least_rank))) begin
          weighted_exists         = 1'b1;
          least_rank              = rank[input_port];
          least_input             = '0;
          least_input[input_port] = 1'b1;
        end
      end
    end

    one_input_per_output :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(mcsel_merge_grant[output_port]));

    grant_is_valid_request :
    assert property (@(posedge clk) disable iff (!rst_n)
        merge_cycle |-> (mcsel_merge_grant[output_port] & ~column) == '0);

    requested_output_granted :
    assert property (@(posedge clk) disable iff (!rst_n)
        merge_cycle && (column != '0) |-> mcsel_merge_grant[output_port] != '0);

    weighted_stage_takes_least_rank :
    assert property (@(posedge clk) disable iff (!rst_n)
        merge_cycle && weighted_exists |-> mcsel_merge_grant[output_port] == least_input);
  end

endmodule

bind lx_mcsel lx_mcsel_chk u_lx_mcsel_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .slot_all_timebase (slot_all_timebase),
    .mcib_mcsel_request(mcib_mcsel_request),
    .mcsel_merge_grant (mcsel_merge_grant),
    .rank              (rank),
    .valid_count       (valid_count),
    .iterations_q      (iterations_q)
);
