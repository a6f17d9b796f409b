// =============================================================================
// lx_mcib_input_chk.sv : multicast input block assertions
// =============================================================================

module lx_mcib_input_chk
  import lx_pkg::*;
(
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 boundary_stage,
    input logic                                 commit_stage,
    input logic                                 update_restart,
    input logic                                 announce_valid,
    input logic      [            MC_SEQ_W-1:0] announce_seq,
    input logic                                 hol_valid_q,
    input logic      [            MC_SEQ_W-1:0] hol_seq_q,
    input port_vec_t                            residue_q,
    input logic      [            FANOUT_W-1:0] missing_sum,
    input logic      [               AGE_W-1:0] age_q,
    input logic      [WEIGHT_COEFFICIENT_W-1:0] weight_a,
    input logic      [            WEIGHT_W-1:0] age_term_q,
    input logic      [                     1:0] wait_count_q,
    input logic      [            MC_SEQ_W-1:0] expected_seq_q,
    input port_vec_t                            residue_left,
    input logic                                 retire,
    input logic                                 accept,
    input logic                                 announce_drop
);

  logic                       stays;
  logic        [WEIGHT_W-1:0] age_term_expected;
  int unsigned                missing_expected;

  assign stays = commit_stage && hol_valid_q && !retire && !update_restart;
  assign age_term_expected = WEIGHT_W'(weight_a) * WEIGHT_W'(age_q);
  assign missing_expected = PORTS - $countones(residue_q);

  // ---------------------------------------------------------------------------
  // Queue
  // ---------------------------------------------------------------------------
  queue_at_most_four :
  assert property (@(posedge clk) disable iff (!rst_n)
      (32'(hol_valid_q) + 32'(wait_count_q)) <= MC_QUEUE_DEPTH);

  waiting_cells_need_hol :
  assert property (@(posedge clk) disable iff (!rst_n) (wait_count_q != '0) |-> hol_valid_q);

  empty_hol_has_no_residue :
  assert property (@(posedge clk) disable iff (!rst_n) !hol_valid_q |-> (residue_q == '0));

  empty_hol_has_no_age :
  assert property (@(posedge clk) disable iff (!rst_n) !hol_valid_q |-> (age_q == '0));

  hol_has_residue :
  assert property (@(posedge clk) disable iff (!rst_n) hol_valid_q |-> (residue_q != '0));

  missing_count_follows_residue :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(missing_sum) == missing_expected);

  state_moves_only_at_commit :
  assert property (@(posedge clk) disable iff (!rst_n) !commit_stage |=> $stable(
      hol_valid_q
  ) && $stable(
      residue_q
  ) && $stable(
      age_q
  ) && $stable(
      wait_count_q
  ) && $stable(
      expected_seq_q
  ));

  // ---------------------------------------------------------------------------
  // Residue, retire and age
  // ---------------------------------------------------------------------------
  retire_when_residue_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      retire == (hol_valid_q && (residue_left == '0)));

  residue_left_within_residue :
  assert property (@(posedge clk) disable iff (!rst_n) (residue_left & ~residue_q) == '0);

  residue_only_shrinks :
  assert property (@(posedge clk) disable iff (!rst_n) stays |=> hol_valid_q && ($past(
      hol_seq_q
  ) == hol_seq_q) && ((residue_q & ~$past(
      residue_q
  )) == '0));

  retired_cell_leaves :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_stage && retire |=> !hol_valid_q || (age_q == '0));

  age_counts_matchings :
  assert property (@(posedge clk) disable iff (!rst_n)
      stays && (age_q != AGE_W'(AGE_MAX)) |=> age_q == $past(
      age_q
  ) + 1'b1);

  age_saturates :
  assert property (@(posedge clk) disable iff (!rst_n)
      stays && (age_q == AGE_W'(AGE_MAX)) |=> age_q == AGE_W'(AGE_MAX));

  // A coefficient changed after the boundary is taken up at the next one
  age_term_follows_age :
  assert property (@(posedge clk) disable iff (!rst_n) boundary_stage ##1 $stable(
      weight_a
  ) |-> age_term_q == age_term_expected);

  // ---------------------------------------------------------------------------
  // Announce
  // ---------------------------------------------------------------------------
  accept_advances_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_stage && accept |=> expected_seq_q == $past(
      announce_seq
  ) + 1'b1);

  accept_needs_announce :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> announce_valid);

  drop_keeps_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_stage && !accept && !update_restart |=> $stable(
      expected_seq_q
  ));

  restart_clears_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_stage && update_restart && !accept |=> (expected_seq_q == '0) && !hol_valid_q);

  drop_event_after_commit :
  assert property (@(posedge clk) disable iff (!rst_n) announce_drop |-> $past(
      commit_stage && announce_valid && !accept
  ));

endmodule

bind lx_mcib_input lx_mcib_input_chk u_lx_mcib_input_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .boundary_stage(boundary_stage),
    .commit_stage  (commit_stage),
    .update_restart(update_restart),
    .announce_valid(update_announce.valid),
    .announce_seq  (update_announce.seq),
    .hol_valid_q   (hol_q.valid),
    .hol_seq_q     (hol_q.seq),
    .residue_q     (hol_q.residue),
    .missing_sum   (missing_sum),
    .age_q         (hol_q.age),
    .weight_a      (weight_a),
    .age_term_q    (age_term_q),
    .wait_count_q  (wait_count_q),
    .expected_seq_q(expected_seq_q),
    .residue_left  (residue_left),
    .retire        (retire),
    .accept        (accept),
    .announce_drop (announce_drop)
);
