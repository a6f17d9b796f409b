// =============================================================================
// lx_merge_view.sv : consistency of the final matching views
// =============================================================================

module lx_merge_view
  import lx_pkg::*;
(
    input  logic                                    speedup,
    input  lx_in_grant_t  [   PORTS-1:0]            merge_all_in_grant,
    input  lx_out_grant_t [SUBSLOTS-1:0][PORTS-1:0] merge_all_out_grant,
    input  port_vec_t     [SUBSLOTS-1:0]            merge_all_idle,
    output port_vec_t     [SUBSLOTS-1:0]            in_granted,
    output port_vec_t     [SUBSLOTS-1:0]            out_granted,
    output logic                                    any_grant,
    output logic                                    output_twice,
    output logic                                    input_both,
    output logic                                    views_differ,
    output logic                                    subslot_wrong,
    output logic                                    union_wrong,
    output logic                                    copy_twice,
    output logic                                    idle_wrong
);

  // The output view names the sub-slot of every grant. Each grant of the input
  // view must appear there exactly once, from its own input. The idle vector is
  // checked against the input view alone, where normal mode sends multicast in
  // sub-slot 0 only.
  port_vec_t [SUBSLOTS-1:0] mc_sent;

  always_comb begin
    output_twice  = 1'b0;
    input_both    = 1'b0;
    views_differ  = 1'b0;
    subslot_wrong = 1'b0;
    union_wrong   = 1'b0;
    copy_twice    = 1'b0;
    idle_wrong    = 1'b0;
    mc_sent       = '0;

    // Output view against the input view
    for (int subslot = 0; subslot < SUBSLOTS; subslot++) begin
      for (int output_port = 0; output_port < PORTS; output_port++) begin
        lx_out_grant_t out_grant;
        logic          source_unicast;
        logic          source_served;
        out_grant = merge_all_out_grant[subslot][output_port];
        source_unicast = merge_all_in_grant[out_grant.source].uc[subslot].valid
                         && (merge_all_in_grant[out_grant.source].uc[subslot].port
                             == PORT_W'(output_port));
        source_served = merge_all_in_grant[out_grant.source].mc_served[output_port];
        out_granted[subslot][output_port] = out_grant.valid;
        if (out_grant.valid) begin
          if (32'(out_grant.source) >= PORTS) begin
            views_differ = 1'b1;
          end else if (out_grant.mc) begin
            mc_sent[subslot][out_grant.source] = 1'b1;
            if (!source_served) begin
              views_differ = 1'b1;
            end
          end else if (!source_unicast) begin
            views_differ = 1'b1;
          end
        end
      end
    end

    // Input view against the output view
    for (int input_port = 0; input_port < PORTS; input_port++) begin
      lx_in_grant_t grant;
      grant = merge_all_in_grant[input_port];
      for (int subslot = 0; subslot < SUBSLOTS; subslot++) begin
        lx_out_grant_t unicast_entry;
        port_t         uc_port;
        uc_port = grant.uc[subslot].port;
        unicast_entry = '{valid: 1'b1, mc: 1'b0, source: PORT_W'(input_port)};
        in_granted[subslot][input_port] = grant.uc[subslot].valid || mc_sent[subslot][input_port];
        if (grant.uc[subslot].valid && mc_sent[subslot][input_port]) begin
          input_both = 1'b1;
        end
        if (grant.uc[subslot].valid) begin
          if (32'(uc_port) >= PORTS) begin
            views_differ = 1'b1;
          end else if (merge_all_out_grant[subslot][uc_port] != unicast_entry) begin
            output_twice = 1'b1;
          end
        end
        if (grant.mc_subslot[subslot] != (speedup && mc_sent[subslot][input_port])) begin
          subslot_wrong = 1'b1;
        end
        if (merge_all_idle[subslot][input_port] == (grant.uc[subslot].valid || (speedup ?
            grant.mc_subslot[subslot] : (subslot == 0) && (grant.mc_served != '0)))) begin
          idle_wrong = 1'b1;
        end
      end

      // Every multicast copy is sent in exactly one sub-slot
      for (int output_port = 0; output_port < PORTS; output_port++) begin
        logic [SUBSLOTS-1:0] copies;
        for (int subslot = 0; subslot < SUBSLOTS; subslot++) begin
          lx_out_grant_t out_grant;
          out_grant = merge_all_out_grant[subslot][output_port];
          copies[subslot] = out_grant.valid && out_grant.mc
                            && (out_grant.source == PORT_W'(input_port));
        end
        if (grant.mc_served[output_port] != (copies != '0)) begin
          union_wrong = 1'b1;
        end
        if (copies == '1) begin
          copy_twice = 1'b1;
        end
      end
    end

    any_grant = (in_granted != '0) || (out_granted != '0) || (merge_all_in_grant != '0);
  end

endmodule
