// =============================================================================
// lx_merge_place.sv : multicast placement of one output
// =============================================================================

// Kept whole so that technology mapping sees one output at a time, because
// the flat merge at 64 ports reconverged over every input and output and
// stalled ABC.
(* keep_hierarchy *)
module lx_merge_place
  import lx_pkg::*;
(
    input  logic                     fixed,
    input  logic                     second_enable,
    input  port_vec_t [SUBSLOTS-1:0] pick,
    input  port_vec_t [SUBSLOTS-1:0] allowed,
    output port_vec_t [SUBSLOTS-1:0] keep,
    output logic      [SUBSLOTS-1:0] kept,
    output port_t     [SUBSLOTS-1:0] source
);

  // A pick fits a matching when the matching allows its pair. Fixed keeps
  // pick k in matching k. Otherwise the first fitting placement stands, in
  // the order (0 to 0, 1 to 1), (0 to 1, 1 to 0), 0 to 0, 0 to 1, 1 to 0,
  // 1 to 1.
  logic  [SUBSLOTS-1:0][SUBSLOTS-1:0] fit;
  logic  [SUBSLOTS-1:0][SUBSLOTS-1:0] choice;
  logic                               pair_straight;
  logic                               pair_swapped;
  port_t [SUBSLOTS-1:0]               pick_index;

  always_comb begin
    for (int pick_number = 0; pick_number < SUBSLOTS; pick_number++) begin
      pick_index[pick_number] = one_hot_index(pick[pick_number]);
      for (int matching = 0; matching < SUBSLOTS; matching++) begin
        fit[pick_number][matching] = |(pick[pick_number] & allowed[matching]);
      end
    end
    pair_straight = fit[0][0] && fit[1][1];
    pair_swapped = !pair_straight && fit[0][1] && fit[1][0];

    choice[0][0] = fixed || !pair_swapped;
    choice[0][1] = !fixed && (pair_swapped || !fit[0][0]);
    choice[1][0] = second_enable && !fixed && (pair_swapped || (!fit[0][0] && !fit[0][1]));
    choice[1][1] = second_enable
        && (fixed || pair_straight || (!fit[0][0] && !fit[0][1] && !fit[1][0]));

    for (int matching = 0; matching < SUBSLOTS; matching++) begin
      keep[matching]   = '0;
      kept[matching]   = 1'b0;
      source[matching] = '0;
      for (int pick_number = 0; pick_number < SUBSLOTS; pick_number++) begin
        if (choice[pick_number][matching]) begin
          keep[matching] = keep[matching] | (pick[pick_number] & allowed[matching]);
        end
        if (choice[pick_number][matching] && fit[pick_number][matching]) begin
          kept[matching]   = 1'b1;
          source[matching] = source[matching] | pick_index[pick_number];
        end
      end
    end
  end

endmodule
