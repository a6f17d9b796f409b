// =============================================================================
// lx_voq_chk.sv : VOQ unit assertions
// =============================================================================

module lx_voq_chk
  import lx_pkg::*;
(
    input logic                                          clk,
    input logic                                          rst_n,
    // Only some fields of the timebase and the matching are checked.
    /* verilator lint_off UNUSEDSIGNAL */
    input lx_timebase_t                                  slot_all_timebase,
    input lx_update_t     [        PORTS-1:0]            crx_all_update,
    input lx_match_info_t                                merge_all_info,
    input lx_in_grant_t   [        PORTS-1:0]            merge_all_in_grant,
    /* verilator lint_on UNUSEDSIGNAL */
    input voq_row_t       [        PORTS-1:0]            voq_ucm_request,
    input voq_row_t       [        PORTS-1:0]            voq_ucm_request_second,
    input logic                                          voq_csr_init_busy,
    input logic           [              1:0][PORTS-1:0] voq_csr_event,
    input logic           [         PORT_W:0]            clear_address_q,
    input logic           [STROBE_COPIES-1:0]            history_capture_q,
    input logic                                          history_match_q,
    input logic                                          history_count_q,
    input logic                                          history_value_q
);

  localparam int unsigned CLEAR_LAST = 2 * PORTS - 1;

  // Bank operation slots in schedule order
  localparam int unsigned OP_REFRESH = 3;
  localparam int unsigned OP_SECOND = 4;
  localparam int unsigned OPERATIONS = SPEEDUP_AVAILABLE ? OP_SECOND + 1 : OP_REFRESH + 1;
  localparam int unsigned LAST_CLAMP = 2 * OPERATIONS + 1;

  logic capture;
  logic [PORTS-1:0] field_error;

  assign capture = slot_all_timebase.running && slot_all_timebase.start;

  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      field_error[port] = 1'b0;
      if (crx_all_update[port].valid) begin
        for (int index = 0; index < 2; index++) begin
          if (crx_all_update[port].inc[index].valid
              && ((32'(crx_all_update[port].inc[index].port) >= PORTS)
                  || (32'(crx_all_update[port].inc[index].cls) >= CLASSES))) begin
            field_error[port] = 1'b1;
          end
        end
        if (crx_all_update[port].refresh.valid
            && ((32'(crx_all_update[port].refresh.port) >= PORTS)
                || (32'(crx_all_update[port].refresh.cls) >= CLASSES))) begin
          field_error[port] = 1'b1;
        end
      end
      for (int grant = 0; grant < MATCHINGS; grant++) begin
        if (merge_all_info.valid && merge_all_in_grant[port].uc[grant].valid
            && ((32'(merge_all_in_grant[port].uc[grant].port) >= PORTS)
                || (32'(merge_all_in_grant[port].uc[grant].cls) >= CLASSES))) begin
          field_error[port] = 1'b1;
        end
      end
    end
  end

  // Grants of M(m - 1) against the requests that it saw, which are still held
  // in c0. Two grants to one VOQ need its second request.
  logic [PORTS-1:0] over_granted;

  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      over_granted[port] = 1'b0;
      for (int grant = 0; grant < MATCHINGS; grant++) begin
        if (merge_all_in_grant[port].uc[grant].valid
            && !voq_ucm_request[port][merge_all_in_grant[port].uc[grant].port]
                               [merge_all_in_grant[port].uc[grant].cls]) begin
          over_granted[port] = 1'b1;
        end
      end
      if ((MATCHINGS > 1) && merge_all_in_grant[port].uc[0].valid
          && merge_all_in_grant[port].uc[MATCHINGS-1].valid
          && (merge_all_in_grant[port].uc[0].port == merge_all_in_grant[port].uc[MATCHINGS-1].port)
          && (merge_all_in_grant[port].uc[0].cls == merge_all_in_grant[port].uc[MATCHINGS-1].cls)
          && !voq_ucm_request_second[port][merge_all_in_grant[port].uc[0].port]
                                    [merge_all_in_grant[port].uc[0].cls]) begin
        over_granted[port] = 1'b1;
      end
    end
  end

  // ---- History strobes -----------------------------------------------------------
  a_history_capture_strobe :
  assert property (@(posedge clk) disable iff (!rst_n)
                   history_capture_q == {STROBE_COPIES{capture}});

  a_history_match_strobe :
  assert property (@(posedge clk) disable iff (!rst_n)
                   history_match_q == (slot_all_timebase.running
                                       && (slot_all_timebase.cycle == cycle_t'(1))));

  a_history_count_strobe :
  assert property (@(posedge clk) disable iff (!rst_n)
                   history_count_q == (slot_all_timebase.running
                                       && (slot_all_timebase.cycle == cycle_t'(2))));

  a_history_value_strobe :
  assert property (@(posedge clk) disable iff (!rst_n)
                   history_value_q == (slot_all_timebase.running
                                       && (slot_all_timebase.cycle == cycle_t'(3))));

  // ---- Clear ------------------------------------------------------------------
  a_clear_not_running :
  assert property (@(posedge clk) disable iff (!rst_n)
                   voq_csr_init_busy |-> !slot_all_timebase.running);

  a_clear_once :
  assert property (@(posedge clk) disable iff (!rst_n) !voq_csr_init_busy |=> !voq_csr_init_busy);

  a_clear_length :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      voq_csr_init_busy
  ) |-> ($past(
      clear_address_q
  ) == (PORT_W + 1)'(CLEAR_LAST)));

  // ---- Inputs -------------------------------------------------------------------
  a_fields_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) capture |-> (field_error == '0));

  // ---- Requests -----------------------------------------------------------------
  a_request_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !slot_all_timebase.running |-> !(|voq_ucm_request));

  a_request_stable :
  assert property (@(posedge clk) disable iff (!rst_n) !capture |=> $stable(voq_ucm_request));

  a_request_second_stable :
  assert property (@(posedge clk) disable iff (!rst_n) !capture |=> $stable(
      voq_ucm_request_second
  ));

  a_request_second_within_request :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(|(voq_ucm_request_second & ~voq_ucm_request)));

  a_grants_within_count :
  assert property (@(posedge clk) disable iff (!rst_n)
                   capture && merge_all_info.valid |-> (over_granted == '0));

  // ---- Events -------------------------------------------------------------------
  a_drop_timing :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (voq_csr_event[0] != '0) |-> (slot_all_timebase.cycle == cycle_t'(1)));

  // The last write can end a shortened slot, so its clamp shows in c0.
  a_clamp_timing :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (voq_csr_event[1] != '0)
                   |-> ((slot_all_timebase.cycle != cycle_t'(1))
                        && (slot_all_timebase.cycle <= cycle_t'(LAST_CLAMP))));

endmodule

bind lx_voq lx_voq_chk u_lx_voq_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .slot_all_timebase     (slot_all_timebase),
    .crx_all_update        (crx_all_update),
    .merge_all_info        (merge_all_info),
    .merge_all_in_grant    (merge_all_in_grant),
    .voq_ucm_request       (voq_ucm_request),
    .voq_ucm_request_second(voq_ucm_request_second),
    .voq_csr_init_busy     (voq_csr_init_busy),
    .voq_csr_event         (voq_csr_event),
    .clear_address_q       (clear_address_q),
    .history_capture_q     (history_capture_q),
    .history_match_q       (history_match_q),
    .history_count_q       (history_count_q),
    .history_value_q       (history_value_q)
);
