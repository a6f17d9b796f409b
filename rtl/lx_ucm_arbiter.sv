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
  // Round-robin pick of every class
  // ---------------------------------------------------------------------------
  // Each class runs its own encoder beside the class select, so the select
  // acts on the picks and not on the requests. The accept iteration gathers
  // the picks over every input in the same cycle, and at 64 ports it misses
  // the clock when the select comes first.
  class_vec_t               class_active;
  port_t      [CLASSES-1:0] class_index;
  port_vec_t  [CLASSES-1:0] class_onehot;

  for (genvar cls = 0; cls < CLASSES; cls++) begin : g_class
    port_vec_t class_upper;

    assign class_upper = request[cls] & ({PORTS{1'b1}} << pointer[cls]);

    lx_ucm_ppe #(
        .WIDTH(PORTS)
    ) u_ppe (
        .request      (request[cls]),
        .request_upper(class_upper),
        .grant_valid  (class_active[cls]),
        .grant_index  (class_index[cls]),
        .grant_onehot (class_onehot[cls])
    );
  end

  // ---------------------------------------------------------------------------
  // Highest requested class
  // ---------------------------------------------------------------------------
  class_vec_t class_top;

  always_comb begin
    for (int cls = 0; cls < CLASSES; cls++) begin
      class_top[cls] = class_active[cls] && ((class_active >> (cls + 1)) == '0);
    end

    pick_onehot = '0;
    pick_index  = '0;
    pick_class  = '0;
    for (int cls = 0; cls < CLASSES; cls++) begin
      pick_onehot = pick_onehot | (class_onehot[cls] & {PORTS{class_top[cls]}});
      pick_index  = pick_index | (class_index[cls] & {PORT_W{class_top[cls]}});
      pick_class  = pick_class | (CLASS_W'(cls) & {CLASS_W{class_top[cls]}});
    end
  end

  assign pick_valid = |class_active;

endmodule
