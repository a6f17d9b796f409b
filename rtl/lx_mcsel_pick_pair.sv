// =============================================================================
// lx_mcsel_pick_pair.sv : two least ranks and two-place pick per output
// =============================================================================

module lx_mcsel_pick_pair
  import lx_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 tree_stage,
    input  logic                                 root_stage,
    input  logic                                 weighted_stage,
    input  logic                                 pick_stage,
    input  port_vec_t                            column,
    input  logic      [   PORTS-1:0][PORT_W-1:0] rank,
    input  logic                                 second_eligible,
    input  port_vec_t                            rank_weighted,
    input  port_vec_t                            pointer_after,
    output logic                                 root_valid,
    output logic      [  PORT_W-1:0]             root_rank,
    output logic                                 second_valid,
    output logic      [  PORT_W-1:0]             second_rank,
    output port_vec_t [SUBSLOTS-1:0]             grant
);

  // Tree of least and second-least keys, all levels but the last in c4 and
  // the last in c5. A build of BRANCHES ports or fewer keeps two levels.
  localparam int unsigned BRANCHES = 4;
  localparam int unsigned BRANCH_W = $clog2(BRANCHES);
  localparam int unsigned LEVELS = (PORTS > BRANCHES) ? (PORT_W + BRANCH_W - 1) / BRANCH_W : 2;
  localparam int unsigned LEAVES = 1 << (BRANCH_W * LEVELS);
  localparam int unsigned INDEX_W = BRANCH_W * LEVELS;

  typedef struct packed {
    logic               valid;
    logic [PORT_W-1:0]  rank;
    logic [INDEX_W-1:0] index;
  } key_t;

  typedef struct packed {
    key_t least;
    key_t second;
  } pair_t;

  // ---------------------------------------------------------------------------
  // Node functions
  // ---------------------------------------------------------------------------
  // The index of a key only rides along
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic precedes(input key_t first, input key_t second);
    return first.valid && (!second.valid || (first.rank < second.rank));
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Of equal keys the one on the lower branch wins, so exactly one is chosen
  function automatic logic [BRANCHES-1:0] least_branch(input key_t [BRANCHES-1:0] key);
    logic [BRANCHES-1:0] wins;
    for (int candidate = 0; candidate < BRANCHES; candidate++) begin
      wins[candidate] = 1'b1;
      for (int other = 0; other < BRANCHES; other++) begin
        if (other < candidate) begin
          wins[candidate] = wins[candidate] && precedes(key[candidate], key[other]);
        end else if (other > candidate) begin
          wins[candidate] = wins[candidate] && !precedes(key[other], key[candidate]);
        end
      end
    end
    return wins;
  endfunction

  function automatic key_t chosen_key(input key_t [BRANCHES-1:0] key,
                                      input logic [BRANCHES-1:0] select);
    key_t chosen;
    chosen = '0;
    for (int branch = 0; branch < BRANCHES; branch++) begin
      chosen = chosen | (key[branch] & {$bits(key_t) {select[branch]}});
    end
    return chosen;
  endfunction

  // The second least of a node is the least of the other branches' least keys
  // and the winner's own second. The candidates are formed beside the least,
  // so a level only adds one select to the depth of the plain tree.
  function automatic pair_t merged_pair(input pair_t [BRANCHES-1:0] branch);
    key_t  [BRANCHES-1:0] least;
    logic  [BRANCHES-1:0] wins;
    pair_t                merged;

    for (int index = 0; index < BRANCHES; index++) begin
      least[index] = branch[index].least;
    end
    wins          = least_branch(least);
    merged.least  = chosen_key(least, wins);
    merged.second = '0;
    for (int winner = 0; winner < BRANCHES; winner++) begin
      key_t [BRANCHES-1:0] rest;
      rest = least;
      rest[winner] = branch[winner].second;
      merged.second = merged.second |
          (chosen_key(rest, least_branch(rest)) & {$bits(key_t) {wins[winner]}});
    end
    return merged;
  endfunction

  function automatic port_vec_t index_onehot(input logic [INDEX_W-1:0] index);
    port_vec_t onehot;
    for (int input_port = 0; input_port < PORTS; input_port++) begin
      onehot[input_port] = index == INDEX_W'(input_port);
    end
    return onehot;
  endfunction

  // First and second set bit, from one prefix scan that counts to two
  function automatic logic [1:0][PORTS-1:0] lowest_two(input port_vec_t vector);
    port_vec_t                  one_below;
    port_vec_t                  two_below;
    logic      [1:0][PORTS-1:0] found;
    one_below = vector << 1;
    two_below = '0;
    for (int shift = 1; shift < PORTS; shift = shift << 1) begin
      two_below = two_below | (two_below << shift) | (one_below & (one_below << shift));
      one_below = one_below | (one_below << shift);
    end
    found[0] = vector & ~one_below;
    found[1] = vector & one_below & ~two_below;
    return found;
  endfunction

  // ---------------------------------------------------------------------------
  // Lower levels (c4)
  // ---------------------------------------------------------------------------
  pair_t [  LEAVES-1:0] leaves;
  pair_t [BRANCHES-1:0] partial;
  pair_t [BRANCHES-1:0] partial_q;

  always_comb begin
    leaves = '0;
    for (int leaf = 0; leaf < PORTS; leaf++) begin
      leaves[leaf].least.valid = column[leaf];
      leaves[leaf].least.rank  = rank[leaf];
      leaves[leaf].least.index = INDEX_W'(leaf);
    end
  end

  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    localparam int unsigned NODES = LEAVES >> (BRANCH_W * (level + 1));

    pair_t [BRANCHES*NODES-1:0] pairs;
    pair_t [         NODES-1:0] merged;

    if (level == 0) begin : g_leaves
      assign pairs = leaves;
    end else if (level == LEVELS - 1) begin : g_root
      assign pairs = partial_q;
    end else begin : g_inner
      assign pairs = g_level[level-1].merged;
    end

    for (genvar node = 0; node < NODES; node++) begin : g_node
      assign merged[node] = merged_pair(pairs[BRANCHES*node+:BRANCHES]);
    end
  end

  assign partial = g_level[LEVELS-2].merged;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      partial_q <= '0;
    end else if (tree_stage) begin
      partial_q <= partial;
    end
  end

  // ---------------------------------------------------------------------------
  // Roots (c5)
  // ---------------------------------------------------------------------------
  // An output without sub-slot 1 eligibility has one place, so its second key
  // is dropped here and takes no part in the effective ranks or the pick.
  pair_t root;
  key_t  second_kept;
  key_t  least_q;
  key_t  second_q;

  assign root = g_level[LEVELS-1].merged[0];

  always_comb begin
    second_kept       = root.second;
    second_kept.valid = root.second.valid && second_eligible;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      least_q  <= '0;
      second_q <= '0;
    end else if (root_stage) begin
      least_q  <= root.least;
      second_q <= second_kept;
    end
  end

  assign root_valid   = least_q.valid;
  assign root_rank    = least_q.rank;
  assign second_valid = second_q.valid;
  assign second_rank  = second_q.rank;

  // ---------------------------------------------------------------------------
  // Weighted places (c8)
  // ---------------------------------------------------------------------------
  // The weighted least leaves the round-robin candidates here, so the pick
  // needs no compare against it.
  logic      [(1<<PORT_W)-1:0] weighted_padded;
  logic                        least_weighted;
  logic                        second_weighted;
  port_vec_t                   candidates;
  logic                        least_weighted_q;
  logic                        second_weighted_q;
  port_vec_t                   candidates_q;

  assign weighted_padded = (1 << PORT_W)'(rank_weighted);
  assign least_weighted  = least_q.valid && weighted_padded[least_q.rank];
  assign second_weighted = second_q.valid && weighted_padded[second_q.rank];
  assign candidates      = least_weighted ? (column & ~index_onehot(least_q.index)) : column;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      least_weighted_q  <= 1'b0;
      second_weighted_q <= 1'b0;
      candidates_q      <= '0;
    end else if (weighted_stage) begin
      least_weighted_q  <= least_weighted;
      second_weighted_q <= second_weighted;
      candidates_q      <= candidates;
    end
  end

  // ---------------------------------------------------------------------------
  // Round robin and places (c9)
  // ---------------------------------------------------------------------------
  // Candidates after the OPI come first, then the rest from the lowest input.
  // With exactly one candidate after the OPI the next place goes to the lowest
  // candidate, which lies at or below the OPI unless it is that same one.
  port_vec_t                           after;
  logic      [         1:0][PORTS-1:0] after_places;
  logic      [         1:0][PORTS-1:0] wrap_places;
  port_vec_t                           round_robin_first;
  port_vec_t                           round_robin_second;
  port_vec_t [SUBSLOTS-1:0]            place;
  port_vec_t [SUBSLOTS-1:0]            grant_q;

  assign after        = candidates_q & pointer_after;
  assign after_places = lowest_two(after);
  assign wrap_places  = lowest_two(candidates_q);

  always_comb begin
    round_robin_first = (after != '0) ? after_places[0] : wrap_places[0];
    if (after_places[1] != '0) begin
      round_robin_second = after_places[1];
    end else if (after != '0) begin
      round_robin_second = wrap_places[0] & ~pointer_after;
    end else begin
      round_robin_second = wrap_places[1];
    end

    place[0] = least_weighted_q ? index_onehot(least_q.index) : round_robin_first;
    if (!second_q.valid) begin
      place[1] = '0;
    end else if (second_weighted_q) begin
      place[1] = index_onehot(second_q.index);
    end else if (least_weighted_q) begin
      place[1] = round_robin_first;
    end else begin
      place[1] = round_robin_second;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_q <= '0;
    end else if (pick_stage) begin
      grant_q <= place;
    end
  end

  assign grant = grant_q;

endmodule
