// =============================================================================
// lx_mcsel_formal.sv : lx_mcsel proof harness
// =============================================================================

// Each assertion below is also a concurrent assertion of lx_mcsel_chk, which
// runs in simulation:
//   output_at_most_one   one_input_per_output
//   grant_was_requested  grant_is_valid_request
//   requested_is_granted requested_output_granted

module lx_mcsel_formal
  import lx_pkg::*;
(
    input logic                       clk,
    input logic                       start_request,
    input logic           [      1:0] length_choice,
    input lx_cfg_t                    cfg_in,
    input lx_mc_request_t [PORTS-1:0] request_in
);

  localparam int unsigned WEIGHT_LIMIT = 15 * AGE_MAX + 15 * (PORTS - 1);

  logic                       rst_n;
  lx_timebase_t               timebase;
  port_vec_t      [PORTS-1:0] grant;
  lx_cfg_t                    cfg_q;
  lx_mc_request_t [PORTS-1:0] request_q;
  logic                       request_window;
  logic                       merge_cycle;

  lx_formal_timebase u_timebase (
      .clk          (clk),
      .start_request(start_request),
      .length_choice(length_choice),
      .rst_n        (rst_n),
      .timebase     (timebase)
  );

  lx_mcsel u_mcsel (
      .clk               (clk),
      .rst_n             (rst_n),
      .slot_all_timebase (timebase),
      .csr_all_cfg       (cfg_in),
      .mcib_mcsel_request(request_in),
      .mcsel_merge_grant (grant)
  );

  // ---------------------------------------------------------------------------
  // Input constraints
  // ---------------------------------------------------------------------------
  assign request_window = timebase.running && (timebase.cycle >= CYCLE_W'(3))
                          && (timebase.cycle <= CYCLE_W'(MERGE_CYCLE));
  assign merge_cycle = timebase.running && (timebase.cycle == CYCLE_W'(MERGE_CYCLE));

  always_ff @(posedge clk) begin
    cfg_q     <= cfg_in;
    request_q <= request_in;
  end

  // Active registers change only at a boundary. Requests hold from c3 to the
  // merge, and a valid input has a nonempty row and a weight lx_mcib can form.
  always_comb begin
    if (rst_n && !timebase.start) begin
      assume (cfg_in == cfg_q);
    end
    if (rst_n && request_window && (timebase.cycle != CYCLE_W'(3))) begin
      assume (request_in == request_q);
    end
    for (int input_port = 0; input_port < PORTS; input_port++) begin
      if (rst_n && request_window && request_in[input_port].valid) begin
        assume (request_in[input_port].request != '0);
        assume (32'(request_in[input_port].weight) <= WEIGHT_LIMIT);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Grant properties
  // ---------------------------------------------------------------------------
  for (genvar output_port = 0; output_port < PORTS; output_port++) begin : g_output
    port_vec_t column;

    always_comb begin
      for (int input_port = 0; input_port < PORTS; input_port++) begin
        column[input_port] = request_in[input_port].valid
                             && request_in[input_port].request[output_port];
      end
    end

    always_comb begin
      if (rst_n) begin
        output_at_most_one : assert ((grant[output_port] & (grant[output_port] - 1'b1)) == '0);
      end
      if (rst_n && merge_cycle) begin
        grant_was_requested : assert ((grant[output_port] & ~column) == '0);
        requested_is_granted : assert ((column == '0) || (grant[output_port] != '0));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  // A merge must be reachable with a grant, so that the proof is not vacuous.
  always_comb begin
    if (rst_n && merge_cycle) begin
      merge_with_grants :
      cover ((grant[0] != '0) && (grant[PORTS-1] != '0) && (grant[0] != grant[PORTS-1]));
    end
  end

endmodule
