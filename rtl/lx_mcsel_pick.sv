// =============================================================================
// lx_mcsel_pick.sv : least-rank root and final pick per output
// =============================================================================

module lx_mcsel_pick
  import lx_pkg::*;
#(
    parameter bit GRANT_REGISTERED = 1'b1
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               tree_stage,
    input  logic                               root_stage,
    input  logic                               weighted_stage,
    input  logic                               pick_stage,
    input  port_vec_t                          column,
    input  logic      [ PORTS-1:0][PORT_W-1:0] rank,
    input  port_vec_t                          rank_weighted,
    input  port_vec_t                          pointer_after,
    output logic                               root_valid,
    output logic      [PORT_W-1:0]             root_rank,
    output port_vec_t                          grant
);

  // Minimum tree, all levels but the last in c4 and the last in c5. The c4
  // register needs a level below the root, so a build of BRANCHES ports or
  // fewer keeps two levels.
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

  localparam int unsigned KEY_W = $bits(key_t);

  // ---------------------------------------------------------------------------
  // Lower levels (c4)
  // ---------------------------------------------------------------------------
  // The index of a key only rides along
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic precedes(input key_t first, input key_t second);
    return first.valid && (!second.valid || (first.rank < second.rank));
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Each node takes the least of its branch keys. Of equal keys the one on the
  // lower branch wins, so exactly one branch select is set.
  key_t [  LEAVES-1:0] leaves;
  key_t [BRANCHES-1:0] partial;
  key_t [BRANCHES-1:0] partial_q;

  always_comb begin
    leaves = '0;
    for (int leaf = 0; leaf < PORTS; leaf++) begin
      leaves[leaf].valid = column[leaf];
      leaves[leaf].rank  = rank[leaf];
      leaves[leaf].index = INDEX_W'(leaf);
    end
  end

  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    localparam int unsigned NODES = LEAVES >> (BRANCH_W * (level + 1));

    key_t [BRANCHES*NODES-1:0] keys;
    key_t [         NODES-1:0] least;

    if (level == 0) begin : g_leaves
      assign keys = leaves;
    end else if (level == LEVELS - 1) begin : g_root
      assign keys = partial_q;
    end else begin : g_inner
      assign keys = g_level[level-1].least;
    end

    for (genvar node = 0; node < NODES; node++) begin : g_node
      key_t [BRANCHES-1:0] branch;
      logic [BRANCHES-1:0] wins;
      key_t                chosen;

      assign branch = keys[BRANCHES*node+:BRANCHES];

      always_comb begin
        chosen = '0;
        for (int candidate = 0; candidate < BRANCHES; candidate++) begin
          wins[candidate] = 1'b1;
          for (int other = 0; other < BRANCHES; other++) begin
            if (other < candidate) begin
              wins[candidate] = wins[candidate] && precedes(branch[candidate], branch[other]);
            end else if (other > candidate) begin
              wins[candidate] = wins[candidate] && !precedes(branch[other], branch[candidate]);
            end
          end
          chosen = chosen | (branch[candidate] & {KEY_W{wins[candidate]}});
        end
      end

      assign least[node] = chosen;
    end
  end

  assign partial = g_level[LEVELS-2].least;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      partial_q <= '0;
    end else if (tree_stage) begin
      partial_q <= partial;
    end
  end

  // ---------------------------------------------------------------------------
  // Root (c5)
  // ---------------------------------------------------------------------------
  // The root key also leaves unregistered, because the effective ranks of
  // every output are gathered in the same cycle.
  key_t root;
  key_t root_q;

  assign root       = g_level[LEVELS-1].least[0];
  assign root_valid = root.valid;
  assign root_rank  = root.rank;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      root_q <= '0;
    end else if (root_stage) begin
      root_q <= root;
    end
  end

  // ---------------------------------------------------------------------------
  // Weighted stage and early pick (c7)
  // ---------------------------------------------------------------------------
  // Ranks of a non-power-of-two build are looked up in a padded vector
  logic  [(1<<PORT_W)-1:0] weighted_padded;
  logic                    weighted_d;
  logic                    weighted_q;
  port_t                   early_index_d;
  port_t                   early_index_q;
  logic                    early_valid_q;

  assign weighted_padded = (1 << PORT_W)'(rank_weighted);
  assign weighted_d      = root_q.valid && weighted_padded[root_q.rank];

  // The early pick is the weighted winner, or else the lowest requester, which
  // the round robin takes when no requester lies after the OPI. Neither needs
  // the window.
  assign early_index_d   = weighted_d ? PORT_W'(root_q.index) : one_hot_index(lowest_set(column));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      weighted_q    <= 1'b0;
      early_index_q <= '0;
      early_valid_q <= 1'b0;
    end else if (weighted_stage) begin
      weighted_q    <= weighted_d;
      early_index_q <= early_index_d;
      early_valid_q <= weighted_d || (column != '0);
    end
  end

  // ---------------------------------------------------------------------------
  // Round robin and final pick (c8)
  // ---------------------------------------------------------------------------
  port_vec_t column_after;
  port_vec_t early_pick;
  port_vec_t round_robin;
  port_vec_t pick;

  always_comb begin
    for (int input_port = 0; input_port < PORTS; input_port++) begin
      early_pick[input_port] = early_valid_q && (early_index_q == PORT_W'(input_port));
    end
  end

  assign column_after = column & pointer_after;
  assign round_robin  = lowest_set(column_after);

  // Where the merge comes after c8 it reads the pick from the grant register.
  // At S = 10 the pick and the merge share c8, so the window arrives
  // unregistered in c7 and the round-robin search is registered at the end of
  // c7 beside the early pick. Only the select is left to the merge cycle.
  if (GRANT_REGISTERED) begin : g_grant_register
    port_vec_t grant_q;

    assign pick = (!weighted_q && (column_after != '0)) ? round_robin : early_pick;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        grant_q <= '0;
      end else if (pick_stage) begin
        grant_q <= pick;
      end
    end

    assign grant = grant_q;
  end else begin : g_round_robin_register
    port_vec_t round_robin_q;
    logic      requester_after_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        round_robin_q     <= '0;
        requester_after_q <= 1'b0;
      end else if (pick_stage) begin
        round_robin_q     <= round_robin;
        requester_after_q <= column_after != '0;
      end
    end

    assign pick  = (!weighted_q && requester_after_q) ? round_robin_q : early_pick;
    assign grant = pick;
  end

endmodule
