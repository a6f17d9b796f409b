// =============================================================================
// lx_cover.sv : cover points of the test plan
// =============================================================================

module lx_cover
  import lx_pkg::*;
(
    input logic                                     clk,
    input logic                                     rst_n,
    // Only a few fields of the timebase, the configuration and the updates are covered
    /* verilator lint_off UNUSEDSIGNAL */
    input lx_timebase_t                             slot_all_timebase,
    input lx_cfg_t                                  csr_all_cfg,
    input lx_update_t     [   PORTS-1:0]            crx_all_update,
    input lx_match_info_t                           merge_all_info,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                     slot_csr_sync_lost,
    input logic                                     slot_csr_slewing,
    input offset_t        [   PORTS-1:0]            slot_ctx_offset,
    input logic           [         4:0][PORTS-1:0] crx_csr_event,
    input logic           [         1:0][PORTS-1:0] voq_csr_event,
    input logic           [         1:0][PORTS-1:0] cred_csr_event,
    input logic                                     apb_access,
    input logic                                     irq,
    input logic                                     offset_update,
    input logic                                     mcib_commit_stage,
    input logic                                     mcsel_tree_stage,
    input logic           [  MC_J_W-1:0]            mcsel_iterations,
    input logic           [FANOUT_W-1:0]            mcsel_valid_count,
    input logic                                     merge_enable,
    input logic                                     merge_mc_first,
    input port_vec_t                                merge_uc_valid,
    input port_vec_t                                merge_uc_keep,
    input port_vec_t      [   PORTS-1:0]            merge_mc_grant,
    input port_vec_t      [   PORTS-1:0]            merge_mc_keep,
    input logic                                     csr_commit_apply,
    input logic                                     csr_hold,
    input logic                                     csr_commit_pending,
    input logic                                     csr_lead_rise,
    input logic                                     csr_lead_pending,
    input logic                                     csr_delay_fall,
    input logic                                     merge_reserve,
    input lx_out_grant_t  [SUBSLOTS-1:0][PORTS-1:0] merge_all_out_grant,
    // Only a few grant fields and sub-slot 0 of the selection are covered
    /* verilator lint_off UNUSEDSIGNAL */
    input lx_in_grant_t   [   PORTS-1:0]            merge_all_in_grant,
    input port_vec_t      [SUBSLOTS-1:0][PORTS-1:0] mcsel_merge_grant,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                     csr_mode_write
);

  // ---------------------------------------------------------------------------
  // Event indices
  // ---------------------------------------------------------------------------
  localparam int unsigned LANE_CRC_ERROR = 0;
  localparam int unsigned LANE_SEQ_GAP = 1;
  localparam int unsigned LANE_DROP = 2;
  localparam int unsigned LANE_SLIP = 3;
  localparam int unsigned LANE_FIELD_ERROR = 4;
  localparam int unsigned VOQ_REFRESH_DROP = 0;
  localparam int unsigned VOQ_CLAMP = 1;
  localparam int unsigned CREDIT_DROP = 0;
  localparam int unsigned CREDIT_CLIP = 1;

  // ---------------------------------------------------------------------------
  // Timebase
  // ---------------------------------------------------------------------------
  logic running;
  logic start;
  logic slot_long;
  logic slot_short;

  assign running = slot_all_timebase.running;
  assign start = slot_all_timebase.start;
  assign slot_long  = running && slot_all_timebase.last
                      && (slot_all_timebase.cycle == cycle_t'(SLOT_CYCLES));
  assign slot_short = running && slot_all_timebase.last
                      && (slot_all_timebase.cycle == cycle_t'(SLOT_CYCLES - 2));

  // ---------------------------------------------------------------------------
  // Per-port conditions
  // ---------------------------------------------------------------------------
  port_vec_t restart_applied;
  port_vec_t offset_limited;
  port_vec_t offset_largest;
  port_vec_t announce_full;
  port_vec_t announce_order;
  port_vec_t retire_pruned;
  port_vec_t age_saturated;
  port_vec_t hol_broadcast;
  port_vec_t hol_split;

  for (genvar port = 0; port < PORTS; port++) begin : g_port
    offset_t offset_target;

    assign restart_applied[port] = crx_all_update[port].valid && crx_all_update[port].restart;

    assign offset_target = (csr_all_cfg.launch_offset[port] > offset_t'(OFFSET_MAX))
                         ? offset_t'(OFFSET_MAX) : csr_all_cfg.launch_offset[port];
    assign offset_limited[port] = slot_ctx_offset[port] > offset_target;
    assign offset_largest[port] = slot_ctx_offset[port] == offset_t'(OFFSET_MAX);

    // Multicast input block state, reached through the hierarchy of lx_top
    logic                     announce_valid;
    logic      [MC_SEQ_W-1:0] announce_seq;
    logic                     restart;
    logic      [MC_SEQ_W-1:0] expected_seq;
    logic                     queue_room;
    logic                     retire;
    logic                     hol_valid;
    port_vec_t                hol_residue;
    logic      [   AGE_W-1:0] hol_age;
    port_vec_t                served;
    port_vec_t                residue_left;

    assign announce_valid = u_mcib.g_input[port].u_input.update_announce.valid;
    assign announce_seq = u_mcib.g_input[port].u_input.update_announce.seq;
    assign restart = u_mcib.g_input[port].u_input.update_restart;
    assign expected_seq = u_mcib.g_input[port].u_input.step_expected_seq;
    assign queue_room = u_mcib.g_input[port].u_input.queue_room;
    assign retire = u_mcib.g_input[port].u_input.retire;
    assign hol_valid = u_mcib.g_input[port].u_input.hol_q.valid;
    assign hol_residue = u_mcib.g_input[port].u_input.hol_q.residue;
    assign hol_age = u_mcib.g_input[port].u_input.hol_q.age;
    assign served = u_mcib.g_input[port].u_input.served;
    assign residue_left = u_mcib.g_input[port].u_input.residue_left;

    assign announce_full[port]  = announce_valid && !restart && (announce_seq == expected_seq)
                                  && !queue_room;
    assign announce_order[port] = announce_valid && (announce_seq != expected_seq);
    assign retire_pruned[port] = retire && !restart && ((hol_residue & ~served) != '0);
    assign age_saturated[port] = hol_valid && (hol_age == AGE_W'(AGE_MAX));
    assign hol_broadcast[port] = hol_valid && (hol_residue == '1);
    assign hol_split[port] = (served != '0) && (residue_left != '0);
  end

  // ---------------------------------------------------------------------------
  // Merge conflicts
  // ---------------------------------------------------------------------------
  logic uc_dropped;
  logic mc_dropped;

  assign uc_dropped = (merge_uc_valid & ~merge_uc_keep) != '0;
  assign mc_dropped = merge_mc_grant != merge_mc_keep;

  // ---------------------------------------------------------------------------
  // Sub-slots of the final matching, seen at the boundary after the merge
  // ---------------------------------------------------------------------------
  port_vec_t second_unicast;
  port_vec_t same_voq_twice;
  port_vec_t hol_both_subslots;
  port_vec_t second_multicast;
  port_vec_t output_both_subslots;
  port_vec_t heavier_moved;

  for (genvar port = 0; port < PORTS; port++) begin : g_subslot
    assign second_unicast[port] = merge_all_in_grant[port].uc[1].valid;
    assign same_voq_twice[port] = merge_all_in_grant[port].uc[0].valid
        && merge_all_in_grant[port].uc[1].valid
        && (merge_all_in_grant[port].uc[0].port == merge_all_in_grant[port].uc[1].port)
        && (merge_all_in_grant[port].uc[0].cls == merge_all_in_grant[port].uc[1].cls);
    assign hol_both_subslots[port] = merge_all_in_grant[port].mc_subslot == '1;
    assign second_multicast[port] = merge_all_out_grant[1][port].mc;
    assign output_both_subslots[port] = merge_all_out_grant[0][port].valid
        && merge_all_out_grant[1][port].valid;
    assign heavier_moved[port] = merge_all_out_grant[1][port].mc
        && mcsel_merge_grant[0][port][merge_all_out_grant[1][port].source];
  end

  // ---------------------------------------------------------------------------
  // Slot timebase
  // ---------------------------------------------------------------------------
  c_slew_long :
  cover property (@(posedge clk) disable iff (!rst_n) slot_long);

  c_slew_short :
  cover property (@(posedge clk) disable iff (!rst_n) slot_short);

  c_sync_lost :
  cover property (@(posedge clk) disable iff (!rst_n) !slot_csr_sync_lost ##1 slot_csr_sync_lost);

  c_sync_regained :
  cover property (@(posedge clk) disable iff (!rst_n) slot_csr_sync_lost ##1 !slot_csr_sync_lost);

  c_commit_in_slew :
  cover property (@(posedge clk) disable iff (!rst_n) csr_commit_apply && slot_csr_slewing);

  // ---------------------------------------------------------------------------
  // Data slots and launch
  // ---------------------------------------------------------------------------
  c_matching_without_data_slot :
  cover property (@(posedge clk) disable iff (!rst_n)
      start && merge_all_info.valid && !merge_all_info.owns_slot);

  c_lead_rise_reserve :
  cover property (@(posedge clk) disable iff (!rst_n) merge_enable && merge_reserve);

  c_lead_rise_delay_fall :
  cover property (@(posedge clk) disable iff (!rst_n)
      csr_commit_apply && csr_lead_rise && csr_delay_fall);

  c_commit_held_by_rise :
  cover property (@(posedge clk) disable iff (!rst_n)
      running && slot_all_timebase.last && csr_commit_pending && csr_lead_pending);

  c_offset_fall_limited :
  cover property (@(posedge clk) disable iff (!rst_n) offset_update && (offset_limited != '0));

  c_offset_largest :
  cover property (@(posedge clk) disable iff (!rst_n) offset_update && (offset_largest != '0));

  // ---------------------------------------------------------------------------
  // Control links
  // ---------------------------------------------------------------------------
  c_restart_message :
  cover property (@(posedge clk) disable iff (!rst_n) start && (restart_applied != '0));

  c_crc_error :
  cover property (@(posedge clk) disable iff (!rst_n) crx_csr_event[LANE_CRC_ERROR] != '0);

  c_seq_gap :
  cover property (@(posedge clk) disable iff (!rst_n) crx_csr_event[LANE_SEQ_GAP] != '0);

  c_lane_slip :
  cover property (@(posedge clk) disable iff (!rst_n) crx_csr_event[LANE_SLIP] != '0);

  c_lane_drop :
  cover property (@(posedge clk) disable iff (!rst_n) crx_csr_event[LANE_DROP] != '0);

  c_field_error :
  cover property (@(posedge clk) disable iff (!rst_n) crx_csr_event[LANE_FIELD_ERROR] != '0);

  // ---------------------------------------------------------------------------
  // Request state and credits
  // ---------------------------------------------------------------------------
  c_refresh_drop :
  cover property (@(posedge clk) disable iff (!rst_n) voq_csr_event[VOQ_REFRESH_DROP] != '0);

  c_voq_clamp :
  cover property (@(posedge clk) disable iff (!rst_n) voq_csr_event[VOQ_CLAMP] != '0);

  c_credit_clip :
  cover property (@(posedge clk) disable iff (!rst_n) cred_csr_event[CREDIT_CLIP] != '0);

  c_credit_drop :
  cover property (@(posedge clk) disable iff (!rst_n) cred_csr_event[CREDIT_DROP] != '0);

  // ---------------------------------------------------------------------------
  // Multicast queues and selection
  // ---------------------------------------------------------------------------
  c_announce_drop_full :
  cover property (@(posedge clk) disable iff (!rst_n) mcib_commit_stage && (announce_full != '0));

  c_announce_drop_order :
  cover property (@(posedge clk) disable iff (!rst_n) mcib_commit_stage && (announce_order != '0));

  c_retire_pruned :
  cover property (@(posedge clk) disable iff (!rst_n) mcib_commit_stage && (retire_pruned != '0));

  c_age_saturated :
  cover property (@(posedge clk) disable iff (!rst_n) mcib_commit_stage && (age_saturated != '0));

  c_hol_broadcast :
  cover property (@(posedge clk) disable iff (!rst_n) mcib_commit_stage && (hol_broadcast != '0));

  c_fanout_split :
  cover property (@(posedge clk) disable iff (!rst_n) mcib_commit_stage && (hol_split != '0));

  c_mc_j_zero :
  cover property (@(posedge clk) disable iff (!rst_n)
      mcsel_tree_stage && (mcsel_iterations == '0) && (mcsel_valid_count != '0));

  c_mc_j_at_least_valid :
  cover property (@(posedge clk) disable iff (!rst_n)
      mcsel_tree_stage && (mcsel_valid_count > FANOUT_W'(1))
      && (MC_J_W'(mcsel_valid_count) <= mcsel_iterations));

  // ---------------------------------------------------------------------------
  // Merge
  // ---------------------------------------------------------------------------
  c_mc_first_conflict :
  cover property (@(posedge clk) disable iff (!rst_n) merge_enable && merge_mc_first && uc_dropped);

  c_uc_first_conflict :
  cover property (@(posedge clk) disable iff (!rst_n) merge_enable && !merge_mc_first && mc_dropped);

  // ---------------------------------------------------------------------------
  // Speedup-two mode
  // ---------------------------------------------------------------------------
  c_speedup_run :
  cover property (@(posedge clk) disable iff (!rst_n) running && start && csr_all_cfg.speedup);

  c_mode_set_stopped :
  cover property (@(posedge clk) disable iff (!rst_n)
      !running && !csr_all_cfg.speedup ##1 csr_all_cfg.speedup);

  c_mode_cleared_stopped :
  cover property (@(posedge clk) disable iff (!rst_n)
      !running && csr_all_cfg.speedup ##1 !csr_all_cfg.speedup);

  c_mode_write_ignored :
  cover property (@(posedge clk) disable iff (!rst_n) running && csr_mode_write);

  c_second_unicast :
  cover property (@(posedge clk) disable iff (!rst_n) start && (second_unicast != '0));

  c_same_voq_both_subslots :
  cover property (@(posedge clk) disable iff (!rst_n) start && (same_voq_twice != '0));

  c_second_multicast :
  cover property (@(posedge clk) disable iff (!rst_n) start && (second_multicast != '0));

  c_hol_both_subslots :
  cover property (@(posedge clk) disable iff (!rst_n) start && (hol_both_subslots != '0));

  c_output_both_subslots :
  cover property (@(posedge clk) disable iff (!rst_n) start && (output_both_subslots != '0));

  c_heavier_grant_moved :
  cover property (@(posedge clk) disable iff (!rst_n)
      start && !merge_all_info.mc_first && (heavier_moved != '0));

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  c_pause :
  cover property (@(posedge clk) disable iff (!rst_n) running && start && !csr_all_cfg.enable);

  c_write_held :
  cover property (@(posedge clk) disable iff (!rst_n) apb_access && csr_hold);

  c_irq :
  cover property (@(posedge clk) disable iff (!rst_n) !irq ##1 irq);

`ifdef LX_COVERAGE
  // ---------------------------------------------------------------------------
  // Coverage file
  // ---------------------------------------------------------------------------
  // The harness clocks a few cycles from random state before its first reset,
  // so every count is cleared when that reset asserts. The harness does not save
  // coverage, so it is written here at the end of simulation, to the file named
  // by +verilator+coverage+file+.
  bit counting = 1'b0;

  always @(negedge rst_n) begin
    if (!counting) begin
      $c("vlSymsp->_vm_contextp__->coveragep()->zero();");
      counting <= 1'b1;
    end
  end

  final begin
    $c("vlSymsp->_vm_contextp__->coveragep()->write();");
  end
`endif

endmodule

bind lx_top lx_cover u_lx_cover (
    .clk                (clk),
    .rst_n              (core_rst_n),
    .slot_all_timebase  (slot_all_timebase),
    .csr_all_cfg        (u_csr.active_q),
    .crx_all_update     (crx_all_update),
    .merge_all_info     (merge_all_info),
    .slot_csr_sync_lost (slot_csr_sync_lost),
    .slot_csr_slewing   (slot_csr_slewing),
    .slot_ctx_offset    (slot_ctx_offset),
    .crx_csr_event      (crx_csr_event),
    .voq_csr_event      (voq_csr_event),
    .cred_csr_event     (cred_csr_event),
    .apb_access         (apb_psel_i && apb_penable_i),
    .irq                (irq_o),
    .offset_update      (u_slot.offset_update),
    .mcib_commit_stage  (u_mcib.group_commit_stage[0]),
    .mcsel_tree_stage   (u_mcsel.tree_stage_q[0]),
    .mcsel_iterations   (u_mcsel.iterations_q),
    .mcsel_valid_count  (lx_pkg::FANOUT_W'($countones(u_mcsel.request_valid))),
    .merge_enable       (u_merge.merge_enable),
    .merge_mc_first     (u_merge.mc_first_q),
    .merge_uc_valid     (u_merge.uc_valid[0]),
    .merge_uc_keep      (u_merge.uc_keep[0]),
    .merge_mc_grant     (u_merge.pick_grant[0]),
    .merge_mc_keep      (u_merge.mc_keep[0]),
    .csr_commit_apply   (u_csr.commit_apply),
    .csr_hold           (u_csr.hold),
    .csr_commit_pending (u_csr.commit_pending_q),
    .csr_lead_rise      (u_csr.lead_rise),
    .csr_lead_pending   (u_csr.lead_pending_q),
    .csr_delay_fall     (u_csr.active_d.cfg_delay < u_csr.active_q.cfg_delay),
    .merge_reserve      (u_merge.reserve_q),
    .merge_all_in_grant (merge_all_in_grant),
    .merge_all_out_grant(merge_all_out_grant),
    .mcsel_merge_grant  (mcsel_merge_grant),
    .csr_mode_write     (u_csr.mode_write_q)
);
