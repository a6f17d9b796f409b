// =============================================================================
// lx_merge_ref.sv : reference merge for checker and proof
// =============================================================================

module lx_merge_ref
  import lx_pkg::*;
(
    input  logic                                    owns_slot,
    input  logic                                    mc_first,
    input  logic                                    speedup,
    input  logic                                    place_always,
    input  lx_uc_match_t  [SUBSLOTS-1:0][PORTS-1:0] ucm_merge_match,
    input  port_vec_t     [SUBSLOTS-1:0][PORTS-1:0] mcsel_merge_grant,
    input  port_vec_t     [SUBSLOTS-1:0]            in_ok,
    input  port_vec_t     [SUBSLOTS-1:0]            out_ok,
    output lx_in_grant_t  [   PORTS-1:0]            in_grant_expected,
    output lx_out_grant_t [SUBSLOTS-1:0][PORTS-1:0] out_grant_expected,
    output port_vec_t     [SUBSLOTS-1:0]            idle_expected
);

  // Sub-slot of each pick in the placements, in order of preference. NONE
  // leaves the pick out. Placement runs in unicast-first slots, and in every
  // slot where place_always is set (planes in speedup mode).
  localparam int PLACEMENTS = 6;
  localparam int NONE = -1;
  localparam int FIRST_PICK[PLACEMENTS] = '{0, 1, 0, 1, NONE, NONE};
  localparam int SECOND_PICK[PLACEMENTS] = '{1, 0, NONE, NONE, 0, 1};

  // Formed in the order of the slot ratio rule, one side after the other
  always_comb begin
    port_vec_t [SUBSLOTS-1:0]               uc_eligible;
    port_vec_t [SUBSLOTS-1:0]               uc_input_used;
    port_vec_t [SUBSLOTS-1:0]               uc_output_used;
    port_vec_t [SUBSLOTS-1:0]               mc_input_used;
    port_vec_t [SUBSLOTS-1:0]               mc_output_used;
    port_vec_t [SUBSLOTS-1:0][   PORTS-1:0] mc_eligible;
    port_vec_t [SUBSLOTS-1:0][   PORTS-1:0] mc_placed;
    port_vec_t [SUBSLOTS-1:0]               uc_stands;
    logic      [SUBSLOTS-1:0]               found;
    port_t     [SUBSLOTS-1:0]               source;
    logic      [SUBSLOTS-1:0][SUBSLOTS-1:0] fits;
    logic                                   done;
    logic                                   first_fits;
    logic                                   second_fits;
    port_t                                  uc_port;

    found          = '0;
    source         = '0;
    fits           = '0;
    done           = 1'b0;
    first_fits     = 1'b0;
    second_fits    = 1'b0;
    uc_port        = '0;

    // Eligible pairs of each sub-slot
    uc_input_used  = '0;
    uc_output_used = '0;
    mc_input_used  = '0;
    mc_output_used = '0;
    for (int subslot = 0; subslot < SUBSLOTS; subslot++) begin
      for (int input_port = 0; input_port < PORTS; input_port++) begin
        uc_port = ucm_merge_match[subslot][input_port].port;
        uc_eligible[subslot][input_port] = owns_slot && ucm_merge_match[subslot][input_port].valid
            && (32'(uc_port) < PORTS) && in_ok[subslot][input_port] && out_ok[subslot][uc_port];
        if (uc_eligible[subslot][input_port]) begin
          uc_input_used[subslot][input_port] = 1'b1;
          uc_output_used[subslot][uc_port]   = 1'b1;
        end
        for (int output_port = 0; output_port < PORTS; output_port++) begin
          mc_eligible[subslot][output_port][input_port] = owns_slot
              && mcsel_merge_grant[subslot][output_port][input_port]
              && in_ok[subslot][input_port] && out_ok[subslot][output_port];
        end
      end
    end

    // Multicast-first: picks keep their sub-slots (or are placed where
    // place_always is set), unicast takes what is left.
    // Unicast-first: unicast stands, each output places its picks around it.
    mc_placed = '0;
    uc_stands = '0;
    if (mc_first && !place_always) begin
      mc_placed = mc_eligible;
    end else begin
      for (int output_port = 0; output_port < PORTS; output_port++) begin
        for (int pick = 0; pick < SUBSLOTS; pick++) begin
          found[pick]  = 1'b0;
          source[pick] = '0;
          for (int input_port = 0; input_port < PORTS; input_port++) begin
            if (mcsel_merge_grant[pick][output_port][input_port]) begin
              found[pick]  = 1'b1;
              source[pick] = PORT_W'(input_port);
            end
          end
        end
        found[1] = found[1] && speedup;

        for (int pick = 0; pick < SUBSLOTS; pick++) begin
          for (int subslot = 0; subslot < SUBSLOTS; subslot++) begin
            fits[pick][subslot] = found[pick] && owns_slot && in_ok[subslot][source[pick]]
                && out_ok[subslot][output_port]
                && (mc_first || (!uc_output_used[subslot][output_port]
                                 && !uc_input_used[subslot][source[pick]]));
          end
        end

        done = 1'b0;
        for (int placement = 0; placement < PLACEMENTS; placement++) begin
          first_fits  = (FIRST_PICK[placement] == NONE) || fits[0][FIRST_PICK[placement]];
          second_fits = (SECOND_PICK[placement] == NONE) || fits[1][SECOND_PICK[placement]];
          if (!done && first_fits && second_fits) begin
            done = 1'b1;
            if (FIRST_PICK[placement] != NONE) begin
              mc_placed[FIRST_PICK[placement]][output_port][source[0]] = 1'b1;
            end
            if (SECOND_PICK[placement] != NONE) begin
              mc_placed[SECOND_PICK[placement]][output_port][source[1]] = 1'b1;
            end
          end
        end
      end
    end

    // Ports that the multicast grants take, per sub-slot
    for (int subslot = 0; subslot < SUBSLOTS; subslot++) begin
      for (int output_port = 0; output_port < PORTS; output_port++) begin
        for (int input_port = 0; input_port < PORTS; input_port++) begin
          if (mc_placed[subslot][output_port][input_port]) begin
            mc_input_used[subslot][input_port]   = 1'b1;
            mc_output_used[subslot][output_port] = 1'b1;
          end
        end
      end
    end

    if (mc_first) begin
      for (int subslot = 0; subslot < SUBSLOTS; subslot++) begin
        for (int input_port = 0; input_port < PORTS; input_port++) begin
          uc_stands[subslot][input_port] = uc_eligible[subslot][input_port]
              && !mc_input_used[subslot][input_port]
              && !mc_output_used[subslot][ucm_merge_match[subslot][input_port].port];
        end
      end
    end else begin
      uc_stands = uc_eligible;
    end

    // Both views of the result
    in_grant_expected  = '0;
    out_grant_expected = '0;
    idle_expected      = '1;
    for (int subslot = 0; subslot < SUBSLOTS; subslot++) begin
      for (int input_port = 0; input_port < PORTS; input_port++) begin
        if (uc_stands[subslot][input_port]) begin
          uc_port = ucm_merge_match[subslot][input_port].port;
          in_grant_expected[input_port].uc[subslot] = ucm_merge_match[subslot][input_port];
          out_grant_expected[subslot][uc_port] = '{
              valid: 1'b1,
              mc: 1'b0,
              source: PORT_W'(input_port)
          };
          idle_expected[subslot][input_port] = 1'b0;
        end
        for (int output_port = 0; output_port < PORTS; output_port++) begin
          if (mc_placed[subslot][output_port][input_port]) begin
            in_grant_expected[input_port].mc_served[output_port] = 1'b1;
            in_grant_expected[input_port].mc_subslot[subslot] = speedup;
            out_grant_expected[subslot][output_port] = '{
                valid: 1'b1,
                mc: 1'b1,
                source: PORT_W'(input_port)
            };
            idle_expected[subslot][input_port] = 1'b0;
          end
        end
      end
    end
  end

endmodule
