// =============================================================================
// lx_ucm_arbiter.sv : class select and round-robin pick
// =============================================================================

module lx_ucm_arbiter
  import lx_pkg::*;
(
    input  port_vec_t [CLASSES-1:0] request,
    input  port_t     [CLASSES-1:0] pointer,
    output logic                    pick_valid,
    output port_t                   pick_index,
    output port_vec_t               pick_onehot,
    output class_t                  pick_class
);

  // ---------------------------------------------------------------------------
  // Pointer windows of every class
  // ---------------------------------------------------------------------------
  port_vec_t [CLASSES-1:0] class_upper;

  always_comb begin
    for (int cls = 0; cls < CLASSES; cls++) begin
      class_upper[cls] = request[cls] & ({PORTS{1'b1}} << pointer[cls]);
    end
  end

  // ---------------------------------------------------------------------------
  // Highest requested class
  // ---------------------------------------------------------------------------
  class_vec_t class_active;
  class_t     top_class;
  port_vec_t  top_request;
  port_vec_t  top_upper;

  always_comb begin
    for (int cls = 0; cls < CLASSES; cls++) begin
      class_active[cls] = |request[cls];
    end

    top_class = '0;
    for (int cls = 1; cls < CLASSES; cls++) begin
      if (class_active[cls]) begin
        top_class = CLASS_W'(cls);
      end
    end

    top_request = '0;
    top_upper   = '0;
    for (int cls = 0; cls < CLASSES; cls++) begin
      if (top_class == CLASS_W'(cls)) begin
        top_request = request[cls];
        top_upper   = class_upper[cls];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Round-robin pick within the class
  // ---------------------------------------------------------------------------
  lx_ucm_ppe #(
      .WIDTH(PORTS)
  ) u_ppe (
      .request      (top_request),
      .request_upper(top_upper),
      .grant_valid  (pick_valid),
      .grant_index  (pick_index),
      .grant_onehot (pick_onehot)
  );

  assign pick_class = top_class;

endmodule
