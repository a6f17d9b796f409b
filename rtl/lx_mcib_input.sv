// =============================================================================
// lx_mcib_input.sv : multicast queue, HOL residue, age and weight
// =============================================================================

module lx_mcib_input
  import lx_pkg::*;
(
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      boundary_stage,
    input  logic                                      commit_stage,
    input  logic                                      weight_stage,
    input  port_vec_t                                 out_enable,
    input  logic           [WEIGHT_COEFFICIENT_W-1:0] weight_a,
    input  logic           [WEIGHT_COEFFICIENT_W-1:0] weight_f,
    input  logic                                      update_restart,
    input  lx_announce_t                              update_announce,
    input  port_vec_t                                 served,
    input  logic                                      in_eligible,
    input  port_vec_t                                 out_mask,
    output lx_mc_request_t                            request,
    output lx_mc_status_t                             status,
    output logic                                      announce_drop
);

  localparam int unsigned WAIT_DEPTH = MC_QUEUE_DEPTH - 1;
  localparam int unsigned WAIT_COUNT_W = $clog2(WAIT_DEPTH + 1);
  localparam int unsigned MISSING_PARTS = 4;
  localparam int unsigned SLICE_W = (PORTS + MISSING_PARTS - 1) / MISSING_PARTS;

  typedef logic [MISSING_PARTS-1:0][FANOUT_W-1:0] missing_parts_t;

  // A queued cell carries the count of outputs missing from its bitmap, so
  // that a promote loads the HOL count without a popcount behind the retire.
  typedef struct packed {
    logic [MC_SEQ_W-1:0] seq;
    class_t              cls;
    port_vec_t           bitmap;
    logic [FANOUT_W-1:0] missing;
  } cell_t;

  typedef struct packed {
    logic                valid;
    logic [MC_SEQ_W-1:0] seq;
    class_t              cls;
    port_vec_t           residue;
    logic [AGE_W-1:0]    age;
  } hol_t;

  // ---------------------------------------------------------------------------
  // Queue state
  // ---------------------------------------------------------------------------
  hol_t                              hol_q;
  hol_t                              hol_d;
  missing_parts_t                    hol_missing_q;
  missing_parts_t                    hol_missing_d;
  cell_t          [  WAIT_DEPTH-1:0] wait_q;
  cell_t          [  WAIT_DEPTH-1:0] wait_d;
  logic           [WAIT_COUNT_W-1:0] wait_count_q;
  logic           [WAIT_COUNT_W-1:0] wait_count_d;
  logic           [    MC_SEQ_W-1:0] expected_seq_q;
  logic           [    MC_SEQ_W-1:0] expected_seq_d;

  // ---------------------------------------------------------------------------
  // Missing-output count
  // ---------------------------------------------------------------------------
  // PORTS - fanout is the number of outputs missing from the residue. Counts
  // are summed flat, which synthesis maps to a carry-save tree, because the
  // adder tree of lx_mc_popcount is slower at 64 ports.
  function automatic logic [FANOUT_W-1:0] count_missing(port_vec_t residue);
    logic [FANOUT_W-1:0] count;
    count = '0;
    for (int port = 0; port < PORTS; port++) begin
      count = count + FANOUT_W'(!residue[port]);
    end
    return count;
  endfunction

  // The HOL count is held as one partial count per slice of SLICE_W outputs
  // and summed at c1. The count of a cell that stays HOL then waits at c0 only
  // for a slice popcount behind the served outputs, which arrive from the
  // final matching register of lx_merge.
  function automatic missing_parts_t count_missing_parts(port_vec_t residue);
    missing_parts_t parts;
    parts = '0;
    for (int port = 0; port < PORTS; port++) begin
      parts[port/SLICE_W] = parts[port/SLICE_W] + FANOUT_W'(!residue[port]);
    end
    return parts;
  endfunction

  function automatic missing_parts_t whole_missing(logic [FANOUT_W-1:0] count);
    missing_parts_t parts;
    parts    = '0;
    parts[0] = count;
    return parts;
  endfunction

  // ---------------------------------------------------------------------------
  // Residue, retire and promote for the final matching
  // ---------------------------------------------------------------------------
  port_vec_t                         residue_left;
  logic                              retire;
  logic           [       AGE_W-1:0] age_stepped;
  missing_parts_t                    left_missing;
  missing_parts_t                    step_missing;
  hol_t                              step_hol;
  cell_t          [  WAIT_DEPTH-1:0] step_wait;
  logic           [WAIT_COUNT_W-1:0] step_wait_count;
  logic           [    MC_SEQ_W-1:0] step_expected_seq;
  logic                              queue_room;
  logic                              accept;
  cell_t                             announced_cell;

  assign residue_left = hol_q.valid ? (hol_q.residue & ~served & out_enable) : '0;
  assign retire = hol_q.valid && (residue_left == '0);
  assign age_stepped = (hol_q.age != AGE_W'(AGE_MAX)) ? hol_q.age + 1'b1 : hol_q.age;

  // Counted without the valid gate, because this count is taken only while
  // the HOL is valid. The retire compare runs beside it and only selects.
  assign left_missing = count_missing_parts(hol_q.residue & ~served & out_enable);

  assign announced_cell = '{
          seq: update_announce.seq,
          cls: update_announce.cls,
          bitmap: update_announce.bitmap,
          missing: count_missing(update_announce.bitmap)
      };

  always_comb begin
    step_hol          = hol_q;
    step_missing      = hol_missing_q;
    step_wait         = wait_q;
    step_wait_count   = wait_count_q;
    step_expected_seq = expected_seq_q;

    // Restart, retire or aging
    if (update_restart) begin
      step_hol          = '0;
      step_missing      = whole_missing(FANOUT_W'(PORTS));
      step_wait_count   = '0;
      step_expected_seq = '0;
    end else if (retire) begin
      step_hol     = '0;
      step_missing = whole_missing(FANOUT_W'(PORTS));
      if (wait_count_q != '0) begin
        step_hol.valid   = 1'b1;
        step_hol.seq     = wait_q[0].seq;
        step_hol.cls     = wait_q[0].cls;
        step_hol.residue = wait_q[0].bitmap;
        step_missing     = whole_missing(wait_q[0].missing);
        step_wait_count  = wait_count_q - 1'b1;
      end
      for (int entry = 0; entry < WAIT_DEPTH - 1; entry++) begin
        step_wait[entry] = wait_q[entry+1];
      end
    end else if (hol_q.valid) begin
      step_hol.residue = residue_left;
      step_hol.age     = age_stepped;
      step_missing     = left_missing;
    end
  end

  // ---------------------------------------------------------------------------
  // Announce
  // ---------------------------------------------------------------------------
  assign queue_room = !(step_hol.valid && (step_wait_count == WAIT_COUNT_W'(WAIT_DEPTH)));
  assign accept = update_announce.valid && (update_announce.seq == step_expected_seq) && queue_room;

  always_comb begin
    hol_d          = step_hol;
    hol_missing_d  = step_missing;
    wait_d         = step_wait;
    wait_count_d   = step_wait_count;
    expected_seq_d = step_expected_seq;

    // New cell to HOL or queue
    if (accept) begin
      expected_seq_d = step_expected_seq + 1'b1;
      if (!step_hol.valid) begin
        hol_d.valid   = 1'b1;
        hol_d.seq     = announced_cell.seq;
        hol_d.cls     = announced_cell.cls;
        hol_d.residue = announced_cell.bitmap;
        hol_d.age     = '0;
        hol_missing_d = whole_missing(announced_cell.missing);
      end else begin
        wait_d[step_wait_count] = announced_cell;
        wait_count_d            = step_wait_count + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hol_q          <= '0;
      hol_missing_q  <= whole_missing(FANOUT_W'(PORTS));
      wait_q         <= '0;
      wait_count_q   <= '0;
      expected_seq_q <= '0;
      announce_drop  <= 1'b0;
    end else begin
      if (commit_stage) begin
        hol_q          <= hol_d;
        hol_missing_q  <= hol_missing_d;
        wait_q         <= wait_d;
        wait_count_q   <= wait_count_d;
        expected_seq_q <= expected_seq_d;
      end
      announce_drop <= commit_stage && update_announce.valid && !accept;
    end
  end

  // ---------------------------------------------------------------------------
  // Status of the matching just merged
  // ---------------------------------------------------------------------------
  always_comb begin
    status              = '0;
    status.hol_valid    = hol_q.valid;
    status.expected_seq = expected_seq_d;
    if (hol_q.valid) begin
      status.cls          = hol_q.cls;
      status.hol_seq      = hol_q.seq;
      status.residue_left = residue_left;
      status.retire       = retire;
    end
  end

  // ---------------------------------------------------------------------------
  // Age term (c0)
  // ---------------------------------------------------------------------------
  // Form the product anew at every boundary, because a commit can change
  // WEIGHT_A while a cell waits at HOL. Both products are formed ahead, so the
  // stage decode and the served outputs only select and stay off the multiplier.
  logic                age_kept;
  logic [WEIGHT_W-1:0] age_product;
  logic [WEIGHT_W-1:0] age_product_stepped;
  logic [WEIGHT_W-1:0] age_term_q;

  assign age_kept    = hol_q.valid && !retire && !update_restart;
  assign age_product = WEIGHT_W'(weight_a) * WEIGHT_W'(hol_q.age);
  assign age_product_stepped = WEIGHT_W'(weight_a) * WEIGHT_W'(age_stepped);

  // An empty HOL holds age 0, so its product is 0 without a select.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_term_q <= '0;
    end else if (boundary_stage) begin
      if (!commit_stage) begin
        age_term_q <= age_product;
      end else begin
        age_term_q <= age_kept ? age_product_stepped : '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Valid, request row and weight (c1)
  // ---------------------------------------------------------------------------
  // The missing count of the HOL is held from c0, so the fanout term is a
  // short sum and one narrow product and needs no subtractor.
  localparam int unsigned FANOUT_TERM_W = WEIGHT_COEFFICIENT_W + FANOUT_W;

  port_vec_t                     request_row;
  logic      [     FANOUT_W-1:0] missing_sum;
  logic      [FANOUT_TERM_W-1:0] fanout_term;
  logic      [     WEIGHT_W-1:0] weight;

  assign request_row = hol_q.residue & out_mask;

  always_comb begin
    missing_sum = '0;
    for (int part = 0; part < MISSING_PARTS; part++) begin
      missing_sum = missing_sum + hol_missing_q[part];
    end
  end

  // Weight of the HOL cell
  assign fanout_term = FANOUT_TERM_W'(weight_f) * FANOUT_TERM_W'(missing_sum);
  assign weight      = age_term_q + WEIGHT_W'(fanout_term);

  // Request to lx_mcsel
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request <= '0;
    end else if (weight_stage) begin
      request.valid   <= in_eligible && hol_q.valid && (request_row != '0);
      request.request <= request_row;
      request.weight  <= weight;
    end
  end

endmodule
