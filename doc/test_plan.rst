=========================================
Landler-XBS Crossbar Scheduler: Test Plan
=========================================

1 Verification Approach
=======================

The block is tested at the top level by a C++ Verilator harness against the Landler-XBS Crossbar
Scheduler Interface Specification (the specification below). Its line-card models keep true VOQs
and multicast FIFOs and follow the line-card protocol of the specification. The grant words
and the configuration bus are compared with the transaction-level reference model in every cycle.
So are PREADY, PRDATA and PSLVERR, which must be 0 outside the completion cycle of a transfer, and
a read must return the model's register contents of its last wait state. ``irq_o`` is compared
with the model in every cycle as well. The model raises each event in the cycle that the
specification gives for it (section 15 of the specification), adds it to its counter and
INT_STATUS three cycles later and drives ``irq_o`` from INT_STATUS and INT_ENABLE of the cycle
before, so a read of a counter or of INT_STATUS is exact in every cycle. The scoreboard also
checks the invariants of each matching. The assertions of the bound checkers in ``rtl/chk/`` are
on in every RTL run. Among them, every stage strobe of a unit is asserted equal to the decode of
the timebase that it replaces, and every configuration copy equal to the next-cycle value of the
cycle before (section 19.4 of the specification). The HOL bound assertion of lx_mcib_chk holds
only for multicast-only traffic at j = PORTS with credits to spare, so the harness turns it on
(plusarg ``+lx_hol_bound``) only in the tests that check the bound (option ``--hol-bound``).

The synthesis, layout and CI run times of the block are given in the Landler-XBS Crossbar
Scheduler Implementation (the implementation below). Row numbers such as R22 refer to the findings
of the Landler-XBS Crossbar Scheduler Design Review (the design review below).

Two checks of the configuration lead are written from the specification and run in every
top-level test. The grant messages give every boundary (word 0 of the message of M(m) starts
2 + k cycles after b(m + 1)) and every data slot that carries cells, so each configuration word is
measured from its launch to the next launch against the length of its data slot (S, or S ± 1 in a
slewed slot). A word that carries cells must be held at least that long, and every word must be
launched 0 to S − 2 cycles before its boundary. At the end of every test that drains, TIMING is
read with no commit pending, and the words from ten data slots after the read on must be launched
CFG_LEAD cycles ahead, clamped to S − 2, because a rise pends for at most eight boundaries.
While a test lets slots pass, TIMING is also read every 16 slots and 18 slots after each commit
of a new value, placed so that the read ends before the test issues its next transfer. Each read
must return the value last written, and once that value is committed every word from 18 data slots
after the commit on must use the lead read back until TIMING is written again, because a commit
can wait nine boundaries for an earlier rise and its own rise reserves at most the eighth data
slot after it.

Every test with clean links ends by reading the counters of the events that it must never raise,
LAUNCH_LATE among them, and the tests that enable interrupts enable all thirteen.

The crossbar model switches each cell with the configuration word of its data slot, so a lost,
duplicated or misrouted cell fails the test. It also checks that the copies of one input reach every output
in announce order, as the line-card protocol requires. The check
holds for an input until one of its grant messages is lost or one of its copies is pruned or
announced again, and a multicast test fails if it checks no copy.

Directed tests can make a line card send messages back to back, leave slots without a message,
set fields out of range, age its ack or credit tags, report no free cell or a refresh of zero,
refresh one VOQ in every message, announce past the queue depth, put a bad field in the last
message of a burst, or announce to output 40 alone. Each port can be given a grant fiber and a
control fiber of any number of cycles. A line card knows the delays of its own two fibers, as after
link calibration, so it takes the block's boundaries from ds_delay less its grant fiber and starts
each request message early by its control fiber, so that the message completes at the block in the
phase that the line card aims at.

The four hardest units also have testbenches of their own (lx_crx, lx_voq, lx_ucm and lx_mcsel).
The lx_mcsel testbench runs hand-worked cases of the OPI window beside its random scenarios: T
held by the top-ranked valid input above inputs without a request (which also have rank 0 inside
the unit), the OPI at the first and at the last input, no T with rp at 0 and at PORTS − 1, and
free outputs requested only below the OPI.
The lx_ctx_port testbench drives one sender per port with offsets that fall against the launch
rule, so that grant messages start late, which no top-level test can make. It checks every word 0
cycle and every LAUNCH_LATE against a launch model in the testbench, and reads the count back from
COUNTER[12] of an lx_csr beside the senders. It also drives the sub-slot 1 unicast grant and the
multicast sub-slots of speedup mode, and checks bits 18:0 of every word 2 against them.
SymbiYosys proves the VOQ bank, the lane buffer, the grant launch and lx_merge at eight ports or
fewer, and lx_mcsel at four ports (section 5). Expected values come from the reference model or
from a model in the unit testbench, never from the design.

A test is one line of a test list: name, parameter set (ports_classes_slotcycles), seed, scenario
and options. The set of a planes build adds PLANES as a fourth field (16_4_12_2, for example).
``dv/tests/cases/top.list`` runs under ``make test``, and ``dv/tests/cases/long.list`` holds
longer runs outside CI. Each scenario names the options that it reads, and the harness fails a
test with an option outside them before the run starts. An option that the scenario names but does
not read fails an otherwise passing test at its end.

A drain that runs out of time prints the model's nonzero event counters and a line for each output
without credit or with cells in its egress buffer, for the data slots still in flight, for each port
that awaits restart, for each VOQ that still holds cells, with the count at the line card, the count
reported and the block's counter, for each queued multicast cell and for each multicast cell not yet
delivered. Every test prints the largest load that its random arrivals offered to one output, in
cells per data slot, and a line that starts with ``overload`` for each output offered more than one.
Such a test is not failed, because some tests overload an output on purpose.

2 Tests by Feature
==================

The top-level tests are grouped by the feature that they exercise in the table below. A test
usually touches several features and is listed under its main one. The tests of
``dv/tests/cases/long.list`` are marked (long). The tests of speedup-two mode are listed by name
pattern in section 2.3, and those of the crossbar planes in section 2.5.

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Feature
     - Tests
     - Also checked by
   * - Unicast matching and throughput
     - ``smoke_light_unicast``, ``unicast_bernoulli_64_4_12``, ``unicast_bernoulli_24_4_16``,
       ``unicast_bernoulli_8_1_10``, ``unicast_bernoulli_11_3_15``, ``unicast_bernoulli_13_2_11``,
       ``unicast_bernoulli_16_4_14``, ``unicast_bernoulli_37_3_13``,
       ``unicast_bernoulli_64_4_10`` (long), ``unicast_hot_spot_64_4_12``,
       ``throughput_uniform_95_load_short``,
       ``throughput_uniform_95_load`` (long), ``throughput_uniform_95_load_seed_101`` (long),
       ``unicast_bernoulli_90_64_4_10`` (long)
     - lx_ucm and lx_voq testbenches, SciPy match-size report of the dumps
   * - Request-to-grant latency
     - ``latency_fixed_three_slots_64_4_12``, ``latency_fixed_three_slots_8_1_10``,
       ``latency_fixed_three_slots_24_4_16``, ``latency_fixed_three_slots_11_3_15``,
       ``latency_fixed_three_slots_13_2_11``, ``latency_fixed_three_slots_16_4_14``,
       ``latency_fixed_three_slots_37_3_13``
     -
   * - Egress credits
     - ``credits_exhausted_slow_egress``, ``mc_credits_exhausted_mid_residue``,
       ``credit_history_edge_8_1_10``, ``credit_history_edge_24_4_16``,
       ``credit_history_edge_16_4_12``
     -
   * - Control link errors and refresh
     - ``crc_errors_lost_requests_healed``, ``crc_errors_lost_requests_healed_64``,
       ``crc_errors_lost_requests_healed_8_1_10``, ``crc_errors_lost_requests_long`` (long),
       ``history_edges_13_2_11``, ``refresh_history_edge_8_1_10``, ``refresh_history_edge_24_4_16``,
       ``refresh_history_edge_16_4_12``
     - lx_crx and lx_voq testbenches
   * - VOQ counter and request fields at their limits
     - ``voq_counter_limit_16_4_14``, ``voq_counter_exact_limit_8_1_10``,
       ``request_fields_filler_13_2_11``, ``field_errors_every_kind_8_1_10``,
       ``announce_above_ports_8_1_10``, ``lane_drop_bad_field_8_1_10``
     -
   * - Error events, counters and interrupt
     - ``error_events_counted_8_1_10``, ``error_events_counted_24_4_16``,
       ``irq_each_event_8_1_10``, ``irq_each_event_24_4_16``, ``counter_clears_under_errors_13_2_11``,
       ``counter_clear_meets_count_8_1_10``, ``voq_clamp_cycle_8_1_10``, ``voq_clamp_cycle_24_4_16``,
       ``voq_clamp_cycle_16_4_12``, ``clear_meets_event_8_1_10``, ``clear_meets_event_24_4_16``,
       ``clear_meets_event_16_4_12``
     - lx_crx and lx_voq testbenches, model self-test
   * - Lost grant messages
     - ``lost_grant_messages_healed``, ``lost_grant_messages_healed_8_1_10``,
       ``lost_grant_messages_few_credits_11_3_15``, ``lost_grant_messages_long`` (long)
     -
   * - Reset and restart handshake
     - ``reset_mid_traffic_restart_24_4_16``, ``reset_mid_traffic_restart_8_1_10``,
       ``reset_stale_restart_ack``, ``reset_stale_restart_ack_24_4_16``,
       ``reset_first_events_8_1_10``, ``reset_first_events_traffic_8_1_10``,
       ``reset_first_events_24_4_16``, ``reset_first_events_traffic_24_4_16``,
       ``reset_mid_traffic_link_errors_16_4_12``, ``lane_phase_quiet_slots_8_1_10``,
       ``restart_message_burst_8_1_10``, ``restart_message_burst_13_2_11``,
       ``restart_full_mc_queue_8_1_10``, ``restart_full_mc_queue_24_4_16``,
       ``restart_full_mc_queue_16_4_12``
     - lx_crx testbench, ``make model``
   * - Sync capture, slew and sync loss
     - ``resync_steps_drift_loss_64_4_12``, ``resync_steps_drift_loss_8_1_10``,
       ``resync_steps_drift_loss_11_3_15``, ``resync_steps_drift_loss_13_2_11``,
       ``resync_steps_drift_loss_16_4_14``, ``resync_steps_drift_loss_37_3_13``,
       ``resync_every_fourth_slot_24_4_16``, ``resync_steps_drift_loss_64_4_10`` (long),
       ``start_near_sync_8_1_10``, ``start_near_sync_13_2_11``, ``start_near_sync_16_4_14``,
       ``start_near_sync_24_4_16``, ``sync_ctrl_limits_8_1_10``, ``resync_all_limits_16_4_14``,
       ``resync_wide_pulse_16_4_12``, ``resync_hot_spot_16_4_12``,
       ``sync_loss_at_commit_8_1_10``, ``sync_loss_at_commit_16_4_12``, ``sync_loss_at_commit_64_4_12``
     - model self-test
   * - Grant and control fibers, launch offsets against fiber skew
     - ``fibers_skew_cancelled_8_1_10``, ``fibers_skew_cancelled_slew_13_2_11``,
       ``fibers_skew_cancelled_reset_24_4_16``, ``fibers_skew_cancelled_64_4_12``
     - grant launch proof
   * - Lane cut-off and lane buffer
     - ``lane_at_cutoff_crossed_by_slew``, ``lane_at_cycle_zero_crossed_by_slew``
     - lx_crx testbench
   * - Register changes under traffic
     - ``register_changes_under_traffic_64_4_12``, ``register_changes_under_traffic_8_1_10``,
       ``register_changes_under_traffic_24_4_16``, ``register_changes_sync_loss_255_8_1_10``,
       ``register_changes_high_fanout_16_4_12``,
       ``commit_every_cycle_8_1_10``,
       ``commit_every_cycle_13_2_11``, ``commit_every_cycle_16_4_14``, ``commit_every_cycle_24_4_16``,
       ``commit_every_cycle_slew_8_1_10``, ``commit_every_cycle_slew_13_2_11``,
       ``commit_every_cycle_slew_16_4_14``, ``commit_every_cycle_slew_24_4_16``,
       ``commit_pairs_slew_8_1_10``, ``commit_pairs_slew_11_3_15``, ``commit_zero_written_8_1_10``,
       ``delay_alternate_stale_word_8_1_10``
     -
   * - CFG_LEAD rises and their reserved data slots
     - ``lead_rise_with_delay_fall_2_13_2_11``, ``lead_rise_with_delay_fall_7_16_4_14``,
       ``lead_rise_after_delay_fall_7_8_1_10``, ``lead_rise_after_delay_fall_2_24_4_16``,
       ``lead_rise_then_delay_fall_2_8_1_10``, ``lead_rise_then_delay_fall_7_13_2_11``,
       ``lead_rise_then_fall_1_8_1_10``, ``lead_rise_then_fall_2_16_4_14``,
       ``lead_rise_then_fall_7_24_4_16``, ``lead_rise_then_rise_1_13_2_11``,
       ``lead_rise_then_rise_2_8_1_10``, ``lead_rise_then_rise_7_16_4_14``,
       ``lead_rise_to_limit_8_1_10``, ``lead_rise_to_limit_24_4_16``, ``lead_rise_in_slew_8_1_10``,
       ``lead_rise_in_slew_13_2_11``, ``lead_changes_back_to_back_16_4_14``,
       ``lead_changes_back_to_back_64_4_12``, ``lead_rise_at_slot_wrap_8_1_10``,
       ``lead_rise_with_delay_rise_1_8_1_10``, ``lead_rise_with_delay_rise_2_24_4_16``,
       ``lead_fall_then_rise_pending_8_1_10``, ``lead_fall_then_rise_pending_24_4_16``,
       ``lead_rise_to_limit_8_1_16``, ``lead_rise_in_slew_8_1_16``,
       ``lead_rise_with_changes_8_1_10``, ``lead_rise_with_changes_24_4_16``,
       ``lead_rise_in_resync_8_1_10``, ``lead_rise_in_resync_24_4_16``, ``lead_rise_in_resync_8_1_16``,
       ``lead_reset_pending_8_1_10``, ``lead_reset_pending_24_4_16``,
       ``lead_reset_held_write_release_8_1_10``, ``lead_rise_in_resync_64_4_10`` (long),
       ``lead_rise_with_changes_64_4_10`` (long), ``lead_reset_pending_64_4_10`` (long),
       ``lead_rise_in_slew_64_4_10`` (long)
     - model self-test, the configuration word checks of every test
   * - Slot numbers and the SLOT register
     - ``slot_number_wrap_8_1_10``
     -
   * - Register map and APB
     - ``register_map_sweep_64_4_12``, ``register_map_sweep_8_1_10``,
       ``register_map_sweep_pprot_8_1_10``,
       ``reset_first_write_8_1_10``, ``reset_first_write_traffic_8_1_10``,
       ``reset_first_read_8_1_10``, ``reset_first_read_traffic_8_1_10``,
       ``reset_first_write_24_4_16``, ``reset_first_write_traffic_24_4_16``,
       ``reset_first_read_24_4_16`` and ``reset_first_read_traffic_24_4_16``. The accesses
       right after reset of ``reset_mid_traffic_restart_*`` and ``reset_stale_restart_ack*``
       belong here too.
     -
   * - Port enables and pause
     - ``port_enables_and_pause_24_4_16``, ``port_enables_and_pause_64_4_12``,
       ``enable_toggle_every_cycle_8_1_10``, ``enable_toggle_every_cycle_slew_13_2_11``,
       ``enable_toggle_every_cycle_24_4_16``
     - lx_merge proof
   * - Multicast selection
     - ``mc_bernoulli_fanout4_j8``, ``mc_bernoulli_fanout4_mixed_24_4_16``,
       ``mc_bernoulli_fanout4_mixed_11_3_15``, ``mc_bernoulli_fanout4_mixed_13_2_11``,
       ``mc_bernoulli_fanout4_mixed_16_4_14``, ``mc_bernoulli_fanout4_mixed_37_3_13``,
       ``mc_broadcast_all_outputs``, ``mc_all_equal_weights``, ``mc_j_changed_under_traffic``,
       ``mc_j_zero_8_1_10``, ``mc_collide_top_ranked_j2_24_4_16``,
       ``mc_collide_j_above_effective_24_4_16``, ``mc_collide_top_ranked_j3_8_1_10``,
       ``mc_threshold_effective_8_1_10``, ``mc_threshold_effective_24_4_16``,
       ``mc_threshold_effective_16_4_12``
     - lx_mcsel testbench and proof
   * - Multicast queue, age and HOL bound
     - ``mc_age_saturation``, ``mc_hol_bound_classes_r1_24_4_16``, ``mc_hol_bound_64_ports``,
       ``mc_hol_bound_64_ports_long`` (long), ``mc_weight_top_range_16_4_12``,
       ``mc_hol_bound_broadcast_a1_f4_13_2_11``, ``announce_full_queue_at_retire_8_1_10``,
       ``announce_full_queue_at_retire_13_2_11``, ``mc_prune_held_hol_8_1_10``,
       ``mc_prune_held_hol_24_4_16``, ``mc_prune_held_hol_16_4_12``
     -
   * - Multicast and unicast merge
     - ``mc_slots_0_mixed_traffic``, ``mc_slots_8_mixed_traffic``, ``mc_slots_16_mixed_traffic``
     - lx_merge proof
   * - Multicast target against pure WBA
     - ``mc_target_hol_latency_j8``, ``mc_target_cell_delay_j8``,
       ``mc_target_cell_delay_j8_long`` (long)
     - WBA study of the reference model

``mc_collide_*`` give the first inputs single-output cells to one shared output, so those inputs
rank on top and all but one of them win nothing. The tests count the matchings in which such an
input is passed over before the j-th effective input and those with fewer effective inputs than j,
and fail below the counts given in the list.

``mc_target_cell_delay_j8`` and ``mc_target_cell_delay_j8_long`` take the reference load from the
output of ``make -C dv study``, fail unless the study ran at the WEIGHT_A and WEIGHT_F of their list
line (15 and 1), and run the block at j = 8 under Bernoulli multicast arrivals with mean fanout
four. The same binary then runs the reference model at
j = PORTS on the same seed, load and weights. Its line cards draw the same cells, and a digest of
the arrivals of every slot must match that of the first run. The test fails when the mean cell
delay at j = 8 is more than 1.15 times that of pure WBA. Because both runs see the same arrivals,
the ratio carries far less seed noise than a comparison with the study's eight-seed mean, which is
printed beside it. ``mc_target_hol_latency_j8`` still compares HOL time with the study, which
names no load for that metric.

``error_events_counted_*`` raise each error event of the specification that normal traffic never
raises, one kind at a time with INT_ENABLE set: bad fields, stale ack tags and stale credit tags (three
messages each, counted exactly), a free count of 0 and a refresh of 0 while grants are in flight
(CREDIT_CLIP and VOQ_CLAMP), a fifth announce to a queue whose HOL cell waits on an output without
credit (ANNOUNCE_DROP), and five messages back to back (LANE_DROP). Each kind must set its
INT_STATUS bit and raise ``irq_o``, and ``irq_o`` must fall once INT_STATUS is cleared. After the
drain every VOQ count and credit of the model must equal the line cards' queues and free counts.

``irq_each_event_*`` raise all twelve events in turn, each with only its own bit set in
INT_ENABLE, so that ``irq_o`` rises with the first count of that event and the exact comparison
with the model checks the cycle of that kind of event. CRC_ERROR, SEQ_GAP and LANE_SLIP come from
a corrupted message, a skipped sequence number and three messages back to back, RESYNC from a
phase step of three cycles and SYNC_LOSS from a timing card that stops, and the other seven as in
``error_events_counted_*``. After each event INT_ENABLE masks the bit and unmasks it again, and
the bit is then cleared, and ``irq_o`` must follow each write in W + 2, W being the completion
cycle of the write.

``counter_clears_under_errors_13_2_11`` is the link error test with every event enabled. While
errors are injected, the CRC_ERROR and SEQ_GAP counters and INT_STATUS are cleared by writes issued
one to five cycles apart, so that some clears meet counts as section 15.2 of the specification
describes. ``irq_o`` and every read are compared with the model in each cycle. The test does not
count how many clears meet a count.

``voq_counter_limit_16_4_14`` gives one class-3 VOQ more cells than its counter can hold while its
output has no credit, with egress buffers of 255 cells. Every message of that line card then carries
two increments of 15 to the same VOQ, its refresh of that VOQ reports 4095, and the first credit
reports show 255 free cells. The counter must reach 4095 and go no higher, with VOQ_CLAMP counted.
INT_STATUS is cleared in every slot, so ``irq_o`` checks the cycle of each clamp against the model.
Once the output drains, every VOQ count and credit must equal the line cards again.
``voq_counter_exact_limit_8_1_10`` gives the VOQ exactly 4095 cells more than the egress buffer of
32 cells takes, so that its counter ends at 4095 without a clamp. VOQ_CLAMP must stay 0 and
``irq_o`` low. One more cell must then count VOQ_CLAMP exactly once.

``counter_clear_meets_count_8_1_10`` corrupts one request message in each of 18 rounds and clears
CRC_ERROR with a write issued 0 to 17 cycles after the message is queued, one cycle later in each
round. The clears so run from writes that the count follows, through the write that the count
meets and is lost to (W = E + 2 in section 15.2 of the specification), to writes that find the
count already in the counter. The counter read after each round is compared with the model, and
both a kept and a cleared count must occur.

``sync_ctrl_limits_8_1_10`` runs SYNC_CTRL at its limits under traffic. With LOSS 255 the timing
card stops for 855 slots, more than three wraps of an 8-bit count, and SYNC_LOSS must be counted
exactly once. After the pulses return, TOLERANCE 3, CONFIRM 0 and LOSS 0 are committed. Phase steps
of 3 cycles must then raise no RESYNC, a step of (S − 1)/2 cycles late and one early must each raise
exactly one, and pulses in every other slot must count a loss in each slot without one.
``resync_all_limits_16_4_14`` is the re-sync test with LAUNCH_OFFSET 63 on every port, CFG_LEAD 15,
CFG_DELAY 7, MC_J 127, MC_SLOTS 31 and both weights at 15, so that every value used in the slews
acts at its limit.

``slot_number_wrap_8_1_10`` runs past slot 65535, where the slot number wraps (every 1.34 ms at
S = 12). It reads SLOT every 4,096 slots and back to back from three slots before the wrap to
eight slots after it, and each read must return a slot number of its own cycles. CFG_DELAY rises
by four 40 slots before the wrap and falls by four three slots before it, so the matchings that
own no data slot straddle the wrap. Exactly four matchings of the run must own none.

``history_edges_13_2_11`` sends refresh ack tags and credit tags on both sides of the history
limits of sections 6.2 and 7.1 of the specification, 14 to 18 slots back for refreshes and 13 to
17 data slots back for credit reports. One arrival per slot keeps the refreshed VOQ and the
reported output granted in every slot, so the oldest entry of each history holds a grant, and
their backlog is small, so that R − G and F − G land near 0. REFRESH_DROP must count exactly the
refreshes with d above 16 and CREDIT_DROP the reports with d above 15. Every VOQ count and credit
must then equal the line cards again. A copy of the reference model that leaves out the oldest
entry of either history, run against the unchanged model, fails this test.

``request_fields_filler_13_2_11`` runs traffic from line cards that set the reserved bits of words
2 and 5, fill the port, class and count of absent increments and refreshes and the bitmap of
absent announces, put the start code 0xFB5A inside their messages in bitmap bits at PORTS or above,
and send idle words other than 0x07070707 between messages, some with 0xFB5A in bits 15:0. No
event may be raised. ``field_errors_every_kind_8_1_10`` has three line cards send 12 messages each
with the bad fields of section 5.6 in turn: increment 0 with a bad port or class beside a good
increment 1, a refresh with a bad class, an announce with a bad class or with no bit below PORTS,
and all of them at once. FIELD_ERROR must count each message once, and the good increment must
still be applied. ``announce_above_ports_8_1_10`` is the same test with three line cards that each
send six announces with only bitmap bit 40 set, numbered as the next expected cell and sent while
their multicast queue is empty. Each must count FIELD_ERROR once and be discarded, so that the
expected announce number stays and the next real announce raises no ANNOUNCE_DROP.

``lane_drop_bad_field_8_1_10`` has one line card send three bursts of five messages back to back.
The last message of each burst is discarded with LANE_DROP and carries a refresh of port 63.
FIELD_ERROR must stay 0 with its interrupt enabled, because the field checks apply only to a
message placed in the lane buffer.

``commit_zero_written_8_1_10`` stages OUT_ENABLE with output 3 disabled under traffic and writes
COMMIT without bit 0 twice, as 0 and as 0xFFFFFFFE, with every strobe set. COMMIT_PENDING must
stay 0 and output 3 must still be granted in the 40 slots after each write. A write of 1 then
commits the change, after which output 3 must get no grant.

``delay_alternate_stale_word_8_1_10`` runs traffic at load 0.8 and CFG_DELAY 4, so that every data
slot is owned and most carry grants, then commits CFG_DELAY 1 and 7 in turn at 300 consecutive
boundaries. The data slots of one parity are then never owned, and each must launch the empty
configuration word, also when its number modulo 256 comes round again. At least half the
matchings of the commits, less two, must own no data slot.

``resync_wide_pulse_16_4_12`` is the re-sync test with sync pulses 15 cycles wide, longer than a
slot, every second slot. Only the rising edge may count. ``register_map_sweep_pprot_8_1_10`` is the
register sweep with every PPROT value in turn, which the block must ignore.

``mc_weight_top_range_16_4_12`` blocks two outputs without credit while 14 inputs receive one
multicast cell each, 60 slots apart, so their HOL cells age up to saturation. When the outputs
drain, the inputs compete at WEIGHT_A 15 and WEIGHT_F 15 with weights from about 5,000 to 15,570,
on both sides of bit 13 of the 14-bit weight. Each released output must go to its heaviest valid
requester. ``mc_hol_bound_broadcast_a1_f4_13_2_11`` checks the HOL bound at WEIGHT_A 1 and
WEIGHT_F 4 (64 matchings at 13 ports) with broadcast cells from three inputs against
single-output cells from the others. The offered load is above what the outputs can carry, so the
line cards' queues grow during the run and drain after it.

``announce_full_queue_at_retire_*`` meet an announce into a full multicast queue with the retire of
its HOL cell, in twelve rounds under traffic. One input queues five single-output cells for one
output, and neither carries other traffic. The line card of that output reports no free cell, so
four cells are taken and the HOL cell waits. The line card of the input then announces the fifth
cell in its message of a chosen slot X, and that of the output reports its free cells again in the
message of slot X − 1. The output is eligible again in M(X + 1), the HOL cell retires with it, and
the announce applied in slot X + 1 finds the queue full. The retire is made first, so the grant
message of M(X + 1) must show the retire and an expected sequence number five past the HOL cell.
Each round must reach its corner, and ANNOUNCE_DROP must stay 0. The test prints the rounds that
reached it and every retire of the run, at any input, that such an announce met.

Four tests combine conditions that the other tests create only one at a time. The reset test
takes the error options of the link error and lost grant tests, which then run from the start of
traffic through both resets, their quiet slots and the restart handshakes, and stop 300 slots
before the drain. The tests are listed in the table below.

=========================================  ===================================================================
Test                                       Case and check
=========================================  ===================================================================
reset_mid_traffic_link_errors_16_4_12      the reset test with 2 % CRC errors, 2 % lost request messages,
                                           0.5 % skipped sequence numbers and 3 % lost grant messages. Every
                                           port must restart and every cell must be delivered or lost in a reset
register_changes_high_fanout_16_4_12       the register test under multicast with a mean fanout of 12 of the 16
                                           outputs, so that offset, CFG_LEAD and CFG_DELAY changes and the
                                           commit in a slew meet cells served over several matchings
resync_hot_spot_16_4_12                    the re-sync test with a pulse every fourth slot and a fifth of the
                                           unicast cells sent to output 5, which is offered about 2.4 cells per
                                           slot, so that its backlog grows through every slew and drains after
lost_grant_messages_few_credits_11_3_15    the lost grant test with egress buffers of four cells, each drained
                                           with a probability of 0.7 per data slot, so that most grants wait on
                                           credit while grant messages are lost
=========================================  ===================================================================

``reset_stale_restart_ack`` is counterexample 3 of the link protocol model as a test. The grant
links have the longest fiber delay, in whole slots, that two limits of the specification allow. The
quiet slots at their reset value must cover R of section 5.7, and the tag of a credit report must
stay within the 16 data slots of the credit history of section 7.1, although it lags by the fiber
and by the time that the crossbar model takes to count a cell into its egress buffer. The test
derives both from the parameter set and its setup and prints them. In ``make test`` the credit
history is the tighter limit at both sets, with six slots at 8_1_10 (eleven under the quiet slots)
and seven at 24_4_16 (thirteen). A longer fiber leaves every credit report outside the history, so
credits only fall and the run stops with every output at 0. A port restarts late in a run with one
unicast cell to its own output, and its line card refreshes that VOQ in every message. The first
matching with the port live grants the cell, and the block is reset while that grant message is on
the fiber and the line card is still acknowledging. The next run starts at once, so acknowledgements
that report the sent cell reach its quiet slots. The port must restart with a VOQ count of 0, the
cell must be lost once with its data slot and never granted again, and every VOQ count and credit
must heal. The same test run once on the model with QUIET_SLOTS at 0 failed with a grant to the
empty VOQ. Both resets of the test also make an APB access whose access phase starts in the first
cycle after the RAM clear, and ``reset_mid_traffic_restart_*`` make a write and a read in the first
cycle after ``rst_n`` rises.

``fibers_skew_cancelled_*`` give every port a grant fiber and a control fiber of its own length,
drawn on the test's seed from the ranges of its list line, with the shortest and the longest grant
fiber always present and most fibers not a whole number of slots. The shortest and the longest
grant fiber are 2·S cycles apart, and the LAUNCH_OFFSET of each port is the longest grant fiber
less its own, so the offsets cancel the skew and span their whole range. Isolated cells come first,
and each must be granted exactly two matchings after the slot of its request message. Unicast and
multicast traffic then runs. The grant messages of one matching must reach every line card in the
same cycle, and LANE_PHASE of every port must read the phase at which its line card aims, (S − 4)/2
rounded down, the middle of the window of section 5.8 of the specification. The earliest grant must
still come two matchings after the request, and no event may be raised. The test prints R of
section 5.7 for its fibers and fails if the quiet slots at their reset value do not cover it. The
tests are listed in the table below.

=====================================  ====================================================================
Test                                   Case and check
=====================================  ====================================================================
fibers_skew_cancelled_8_1_10           grant fibers of 3 to 23 cycles and control fibers of 2 to 17 cycles,
                                       offsets of 0 to 20 cycles
fibers_skew_cancelled_slew_13_2_11     grant and control fibers of 5 to 27 cycles, offsets of 0 to 22 cycles,
                                       and phase steps of 3, −4 and 2 cycles that slew the timebase under
                                       traffic, in which no message may cross the cut-off
fibers_skew_cancelled_reset_24_4_16    grant fibers of 7 to 39 cycles and control fibers of 1 to 40 cycles,
                                       offsets of 0 to 32 cycles, and a reset in mid-traffic with messages
                                       on the fibers. The offsets are written again before the restart, and
                                       only the events that a reset test may not raise are checked
fibers_skew_cancelled_64_4_12          grant and control fibers of 2 to 26 cycles, offsets of 0 to 24 cycles
=====================================  ====================================================================

``restart_message_burst_*`` start the block three times under traffic, once from bring-up with
QUIET_SLOTS at 16 and after two resets with QUIET_SLOTS at 0 and 2. In each start the line cards of
half the ports, every other port and then the other half in turn, send their first acknowledgement
from slot QUIET_SLOTS on as two messages back to back and leave the next slot without a message. The
restart message and a later message of the same lane then end in one slot, which section 17 of the
specification covers. The grant message of the matching before the port turns live must echo the
restart message, that of the first live matching the second message, and the port must turn live two
slots after the burst. In the first and third start the line cards complete their messages early in
the slot, so that the second message ends by the cut-off and waits behind the restart message with
LANE_SLIP. In the second they keep the usual phase, at which the second message ends after the
cut-off at 8_1_10 and 13_2_11 and enters the emptied buffer without one. LANE_SLIP must count
exactly the bursts that end by the cut-off, and SEQ_GAP must stay 0. The test prints the number of
restarts that had both messages in one slot and fails unless every burst port had one.

``lane_phase_quiet_slots_8_1_10`` resets the block after a drained run and starts it again with
QUIET_SLOTS at its reset value of 16. The restart acknowledgements of the line cards fall in the
quiet slots and are ignored (section 5.7 of the specification), and LANE_PHASE of every port is
read in turn until the first port is live. Every port must show VALID before then. The line card
of port 1 then leaves restart_ack out until every other port is live and moves its phase by two
cycles, and LANE_PHASE[1] must follow the move while the port still awaits restart. Once traffic
runs, every port must show the phase read last before its restart.

The block has one clock domain and one reset, so each reset test resets the whole block. The
``reset_first_*`` tests put an access or an event into the first cycles after a reset, once with
the block drained and idle when ``rst_n`` asserts and once, in the ``_traffic`` variants, in
mid-traffic with grant messages on their way and line cards still sending. Let r be the first
cycle with ``rst_n`` high and T = r + 2 + 2·PORTS the first cycle after the RAM clear. The cases
are listed in the table below.

===================  ===========================================================================
Test                 Case and check
===================  ===========================================================================
reset_first_write    Four resets, each with a write of INT_ENABLE whose access phase starts in
                     r, in r + 2 (the first cycle after the internal reset), in T − 1 and in T.
                     Each write completes in T + 1 and the value reads back.
reset_first_read     The same four starting cycles with a read of STATUS. Each read completes in
                     T + 1 and returns 0, the contents of cycle T with INIT_BUSY clear.
reset_first_events   A request message that straddles the release of ``rst_n``, one with a bad
                     CRC from r + 2 and restart messages from T − 1 and from T, sync pulses that
                     rise in r + 2 and in T, and a write of 1s to INT_STATUS whose access phase
                     starts in T. None may start the scheduler, count an event, set a lane phase
                     or raise ``irq_o``, and after ENABLE is committed STATUS must show
                     WAIT_SYNC until a new pulse. In the traffic variant ``irq_o`` is high from a
                     bad field when ``rst_n`` asserts and must be low in the first reset cycle.
===================  ===========================================================================

Every cycle of these tests is also compared with the model, PREADY, PRDATA and ``irq_o``
included. After each reset the scheduler is started again, and traffic then runs to a drain with
every cell accounted for.

The commit tests place the write of COMMIT in a chosen cycle t, under unicast and multicast
traffic, so that commits land in every cycle of the slot, the cycle before a boundary and the
boundary itself included. A change is one of WEIGHT_A, WEIGHT_F, MC_J, MC_SLOTS, IN_ENABLE,
OUT_ENABLE, LAUNCH_OFFSET, CFG_DELAY, CFG_LEAD and ENABLE, or all of them together, with values
that act as the limits among them (MC_J 127, MC_SLOTS 31, LAUNCH_OFFSET 63, CFG_LEAD 15,
CFG_DELAY 0). A commit that misses its cycle fails the test. The matching records must show the
new MC_J and CFG_DELAY in M(m) of the first boundary b(m) ≥ t + 2 and the old ones in M(m − 1),
which checks the model's commit rule against the specification. Each commit is placed once no
CFG_LEAD rise is pending, so that it lands in its cycle. The slew tests step the timing card's
phase by 1 to (S − 1)/2 − 1 cycles every few pulses, late and early in turn, with TOLERANCE 0 and
CONFIRM 1, and also change SYNC_CTRL. They aim commits from the length plan and fail unless every
cycle of the slots of S − 1 and S + 1 cycles took a commit, their first two and last two cycles
for every kind of change, and a CFG_LEAD rise from 0 to S − 2 reserved a data slot of S − 1 cycles
and held its empty configuration word for one cycle. The tests are listed in the table below.

========================================  ====================================================================
Test                                      Case and check
========================================  ====================================================================
commit_every_cycle_8_1_10                 every change committed in each of the 10 cycles, three times over
commit_every_cycle_13_2_11                every change committed in each of the 11 cycles, three times over
commit_every_cycle_16_4_14                every change committed in each of the 14 cycles, twice over
commit_every_cycle_24_4_16                every change committed in each of the 16 cycles, twice over
commit_every_cycle_slew_8_1_10            changes in turn under slews of up to 3 cycles, slots of 9 and 11
commit_every_cycle_slew_13_2_11           changes in turn under slews of up to 4 cycles, slots of 10 and 12
commit_every_cycle_slew_16_4_14           changes in turn under slews of up to 5 cycles, slots of 13 and 15
commit_every_cycle_slew_24_4_16           changes in turn under slews of up to 6 cycles, slots of 15 and 17
enable_toggle_every_cycle_8_1_10          ENABLE alone cleared and set in each of the 10 cycles, four times
enable_toggle_every_cycle_slew_13_2_11    ENABLE and the all-at-once change in turn under slews
enable_toggle_every_cycle_24_4_16         ENABLE alone cleared and set in each of the 16 cycles, four times
start_near_sync_8_1_10                    the 27 starts of the next table at 8_1_10
start_near_sync_13_2_11                   the 27 starts of the next table at 13_2_11
start_near_sync_16_4_14                   the 27 starts of the next table at 16_4_14
start_near_sync_24_4_16                   the 27 starts of the next table at 24_4_16
========================================  ====================================================================

``commit_pairs_slew_*`` land a first commit in each cycle of the slot in turn, twice over, under
the phase steps of the slew tests, and follow it at once with a second one. Either a staged write
comes first and is held until the boundary at which the first commit takes effect, or the second
COMMIT is itself held until that boundary and a staged write behind it until the next one. Every
held transfer must complete in its boundary cycle, and the matching records must show the MC_J and
CFG_DELAY of each commit from its own boundary on.

The ``lead_*`` tests change TIMING under unicast load 0.9 and multicast rate 0.02. Each test
commits a list of CFG_DELAY and CFG_LEAD values back to back, writing each one as soon as the
commit before it has taken effect, so that a commit behind a rise waits until b(x0 + 1). The list
runs three times (four in the slew tests), and the starting values are committed again after each
run. Every rise must reserve a data slot in the model's records, and the tests print the distance
from each rise to its reserved slot. The cases are listed in the table below, with the starting
CFG_DELAY D and CFG_LEAD 0.

======================================  ======================================================================
Test                                    Case and check
======================================  ======================================================================
lead_rise_with_delay_fall_2_13_2_11     CFG_DELAY 2 to 1 and CFG_LEAD 0 to 4 in one commit, x0 = c + 3
lead_rise_with_delay_fall_7_16_4_14     CFG_DELAY 7 to 1 and CFG_LEAD 0 to 6 in one commit, x0 = c + 8
lead_rise_after_delay_fall_7_8_1_10     CFG_DELAY 7 to 1 at b(c − 1), CFG_LEAD 0 to 4 at b(c), x0 = c + 7
lead_rise_after_delay_fall_2_24_4_16    CFG_DELAY 2 to 1 at b(c − 1), CFG_LEAD 0 to 8 at b(c), x0 = c + 2
lead_rise_then_delay_fall_2_8_1_10      CFG_LEAD 0 to 4, then CFG_DELAY 2 to 1 at the next commit
lead_rise_then_delay_fall_7_13_2_11     CFG_LEAD 0 to 6, then CFG_DELAY 7 to 1 at the next commit
lead_rise_then_fall_1_8_1_10            CFG_LEAD 0 to 8 and then 4 at D = 1
lead_rise_then_fall_2_16_4_14           CFG_LEAD 0 to 8 and then 4 at D = 2
lead_rise_then_fall_7_24_4_16           CFG_LEAD 0 to 8 and then 4 at D = 7
lead_rise_then_rise_1_13_2_11           CFG_LEAD 0 to 4 and then 8 at D = 1
lead_rise_then_rise_2_8_1_10            CFG_LEAD 0 to 4 and then 8 at D = 2
lead_rise_then_rise_7_16_4_14           CFG_LEAD 0 to 4 and then 12 at D = 7
lead_rise_to_limit_8_1_10               CFG_LEAD 0 to 8 (S − 2), back to 0, then 15, which acts as 8
lead_rise_to_limit_24_4_16              CFG_LEAD 0 to 14 (S − 2), back to 0, then 15, which acts as 14
lead_rise_in_slew_8_1_10                CFG_LEAD 0 to 8 with x0 in a slot slewed to 9 cycles, so that the
                                        word of x0 is held one cycle, four times
lead_rise_in_slew_13_2_11               CFG_LEAD 0 to 9 with x0 in a slot slewed to 10 cycles, four times
lead_changes_back_to_back_16_4_14       four fixed changes, then 60 random CFG_DELAY and CFG_LEAD values
lead_changes_back_to_back_64_4_12       four fixed changes twice, then 40 random values
lead_rise_at_slot_wrap_8_1_10           CFG_LEAD 0 to 8 at the boundary at which the slot number wraps to 0,
                                        which must reserve a data slot, once
lead_rise_with_delay_rise_1_8_1_10      CFG_DELAY 1 to 7 and CFG_LEAD 0 to 8 in one commit, x0 = c + 8
lead_rise_with_delay_rise_2_24_4_16     CFG_DELAY 2 to 6 and CFG_LEAD 0 to 14 in one commit, x0 = c + 7
lead_fall_then_rise_pending_8_1_10      from CFG_LEAD 3 at D = 7, a rise to 6, then 1 and 8 committed while
                                        it is pending, so that 1 lands at b(x0 + 1) and 8 rises from 1
lead_fall_then_rise_pending_24_4_16     from CFG_LEAD 4 at D = 2, a rise to 10, then 2 and 14 in the same way
lead_rise_to_limit_8_1_16               CFG_LEAD 0 to 14 (S − 2), back to 0, then 15, with 8 ports at S = 16
lead_rise_in_slew_8_1_16                CFG_LEAD 0 to 14 with x0 in a slot slewed to 15 cycles, four times
======================================  ======================================================================

Before each rise the slew tests step the timing card's phase back by S/2 − 1 cycles. They write the
commit at the start of a slot once the length plan shows slot c + 1 + D at S − 1 cycles, and fail
unless some configuration word was held for one cycle.

Three further scenarios commit a rise while another operation meets it. Each test starts from the
CFG_DELAY and CFG_LEAD of its list line and raises CFG_LEAD to S − 2 under unicast and multicast
traffic. For every rise the model's record of M(c) must reserve the data slot that section 11.2
of the specification gives, and the word of x0 must be launched with the old lead and the word of
x0 + 1 with the new one, as the grant messages measure them. INT_ENABLE holds LAUNCH_LATE, so
``irq_o`` would rise with any late grant message, and COUNTER[12] must read 0 at the end. Every
scenario but the last case runs at 8_1_10 and at 24_4_16, and the re-sync scenario also at 8_1_16.
At 64 ports the three scenarios and a rise into slots slewed to nine cycles run at 64_4_10 from
``dv/tests/cases/long.list``, because that set is built only for the longer runs. The cases are
listed in the table below.

======================================  ======================================================================
Tests                                   Case and check
======================================  ======================================================================
lead_rise_with_changes_*                the rise in one commit with each of: LAUNCH_OFFSET of four ports
                                        raised to 2·S, the same offsets falling from 2·S, two outputs
                                        disabled, two inputs disabled, ENABLE cleared, MC_CTRL, SYNC_CTRL,
                                        CFG_DELAY 4 to 7, CFG_DELAY 4 to 1, and all of these but the pause
                                        and the CFG_DELAY fall together. M(c) must grant nothing and carry
                                        the new values and masks. A commit that undoes the change is
                                        written at once and must wait, so M(x0) shows the MC_J before it and
                                        M(x0 + 1) its own. Copies of the disabled outputs must be pruned
lead_rise_in_resync_*                   TOLERANCE 0 and CONFIRM 1, with a rise whose x0 lies in a slot of
                                        S + 1 and one of S − 1 cycles, a phase step late and early made as
                                        M(c) is merged, so that RESYNC is raised while the rise is pending,
                                        the offsets of four ports falling from 2·S through slots of S − 1
                                        cycles, in which the launch rule leaves no gap between two grant
                                        messages of a port, and the timing card stopped before the commit,
                                        so that SYNC_LOSS is raised while the rise is pending
lead_reset_pending_*                    a reset in mid-traffic while a rise is pending and offsets fall from
                                        2·S, asserted at b(c + 1), in the launch cycle of the word of x0 and
                                        at b(x0). In the last round a commit waits behind the rise and a
                                        staged write behind the commit. The first access has its access
                                        phase in T and must complete in T + 1: a COMMIT, a read of TIMING,
                                        which must return its reset value, or the held write. A commit
                                        after the reset must take effect within a slot, and a rise at b(1)
                                        of the next run must reserve data slot 2 + D
lead_reset_held_write_release_8_1_10    the same reset asserted at b(x0 + 1), the cycle in which the held
                                        write is due to complete, which must then complete in T + 1
======================================  ======================================================================

``lead_reset_held_write_release_8_1_10`` found a fault of the harness, which took the expected
PREADY from the model before the model saw ``rst_n`` of the cycle and so expected the held write
to complete in the first cycle of the reset. The harness and the model run as the device under
test were corrected to expect PREADY low in every cycle in which ``rst_n`` is low.

``start_near_sync_*`` reset the drained block 27 times and start the scheduler with a commit close
to the first sync pulse, in both orders. T is the cycle in which the pulse is seen, and b(0) must
be T + 1 for the first pulse seen while ENABLE is active, which the test checks on the model. The
rounds are listed in the table below.

=======  ===================================================================================
Rounds   Case and check
=======  ===================================================================================
7        ENABLE and every other staged value, RESTART_CTRL included, in one commit that
         takes effect at a stopped boundary b, and the first pulse seen in b − 2, b − 1, b,
         b + 1, b + 2, b + S − 1 or b + S. A pulse before b is ignored and the next one
         starts the scheduler. M(0) must carry the committed values.
20       ENABLE active, the pulse seen in cycle 0, 1, S/2 or S − 1 of a stopped slot, and the
         commit of every other value landing in T − 3 to T + 1. A commit with t + 2 ≤ T + 1
         reaches M(0), a later one M(1).
=======  ===================================================================================

On commit 2879cae ``.ci/run`` ran ``make test`` with 521 passed and 0 failed, the six added being
the second-cell tests of speedup mode. On commit a66a6cf it gave 515 passed, which are the
224 top-level tests of ``top.list`` that are not known issues, the match-size report of
``unicast_bernoulli_64_4_12`` and 290 unit testbench runs. On commit 1da3dac it gave 510 passed,
with 219 top-level tests. The two known issues of
``dv/tests/cases/known_issues.list`` that the list runs, ``mc_target_hol_latency_j8`` and
``mc_target_cell_delay_j8``, failed as listed. The release-era run, on commit fbc8faa before
speedup-two mode, gave 237 passed and 0 failed, with the 161 top-level tests of that list at all
nine sets, the same match-size report and the checks of the five unit testbenches. The five
16_4_12 lines of the edge tests of section 2.1 joined the list after the run of commit 1da3dac.

``make -C dv test-long`` also builds the unit testbenches at 64_4_12 and runs
``resync_steps_drift_loss_64_4_10``, in which the phase steps and the drift slew the timebase both
ways at S = 10 with the bound checkers on. It ran on the RTL of commit 07928e3, before the stage
strobes and configuration copies of section 19.4 of the specification, and again on commit
ebb07e4, before the release changes, with the same figures. Each run gave 13
passed and 0 failed, with
``mc_target_cell_delay_j8_long`` failing as a listed known issue. The 13 are the other eight tests
of the list, the four unit testbenches and the match-size report of
``unicast_bernoulli_90_64_4_10``. The lx_voq testbench passed
at 64_4_12 with 15,419 request checks, 32,796 refreshes used, 7,649 dropped and 23,327 merged
operations. The re-sync run passed with 1,536 matchings checked over 1,539 running slots, 10
resync events and one sync loss. On commits 105d954 and 735f1ec (the release RTL) the whole list gave 17 passed and 0
failed, ``mc_target_cell_delay_j8_long`` again failing as listed (1.166 times pure WBA on
735f1ec).

2.1 Edges of the Specification
------------------------------

Most tests compare the block with the reference model in every cycle, which cannot find a rule
that both read the same wrong way. The tests below place one case on an edge of a rule and check
the outcome on the block's own outputs (grant messages, register reads and ``irq_o``) against a
value worked out from the specification, besides the model comparison. They carry no random
traffic. Each runs at 8_1_10, 24_4_16 and 16_4_12. The line cards set chosen fields of the
request message of a chosen slot (ack tag, refresh, free count and credit tag), and can hold cells
whose increment never reaches the block, as if lost on the link. Boundaries b(m) are taken from the grant messages (word 0 in b(m + 1) + 2 + k). A read is
placed so that its wait state falls in a chosen cycle, and a write so that it completes in one.

The tests and their expected outcomes are listed in the table below, with the section of the
specification that each comes from.

.. list-table::
   :header-rows: 1
   :widths: 20 28 40 12

   * - Test
     - Spot
     - Expected outcome
     - Section
   * - ``refresh_history_edge_*``
     - Refresh at d = 15, 16 and 17, with the only grant of its VOQ in M(A + 1) or M(A). The
       refresh reports the count that the line card had at A, plus three cells whose
       increment was lost.
     - Used up to d = 16, counting a grant in M(A + 1) but not one in M(A). Exactly the three
       cells are then granted, from M(m + 1) on. At d = 17 the refresh is dropped, REFRESH_DROP
       counts it and no cell is granted.
     - 6.2
   * - ``credit_history_edge_*``
     - Credit report with F = 3 at d = 14, 15 and 16, with one grant in data slot T + 1 or T.
       Every other report is 40 data slots old and dropped.
     - Used up to d = 15, giving a credit of 2 for a grant in T + 1 and 3 for one in T, spent
       one grant per matching from M(m + 1). At d = 16 the credit stays 0.
     - 7.1
   * - ``mc_threshold_effective_*``
     - Five inputs released at once, ranked by age, of which two are effective: inputs 1
       {0, 1}, 2 {1}, 3 {0}, 6 {2} and 4 {0, 2}, at j = 1, 2, 3, 8 and 64.
     - With j = 2 (exactly j effective) and above, pure WBA: input 1 takes outputs 0 and 1,
       input 6 output 2. With j = 1, output 2 goes round-robin after input 1, to input 4.
     - 9.2, 9.3
   * - ``mc_prune_held_hol_*``
     - HOL cell X {2, 3} waits on output 3 without credit, with cell Y {3} behind it. Output 3
       is disabled by a commit at b(e) and enabled again at b(e + 1), b(e + 2) or later.
     - M(e − 1) shows X with residue {3}. M(e) retires X with nothing served. In M(e + 1) Y keeps
       residue {3} when output 3 is enabled again at b(e + 1), and is retired by pruning
       otherwise.
     - 8.2, 4.5
   * - ``voq_clamp_cycle_*``
     - VOQ_CLAMP by a refresh below zero (k = 3), and by increment 0 or 1 (k = 1, 2) onto a
       counter refreshed to 4095, on an odd and an even input.
     - Raised in E = b(m) + 2 + 2·k + (i mod 2). A counter read whose wait state is in E + 2
       returns 0 and one in E + 3 returns 1. ``irq_o`` is low in E + 3 and high in E + 4.
     - 15.1, 15.2
   * - ``clear_meets_event_*``
     - CRC_ERROR raised in E = t + 2, against a counter clear or an INT_STATUS W1C that
       completes in W = E to E + 4.
     - The counter keeps the count for W ≤ E + 1 and loses it from W = E + 2. The INT_STATUS bit
       stays set for W ≤ E + 2, where the event wins over the clear, and is cleared from
       W = E + 3.
     - 15.1, 15.2
   * - ``restart_full_mc_queue_*``
     - Reset while input 1 holds four cells (numbers 3 to 6) behind a HOL cell waiting for
       credit, with two more in its line card. A fifth announce is sent before the reset and
       after the restart.
     - The fifth announce is dropped with ANNOUNCE_DROP each time. After the restart the first
       HOL cell is number 0, at most four cells are queued, and the six cells retire in order
       0 to 5.
     - 5.7, 8.1

Messages are ignored until the restart message is applied (section 5.7 of the specification), so
the multicast queue is already empty when the restart empties it. The queue of four cells is lost
to the reset, and ``restart_full_mc_queue_*`` checks the numbering and the queue depth that
follow.

Each test was also run with one of the misreadings listed in the table below put into the
reference model, which then stood for both the device under test and the reference, so that the
comparison could not see it. Every such run failed, on the test's own check, or for the refresh
window without M(A + 1) on the line card's check of a grant without a cell.

==========================  ================================================================
Test                        Misreading
==========================  ================================================================
refresh_history_edge        refresh window of 15 matchings, or G without M(A + 1)
credit_history_edge         credit window of 16 data slots, or G with data slot T
mc_threshold_effective      T taken as the rank of the j-th valid input
mc_prune_held_hol           residue not masked by OUT_ENABLE
voq_clamp_cycle             VOQ_CLAMP without the (i mod 2) cycle
clear_meets_event           counter clear applied before the count of the same cycle
==========================  ================================================================

2.2 Seed Sweep
--------------

``make -C dv sweep`` runs the random tests of ``dv/tests/cases/top.list`` on other seeds, outside
CI. For each set of SWEEP_SETS it writes the list lines of the sets mapped to it (SWEEP_MAP) under
the build folder, one line for every seed of SWEEP_SEEDS with the seed column replaced, and runs
them SWEEP_JOBS at a time on the harness of that set with the bound checkers on.
``make -C dv sweep-summary`` then runs the match-size report of every dump, as ``make test`` does,
and ends with the count of passed and failed runs. A failed run of a test named in
``dv/tests/cases/known_issues.list`` is counted apart.

A test listed at 8_1_10 or 64_4_12 runs at its own set, and the tests listed at 16_4_12, 16_4_14
and 24_4_16 run at 16_4_12. The tests at 11_3_15, 13_2_11, 37_3_13 and 8_1_16 are not swept, and
SWEEP_MAP maps no planes set, so the planes tests of section 2.5 have not been swept. A
test is swept when its scenario draws traffic, errors, events or register data from the seed.
``register_map_sweep_*`` are swept because the data and strobes of their second pass come from
the seed and every read is compared with the model, although their output digest does not change
with it. The tests left out are named in ``dv/tests/cases/sweep_exclude.list`` and in the table
below.

.. list-table::
   :header-rows: 1
   :widths: 42 58

   * - Test
     - Reason
   * - ``mc_all_equal_weights``, ``speedup_mc_all_equal_weights``
     - Directed. Every input is given a class 0 broadcast cell every 2·PORTS slots, and nothing is
       drawn from the seed. Seeds 1001 and 1002 gave the same output digest at 16_4_12 for the
       first, and seeds 2001 to 2008 for the second.
   * - ``speedup_directed_16_4_12``, ``speedup_directed_24_4_16``, ``speedup_directed_64_4_12``
     - Directed. The cases of design review rows R23 and R24 are set up cell by cell, and nothing
       is drawn from the seed. Seeds 2001 to 2008 gave the same output. At 64_4_12 seeds 9001 and
       9002 were run on the model-only harness and gave the log of the list seed, as they did on
       the RTL at 16_4_12. The 64-port RTL was not run for this check.
   * - ``refresh_history_edge_24_4_16``, ``credit_history_edge_24_4_16``,
       ``mc_threshold_effective_24_4_16``, ``mc_prune_held_hol_24_4_16``,
       ``restart_full_mc_queue_24_4_16``, ``voq_clamp_cycle_16_4_12``, ``voq_clamp_cycle_24_4_16``,
       ``clear_meets_event_16_4_12``, ``clear_meets_event_24_4_16``,
       ``voq_clamp_cycle_speedup_16_4_12``
     - Directed edge tests of section 2.1, the last in speedup mode. Their scenarios carry no
       random traffic and draw nothing from the seed. Seeds 2001 to 2008 gave the same output.
   * - ``refresh_history_edge_16_4_12``, ``credit_history_edge_16_4_12``,
       ``mc_threshold_effective_16_4_12``, ``mc_prune_held_hol_16_4_12``,
       ``restart_full_mc_queue_16_4_12``
     - Directed edge tests of section 2.1, on the same scenarios as their 24_4_16 lines, which
       draw nothing from the seed. They joined the list after the last sweep and have not been
       swept.
   * - ``speedup_second_cell_groups_16_4_12``, ``speedup_second_cell_groups_24_4_16``,
       ``speedup_second_cell_arrivals_16_4_12``, ``speedup_second_cell_arrivals_24_4_16`` and their
       64_4_12 lines
     - Directed. Their cells are placed case by case, and nothing is drawn from the seed. They
       joined the list after the last sweep and have not been swept.
   * - ``refresh_history_edge_8_1_10``, ``credit_history_edge_8_1_10``,
       ``mc_threshold_effective_8_1_10``, ``mc_prune_held_hol_8_1_10``,
       ``restart_full_mc_queue_8_1_10``, ``voq_clamp_cycle_8_1_10``, ``clear_meets_event_8_1_10``
     - The same directed edge tests at 8_1_10. On the RTL, seeds 9001 and 9002 gave logs equal to
       that of the list seed, output digest included.
   * - ``fibers_skew_cancelled_reset_24_4_16``
     - Its grant fibers of 7 to 39 cycles skew the ports by 32 cycles, beyond the launch offset
       range of 2·S (24 cycles at S = 12). The harness stops it at cycle 0 at 16_4_12.

The last sweep ran on the RTL and harness of commit 6ff2771 with seeds 1001 to 1020, which no list
had used before, in two batches of ten. The machine was shared with layouts, and three runs went
at a time. The second batch was run with the command below, and the first in the same way set by
set with SWEEP_SEEDS of 1001 to 1010::

   make -C dv sweep SWEEP_SEEDS="1011 1012 1013 1014 1015 1016 1017 1018 1019 1020" \
     SWEEP_DIR=$PWD/build/dv/sweep-1011

The results are given in the table below. The runs count the match-size reports of
``unicast_bernoulli_64_4_12``, one per seed.

========  =====  ==================  ====  ======  ======  ============
Set       Tests  Seeds               Runs  Passed  Failed  Known issues
========  =====  ==================  ====  ======  ======  ============
8_1_10    55     1001 to 1010        550   550     0       0
8_1_10    55     1011 to 1020        550   550     0       0
16_4_12   53     1001 to 1010        530   530     0       0
16_4_12   53     1011 to 1020        530   530     0       0
64_4_12   21     1001 to 1010        220   201     0       19
64_4_12   21     1011 to 1020        220   200     0       20
========  =====  ==================  ====  ======  ======  ============

Every run passed except the listed known issues. ``mc_target_hol_latency_j8`` fails at cycle 0 on
every seed, because the study names no load at which pure WBA reaches a mean HOL time of ten
slots. ``mc_target_cell_delay_j8`` failed on 19 of the 20 seeds. On those seeds its mean cell delay
at j = 8 was 1.155 to 1.237 times that of pure WBA on the same arrivals. Over all 20 seeds the
ratio averaged 1.188, close to the study's 1.19, and seed 1010 passed at 1.137.
``throughput_uniform_95_load_short`` accepted 0.9983 to 0.9992 of the offered cells, and the
unicast match size of ``unicast_bernoulli_64_4_12`` was 0.866 to 0.869 of the maximum.

A first run at 16_4_12 with ``fibers_skew_cancelled_reset_24_4_16`` still included gave 530
passed and 10 failed, the ten being that test on seeds 1001 to 1010, each stopped at cycle 0 by its
fiber skew.

The tests of speedup-two mode were swept on the RTL and harness of commit cc012fc at 16_4_12 only,
with seeds 2001 to 2008, which no list or earlier sweep had used. SWEEP_TESTS and SWEEP_SKIP take
awk patterns on the test name, so the same pattern selected the speedup tests in one run and left
them out in the other, as in the commands below. The 64_4_12 harness was not built for it, so no
64-port test ran::

   make -C dv sweep SWEEP_SETS=16_4_12 SWEEP_SEEDS="2001 2002 2003 2004 2005 2006 2007 2008" \
     SWEEP_TESTS='^speedup_|^voq_clamp_cycle_speedup' SWEEP_DIR=$PWD/build/dv/sweep-speedup
   make -C dv sweep SWEEP_SETS=16_4_12 SWEEP_SEEDS="2001 2002 2003" \
     SWEEP_SKIP='^speedup_|^voq_clamp_cycle_speedup' SWEEP_DIR=$PWD/build/dv/sweep-normal

The results are given in the table below.

===========  =====  ============  ====  ======  ======
Mode         Tests  Seeds         Runs  Passed  Failed
===========  =====  ============  ====  ======  ======
Speedup      29     2001 to 2008  232   232     0
Normal       62     2001 to 2003  186   186     0
===========  =====  ============  ====  ======  ======

Thirteen of these tests gave the same output on every seed, because their stimulus is fixed.
They have since been added to the exclude list and are named in the table of excluded tests
above, so a later sweep leaves them out.

Two later changes were swept in the same way. After the M(m,1) mask of lx_ucm moved to flops
(commit 275a202), the speedup pattern above ran on seeds 3001 to 3008 at 16_4_12, 25 tests a seed,
with 200 passed and 0 failed. After the copies of the multicast-first bit in lx_merge (commit
fbfcc39), every list line mapped to 16_4_12 that the exclude list keeps ran once on seed 4001,
with 78 passed and 0 failed::

   make -C dv sweep SWEEP_SETS=16_4_12 SWEEP_SEEDS="4001" SWEEP_JOBS=3

2.3 Speedup-Two Mode
--------------------

Every scenario of the harness takes ``--speedup``, which writes MODE.SPEEDUP before the start and
checks its read-back. In speedup mode a line card sends the unicast cell of each sub-slot and its
HOL cell in each sub-slot that word 2 of its grant message names. The crossbar model pairs the two
configuration words of a data slot, checks every cell against the word of its sub-slot and checks
that every multicast copy arrives exactly once over the two sub-slots. An egress buffer takes up
to two cells per slot and drains one, and its credit reports follow from that. The scoreboard
checks, in every matching and sub-slot, one input per output, one cell per input, sub-slot 1
eligibility within that of sub-slot 0, strict class priority and disjoint multicast sub-slots
whose union is the served set. It also recomputes the merge of both sub-slots, the unicast-first
placement order included, from the unit results of the model. Word 1 must be launched exactly H
cycles after word 0, and the new fields of word 2 must be 0 in normal mode. The tests are given in
the table below.

=============================================  ==================================================================
Test                                           What it checks
=============================================  ==================================================================
``speedup_unicast_bernoulli_*``                Unicast at load 0.9 at 16_4_12, 24_4_16 and 64_4_12, with sub-slot 1
                                               grants and VOQs granted in both sub-slots
``speedup_latency_fixed_16_4_12``              Request to earliest grant stays three slots
``speedup_mixed_traffic_64_4_12``              Unicast and multicast mixed, both merge orders
``speedup_mc_unicast_first_24_4_16``           Every matching unicast-first, placement against the recomputed merge
``speedup_mc_multicast_first_16_4_12``         Every matching multicast-first, unicast pairs dropped per sub-slot
``speedup_mc_broadcast_all_outputs``           Broadcast to all 64 outputs, outputs serving two inputs
``speedup_mc_all_equal_weights``               All-equal weights, ties with capacity two
``speedup_mc_age_saturation``                  Age saturation at 1023
``speedup_mc_credits_mid_residue``             Credits exhausted mid-residue, credits of exactly one and two
``speedup_credits_exhausted_slow_egress``      Slow egress, eligibility at credit one and two, no egress overflow
``speedup_lost_requests_healed*``              Lost request messages healed by refresh with two grants per slot
``speedup_lost_grant_messages_healed``         Lost grant messages healed
``speedup_mc_j_changed_under_traffic``         j stepped through 8, 0, 64, 1 and 3 under traffic
``speedup_register_changes_*``                 Offsets, CFG_DELAY and CFG_LEAD changes, the lead limited to H − 2
``speedup_delay_alternate_24_4_16``            CFG_DELAY falls and rises in turn
``speedup_lead_rises_*``                       A lead rise reserves a data slot whose two words are empty
``speedup_lead_rise_in_slew_16_4_12``          A lead rise during a slew
``speedup_resync_*``                           Slews lengthen and shorten the word of sub-slot 1
``speedup_reset_mid_traffic_*``                Resets in mid-traffic, MODE written again after each
``speedup_mode_reset_other_mode_*``            Reset under traffic, then a start in the other mode
``speedup_mode_writes_*``                      MODE written before the start, behind a pending commit, in the cycle
                                               before b(0), in b(0) and while running (design review
                                               row R22)
``speedup_mode_absent_*``                      BUILD bit 24 is 0 and MODE stays 0 where S < 12
``speedup_directed_*``                         Design review rows R23 and R24 with their variants, a VOQ of one cell
                                               granted once, a sub-slot 0 grant dropped by the merge and not
                                               requested again
``speedup_port_enables_24_4_16``               Port enables and pause in both sub-slots
``speedup_fibers_skew_cancelled_16_4_12``      Fiber skew cancelled, with slews
``voq_clamp_cycle_speedup_16_4_12``            VOQ_CLAMP on its cycle for operations 1 to 4
``speedup_second_cell_groups_*``               VOQs of one or two cells in several classes and at contended outputs,
                                               the M(m,1) request of each VOQ after M(m,0) took one of its cells,
                                               a second-iteration accept of M(m,0) included
``speedup_second_cell_arrivals_*``             Counts that go from two to one and back to two in consecutive slots
                                               on uncontended VOQs, each grant against the rule of section 20.4
``speedup_target_*_short``                     The targets of section 2.4 on 3,000 slots
``speedup_target_*`` (long)                    The targets of section 2.4 on 20,000 slots
=============================================  ==================================================================

2.4 Speedup Targets
-------------------

The targets of speedup-two mode are measured at 64/4/12 by ``speedup_target_*``. Each run sends
the same arrivals through the RTL in speedup mode and through the reference model in normal mode,
whose results equal those of the RTL in normal mode, and prints both. The short runs take 3,000
slots after a warm-up of 500 and run in ``make test``, and the runs of 20,000 slots are in
``dv/tests/cases/long.list``. VOQ occupancy counts as bounded when the mean of the second half of
the run is at most 1.5 times that of the first half plus one cell and no input holds more than
1,000 cells. The results on commit 1da3dac are given in the table below, the short run first and
the run of 20,000 slots (``make -C dv test-long``) second in each cell.

======================================  ==========================  ==================  ===================
Load                                    Target                      Speedup mode (RTL)  Normal mode (model)
======================================  ==========================  ==================  ===================
Uniform unicast, 99 %                   accepted ≥ 98 % of offered  0.9958, 0.9986      0.9804, 0.9717
2/3 to i and 1/3 to i + 1, 95 %         accepted ≥ 98 % of offered  1.0000, 1.0000      0.9156, 0.9155
Multicast, fanout 4, load 0.748, j = 8  mean cell delay ≤ half      1.326, 1.323 slots  11.68, 11.61 slots
======================================  ==========================  ==================  ===================

In the short uniform run the mean VOQ occupancy was 10.9 and 16.4 cells per input in the two
halves, the largest input held 35 cells and the largest egress buffer 23 of 32. Over 20,000 slots
it was 23.4 and 30.2 cells, 59 at most, and 23 of 32 in the egress buffers. In the short run the
random draw offered output 11 1.032 cells per slot, more than it can take, so the occupancy still
grows slowly. In normal mode on the same arrivals it was 47.0 and 75.2 cells. In the run with two outputs per input
it was 3.8 cells in both halves, against 107 and 228 in normal mode.

2.5 Crossbar Planes
-------------------

The crossbar planes are tested at the sets 8_1_10_2, 16_4_12_2, 24_4_16_4 and 64_4_12_4. At these
sets the line cards, the crossbar model and the scoreboard of every test check the planes as
follows.

* Line cards. A line card takes the plane of matching 0 from bits 1:0 of word 2 of its grant
  message, and that of matching 1 as the same plane with bit 0 inverted. It sends the cell of
  matching k for the data slot of the message on its own lane into that plane.
* Crossbar model. The model keeps one bus per plane and one lane per input and plane. The selects
  and parity of a bus may change only in a cycle in which its valid is set, each data slot must
  launch words on exactly the planes of its turn group, and each word must be held for T data
  slots. A lane that starts a cell is busy for T data slots and may not start another. In every
  data slot the selects of each plane must match the matching that goes to that plane, with every
  unmatched output on an idle input, every cell must be switched to each of its outputs, and every
  grant must arrive exactly once. The egress takes the cells of a data slot in the order of their
  matchings.
* Enables. The harness keeps the plane and lane enables of every commit with the boundary at which
  they take effect. The turn of each matching that owns a data slot must follow the turn rule of
  section 21.1 of the specification, worked out by the harness from the PLANE_ENABLE of the commit
  that governs the matching, and no grant, cell or received copy may use a plane or lane that this
  commit disables. The cells of words computed before a disabling commit that are carried on the
  disabled plane or lane are counted.
* Scoreboard. The plane field of every grant message must follow the turn rule for its data tag.
  In each matching of the model's record of every slot an output takes at most one input and an
  input sends at most one cell, from its own requests and only between inputs and outputs that the
  model makes eligible in that matching, with strict class priority where K = 2. The buses of all
  planes are compared with the model in every cycle. With planes the scoreboard does not recompute
  the multicast placement of section 2.3, which is then checked by the comparison with the model
  alone.

The HOL bound that the planes tests check is T·(PORTS + f·PORTS/a − 1) matchings, the bound of
the requirements for j = PORTS stretched by the turn, because an output that only one plane
reaches takes one matching in T. It is 32 matchings at 16_4_12_2 with the usual weights a = 15 and
f = 1.

The tests are the lines of ``dv/tests/cases/top.list`` whose names start with ``planes_``. They
are given in the table below by name pattern. K is 2 in the lines whose names hold ``speedup`` and
1 in the others. The slots are those that the line or its scenario sets, or else the running slots
of the runs given after the table.

.. list-table::
   :header-rows: 1
   :widths: 28 14 44 14

   * - Tests
     - Sets
     - What it checks
     - Slots
   * - ``planes_uniform_95_*``
     - 16_4_12_2, 64_4_12_4
     - Uniform unicast at 0.95 in both K. At least 0.94 of the offered cells accepted in the
       window, no input above 1,000 cells, and each plane's share of the cells between 0.99/P and
       1.01/P
     - 3,000 (16 ports) or 2,000 (64 ports) after 300
   * - ``planes_uniform_99_speedup_*``
     - 16_4_12_2, 64_4_12_4
     - Uniform unicast at 0.99 with K = 2, at least 0.98 of the offered cells accepted
     - as above
   * - ``planes_plane_disable_95_speedup_*``
     - 16_4_12_2, 64_4_12_4
     - K = 2 at 0.95, with plane 0 (16 ports) or plane 1 (64 ports) disabled by a commit under
       traffic. At least 0.94 of the offered cells accepted after the commit, and some cell of a
       word computed before it carried on the disabled plane
     - 3,000 or 2,000 after the commit
   * - ``planes_tx_lane_target_*``
     - 16_4_12_2, 64_4_12_4
     - K = 1 at 0.95, with the transmit lane of input 5 on plane 1 disabled. Input 5 takes the
       lesser of its offered rate and (P − 1)/P cells per slot to within 1 %, and the other inputs
       together at least 0.94 of their offered cells
     - 3,000 or 2,000 after 600
   * - ``planes_r28_rx_lane_16_4_12_2``
     - 16_4_12_2
     - K = 1 at 0.95, with the receive lane of output 5 on plane 1 disabled for 2,000 slots
       (design review row R28). No throughput limit is set
     - 3,239
   * - ``planes_plane_lane_sweep_delays_*``, ``planes_lane_sweep_delays_*``
     - all four
     - At each CFG_DELAY from 1 to 7 (1, 4 and 7 at 64_4_12_4), a plane disabled and enabled
       again, the other plane as well at 16_4_12_2, then a transmit lane and a receive lane, under
       unicast at 0.8 (0.9 with K = 2) and multicast at 0.02. K = 2 in the speedup line at
       16_4_12_2. Some cell of a word computed before a disabling commit must be carried on the
       disabled plane or lane (design review row R29)
     - 1,364 to 3,647
   * - ``planes_pair_one_plane_speedup_24_4_16_4``
     - 24_4_16_4
     - K = 2 at CFG_DELAY 1, 4 and 7, with plane 0 and then plane 3 disabled, so that one pair
       runs with one working plane
     - 2,513
   * - ``planes_r29_disable_plane_1_speedup_24_4_16_4``
     - 24_4_16_4
     - The case of design review row R29: K = 2, CFG_DELAY 3, plane 1 disabled under unicast at
       0.95 and enabled again 400 slots later
     - 1,043
   * - ``planes_r27_*``, ``planes_output_down_mc_*``, ``planes_input_down_mc_*``
     - 16_4_12_2
     - Multicast at 0.15 cells per input and slot with mean fanout four and j = PORTS, while the
       lanes of the cases of design review row R27 are cleared. No HOL cell may wait past the
       bound above once each commit applies
     - 1,601 each
   * - ``planes_r26_mc_first_*``
     - 16_4_12_2, 24_4_16_4
     - Multicast-first turns of each plane at MC_SLOTS 1, 2, 4 and 8, with every plane enabled
       and then with one disabled (design review row R26)
     - 640 per MC_SLOTS and round
   * - ``planes_r30_delay_fall_3_1_16_4_12_2``
     - 16_4_12_2
     - CFG_DELAY 3 to 1, 3 and 1, 100 slots apart (design review row R30)
     - 537
   * - ``planes_delay_falls_rises_*``
     - 16_4_12_2, 24_4_16_4
     - CFG_DELAY stepped from 2 through 1, 6, 2, 5, 1, 4, 3, 7 and 1 in both K, 80 slots apart
     - 957 to 959
   * - ``planes_lead_rise_*``
     - 16_4_12_2, 24_4_16_4
     - The CFG_LEAD scenario of section 2 at T = 2 (16_4_12_2, and 24_4_16_4 with K = 2) and
       T = 4. Every rise must reserve data slots in the model's records
     - 349 to 361
   * - ``planes_resync_16_4_12_2``
     - 16_4_12_2
     - The re-sync scenario of section 2, with plane words held through slewed slots
     - 1,539
   * - ``planes_sync_loss_at_commit_*``
     - 8_1_10_2, 24_4_16_4
     - Commits of LOSS from 6 to 1, 1 to 6, 16 to 1 and 6 to 2 that take effect at the boundary
       at which the count of slots without a pulse is compared with them
     - 169 to 172
   * - ``planes_reset_first_read_24_4_16_4``, ``planes_reset_first_write_16_4_12_2``
     - 24_4_16_4, 16_4_12_2
     - Four resets in mid-traffic with the last plane, the transmit lane of port 2 and the
       receive lane of port 3 on plane 0 disabled, each with a read or write of PLANE_ENABLE whose
       access phase starts in one of the cycles of the ``reset_first_*`` tests. Each access
       completes in the cycle after the RAM clear, a write is staged, a read returns the reset
       value, and the lane enables read their reset values
     - 150 per reset
   * - ``planes_registers_*``
     - all four
     - Reset values and read-back of PLANE_ENABLE and the lane enables, bits of absent planes and
       ports read as 0, then each PLANE_GRANTS counter after a drain against the cells that the
       crossbar model counted on its plane
     - 652 to 669
   * - ``planes_register_map_16_4_12_2``
     - 16_4_12_2
     - The register sweep of section 2, the plane registers included
     - none
   * - ``planes_mc_broadcast_24_4_16_4``, ``planes_mc_all_equal_weights_24_4_16_4``,
       ``planes_mc_credits_mid_residue_24_4_16_4``, ``planes_mc_j_changed_24_4_16_4``
     - 24_4_16_4
     - Corner cases of the requirements with four planes: broadcast, all-equal weights, credits
       exhausted mid-residue with egress buffers of four cells, and j changed to 8, 0, 64, 1 and 3
       under traffic
     - 616 to 2,017
   * - ``planes_lost_requests_healed_24_4_16_4``
     - 24_4_16_4
     - Lost request messages healed by refresh, with four planes
     - 1,330

``dv/tests/cases/long.list`` holds the runs of 20,000 slots of the target lines and nine further
planes lines, among them ``planes_r26_mc_first_speedup_24_4_16_4``. The ten target lines of
20,000 slots passed on commit b212a9a, each run alone by ``dv/tb/run_test.sh`` on the harness
builds of the runs above. Their figures are given in the README. The nine further planes lines of
``long.list`` have not been run against the RTL.

The 38 lines at 8_1_10_2, 16_4_12_2 and 24_4_16_4 ran in ``make test`` on a list of those lines,
on commit 4aed259 with the change of commit b212a9a, and all 38 passed. The seven lines at
64_4_12_4 ran in a second ``make test`` on a list of their own, on the same RTL and harness, and
all seven passed. Both runs also ran the six unit testbenches, which passed.

The targets of the plan of crossbar planes are measured at 16_4_12_2 and 64_4_12_4 in both K. The
short runs in ``make test`` take 3,000 slots at 16 ports and 2,000 at 64 ports, against the
20,000 slots of the targets. The figures of these runs are given in the table below, each read
from the log of the ``make test`` line named beside it.

.. list-table::
   :header-rows: 1
   :widths: 24 22 34 20

   * - Case
     - Target
     - Line of ``make test``
     - Figure
   * - Uniform unicast at 0.95, K = 1
     - accepted ≥ 0.94 of offered
     - ``planes_uniform_95_16_4_12_2``
     - 0.9974
   * -
     -
     - ``planes_uniform_95_64_4_12_4``
     - 0.9959
   * - Uniform unicast at 0.99, K = 2
     - accepted ≥ 0.98 of offered
     - ``planes_uniform_99_speedup_16_4_12_2``
     - 0.9976
   * -
     -
     - ``planes_uniform_99_speedup_64_4_12_4``
     - 0.9940
   * - Uniform unicast at 0.95, K = 1
     - each plane 0.99/P to 1.01/P of the cells
     - ``planes_uniform_95_16_4_12_2``
     - 0.5001, 0.4999
   * -
     -
     - ``planes_uniform_95_64_4_12_4``
     - 0.2502, 0.2500, 0.2499, 0.2499
   * - Uniform unicast at 0.95, K = 2
     - each plane 0.99/P to 1.01/P of the cells
     - ``planes_uniform_95_speedup_16_4_12_2``
     - 0.4988, 0.5012
   * -
     -
     - ``planes_uniform_95_speedup_64_4_12_4``
     - 0.2508, 0.2493, 0.2503, 0.2496
   * - One plane disabled under unicast at 0.95, K = 2
     - accepted ≥ 0.94 of offered, no granted cell lost
     - ``planes_plane_disable_95_speedup_16_4_12_2``
     - 0.9924
   * -
     -
     - ``planes_plane_disable_95_speedup_64_4_12_4``
     - 0.9993
   * - Transmit lane of input 5 on plane 1 disabled, unicast at 0.95, K = 1
     - input 5 within 1 % of min(offered, (P − 1)/P), other inputs ≥ 0.94 of offered
     - ``planes_tx_lane_target_16_4_12_2``
     - 0.5000 cells per slot (offered 0.9503, expected 0.5000), others 0.9986
   * -
     -
     - ``planes_tx_lane_target_64_4_12_4``
     - 0.7500 cells per slot (offered 0.9410, expected 0.7500), others 0.9984

The shares are those of the cells that each plane switched in the window, planes in order from
plane 0. In the uniform runs at 0.95 the largest input held 45 and 36 cells in normal mode and 11
and 12 in speedup mode, at 16 and 64 ports, against the limit of 1,000. The plane-disable runs
carried 54 and 108 cells of words computed before the commit on the disabled plane. The targets
are checked against fixed limits, not against a run with one plane on the same arrivals. The
targets of speedup-two mode with two outputs per input and under multicast (section 2.4) are not
measured in a planes build.

3 Cover Points
==============

The cover points are the cover properties of ``rtl/chk/lx_cover.sv``, which is bound into lx_top
and built only for simulation. Each is listed in the table below with the condition that it
covers. A cover point in a unit is reached through the hierarchy of lx_top, and one that names a
port is hit when any port meets the condition.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Cover point
     - Condition
   * - ``c_slew_long``
     - A running slot of S + 1 cycles ends (slew up).
   * - ``c_slew_short``
     - A running slot of S − 1 cycles ends (slew down).
   * - ``c_sync_lost``
     - STATUS.SYNC_LOST rises.
   * - ``c_sync_regained``
     - STATUS.SYNC_LOST falls on a seen pulse.
   * - ``c_commit_in_slew``
     - A commit takes effect while STATUS.SLEWING is 1.
   * - ``c_matching_without_data_slot``
     - A matching owns no data slot, after CFG_DELAY falls.
   * - ``c_lead_rise_reserve``
     - A CFG_LEAD rise reserves its data slot x0 at the merge of M(c).
   * - ``c_lead_rise_delay_fall``
     - A commit raises CFG_LEAD and lowers CFG_DELAY together.
   * - ``c_commit_held_by_rise``
     - A pending commit is held at a boundary because a CFG_LEAD rise is pending.
   * - ``c_offset_fall_limited``
     - An active launch offset is held above LAUNCH_OFFSET because it may fall by only
       OFFSET_STEP per slot.
   * - ``c_offset_largest``
     - A grant message is built with the active offset 2·S.
   * - ``c_restart_message``
     - The restart message of a port is applied.
   * - ``c_crc_error``
     - A request message fails its CRC.
   * - ``c_seq_gap``
     - A request message carries a sequence number other than the expected one.
   * - ``c_lane_slip``
     - A message is placed behind another in a lane buffer (LANE_SLIP).
   * - ``c_lane_drop``
     - A message finds its lane buffer full (LANE_DROP).
   * - ``c_field_error``
     - A message has a bad field (FIELD_ERROR).
   * - ``c_refresh_drop``
     - A refresh ack tag is older than the grant history (REFRESH_DROP).
   * - ``c_voq_clamp``
     - A VOQ counter is clamped at 0 or 4095 (VOQ_CLAMP).
   * - ``c_credit_clip``
     - A credit report is below the grants in flight (CREDIT_CLIP).
   * - ``c_credit_drop``
     - A credit report tag is outside the history (CREDIT_DROP).
   * - ``c_announce_drop_full``
     - An announce in sequence is dropped because the multicast queue is full.
   * - ``c_announce_drop_order``
     - An announce is dropped because its sequence number is not the expected one.
   * - ``c_retire_pruned``
     - A multicast cell retires because OUT_ENABLE prunes the rest of its residue.
   * - ``c_age_saturated``
     - A HOL cell has age 1023.
   * - ``c_hol_broadcast``
     - A HOL cell has every output in its residue.
   * - ``c_fanout_split``
     - A HOL cell is served by some outputs and keeps others in its residue.
   * - ``c_mc_j_zero``
     - The multicast selection runs with j = 0 and at least one valid input.
   * - ``c_mc_j_at_least_valid``
     - The multicast selection runs with two or more valid inputs and j at or above their count.
   * - ``c_mc_first_conflict``
     - A multicast-first merge removes a unicast pair.
   * - ``c_uc_first_conflict``
     - A unicast-first merge removes a multicast grant.
   * - ``c_speedup_run``
     - A running slot starts in speedup mode.
   * - ``c_mode_set_stopped``
     - MODE.SPEEDUP is set while the scheduler is stopped.
   * - ``c_mode_cleared_stopped``
     - MODE.SPEEDUP is cleared while the scheduler is stopped.
   * - ``c_mode_write_ignored``
     - A MODE write completes while the scheduler runs and is ignored.
   * - ``c_second_unicast``
     - A final matching holds a unicast pair in sub-slot 1.
   * - ``c_same_voq_both_subslots``
     - A final matching grants one VOQ in both sub-slots.
   * - ``c_second_multicast``
     - A final matching holds a multicast grant in sub-slot 1.
   * - ``c_hol_both_subslots``
     - An input sends its HOL cell in both sub-slots.
   * - ``c_output_both_subslots``
     - An output is granted in both sub-slots.
   * - ``c_heavier_grant_moved``
     - A unicast-first merge moves the grant that the selection put into sub-slot 0 to
       sub-slot 1 (design review row R24).
   * - ``c_pause``
     - A running slot starts with ENABLE at 0.
   * - ``c_write_held``
     - An APB write is held by a pending commit.
   * - ``c_irq``
     - ``irq_o`` rises.

A configuration word held for one cycle after a CFG_LEAD rise has no cover point. The word of the
reserved data slot x0 of a rise of r cycles is held len − r cycles, where len is the length of
slot x0, so one cycle needs a rise from 0 to S − 2 whose reserved slot is slewed down to S − 1
cycles. ``commit_every_cycle_slew_*`` and ``lead_rise_in_slew_*`` make such rises and count the
words launched in consecutive cycles, and fail if there is none.

4 Coverage
==========

4.1 Method
----------

``make coverage`` builds the harness with Verilator line, branch and cover-point coverage at the
parameter sets 8_1_10 and 24_4_16, runs every test of ``dv/tests/cases/top.list`` at those sets
and merges the coverage of the tests that pass with ``verilator_coverage``. The 64-port tests are
not run, because a 64-port build with coverage takes too long to make twice. COV_SETS holds no
planes set, so no planes test runs under ``make coverage``. Counting starts when
the first reset of a test asserts, so the cycles that the harness runs from random state before it
are not counted.

Verilator counts a line point per statement block and per case item, and a branch point per arm
of every if and conditional operator. A point is counted once per source position, whatever the
parameter set or instance that reached it. Only the design files under ``rtl/`` are counted. The
coverage build adds ``-fno-split`` to the harness flags, because Verilator otherwise counts an
always_comb block that holds only loops at its first evaluation alone.

The run passes when the lines and the branches are each covered to 90% or more after exclusions,
when every cover point is hit, and when every exclusion matches a point. Each exclusion in
``dv/coverage_waivers.txt`` names a file, a line or range of lines, and its reason. A point is
never excluded to reach the figure.

4.2 Measured
------------

The figures of the last run of ``make coverage`` are given in the table below. ``.ci/run`` ran it
on commit d65f5b8 from a clean clone on eight cores, shared with the other five targets. Every test of the list at 8_1_10 and 24_4_16 passed and was merged.

==================  ===========  ==========  ========
Measure             Covered      Total       Figure
==================  ===========  ==========  ========
Lines               599          599         100.0%
Branches            564          564         100.0%
Excluded points     29
Cover points hit    44           44
==================  ===========  ==========  ========

Every line and branch is covered after exclusions. The line of lx_voq_bank.sv that a VOQ
counter above 4095 reaches, which the run of commit c14ae24 had left uncovered, is covered in the
run of commit 1da3dac.
``voq_counter_exact_limit_8_1_10``, new at 8_1_10, takes a VOQ counter past 4095.
``sync_ctrl_limits_8_1_10`` reaches the three
points of SYNC_CTRL (CONFIRM 0, LOSS 0 and a saturated loss count) that the run of commit 8c8c10f
had left uncovered.

Every cover point is hit. ``error_events_counted_8_1_10`` and ``error_events_counted_24_4_16`` hit
c_lane_drop, c_field_error, c_refresh_drop, c_voq_clamp, c_credit_clip, c_credit_drop,
c_announce_drop_full and c_irq, and ``mc_j_zero_8_1_10`` hits c_mc_j_zero below 64 ports.

5 Formal Proofs
===============

``make formal`` runs every SymbiYosys file in ``formal/`` itself, and the mutant equivalence
proofs of ``formal/mutants/`` run under ``make mutants`` (section 5.3). Each file of ``make formal`` has a prove task, a
k-induction proof, and a cover task that reaches the cases named below, so that the proof is not
vacuous. Tasks named in FORMAL_LONG, written as file.task, run in ``make formal-long`` instead,
outside CI, with a limit of FORMAL_LONG_TIMEOUT (3,600 s). The unit is driven by a free slot
timebase whose running slots are S − 1, S or S + 1 cycles long in any order, so slews in both
directions are included. The properties listed at the top of each harness are also concurrent
assertions of the unit's bound checker and run in every Verilator test. The other assertions of a
harness tie the unit's state to its reference, so that the induction closes. A task that is
undecided, fails or runs past FORMAL_TIMEOUT (600 s) fails the target.

Every task is listed in the table below. The build is given as ports_classes_slotcycles, with
PLANES as a fourth field in a planes build. The depth is the length of the induction, or of the
cover search, in cycles, and a slot is at most S + 1 cycles (11 at S = 10, 13 at S = 12). Every
engine is smtbmc.

=============================  ========  =====  ========  ====================
Task                           Build     Depth  Solver    Target
=============================  ========  =====  ========  ====================
lx_voq_bank prove              4_2_10    13     Yices     ``make formal``
lx_voq_bank cover              4_2_10    36     Yices     ``make formal``
lx_voq_bank_speedup prove      4_2_12    15     Yices     ``make formal``
lx_voq_bank_speedup cover      4_2_12    40     Yices     ``make formal``
lx_crx_lane prove              8_2_10    24     Yices     ``make formal``
lx_crx_lane cover              8_2_10    48     Yices     ``make formal``
lx_ctx_port prove              8_1_10    16     Yices     ``make formal``
lx_ctx_port cover              8_1_10    48     Yices     ``make formal``
lx_merge prove                 8_4_10    24     Yices     ``make formal``
lx_merge cover                 8_4_10    24     Yices     ``make formal``
lx_merge_matching prove        8_4_12    4      Bitwuzla  ``make formal``
lx_merge_matching cover        8_4_12    28     Yices     ``make formal``
lx_merge_matching_ten prove    8_4_10    4      Bitwuzla  ``make formal``
lx_merge_matching_ten cover    8_4_10    28     Yices     ``make formal``
lx_mcsel prove                 4_1_10    14     Bitwuzla  ``make formal``
lx_mcsel prove8                8_1_10    14     Bitwuzla  ``make formal-long``
lx_mcsel cover                 8_1_10    24     Bitwuzla  ``make formal``
lx_mcsel_speedup prove         4_1_12    16     Bitwuzla  ``make formal``
lx_mcsel_speedup cover         4_1_12    30     Bitwuzla  ``make formal``
lx_merge_planes prove          4_1_12_2  4      Bitwuzla  ``make formal``
lx_merge_planes cover          4_1_12_2  28     Yices     ``make formal``
=============================  ========  =====  ========  ====================

The sizes of 4_2_10, 4_2_12, 4_1_10, 4_1_12 and 4_1_12_2 are below the shipped range of 8 to 64
ports. Sections 5.1 and 5.2 give the reason for each but the last.

The last full run of ``make formal`` was made by ``.ci/run`` on a clean clone of commit d65f5b8,
shared with the other five targets, and passed 20 of 20 tasks, every task of the table above but
the eight-port task of ``make formal-long``, in 331 s. The longest was lx_mcsel_speedup prove
(243 s). In an earlier ``.ci/run`` on commit 445d005, which shared the machine with a 64-port
synthesis, the same task reached the limit of 600 s in its base case.

The task times of an earlier run, on commit c14ae24 before speedup-two mode, are given in the
table below. The target then held ten tasks. ``.ci/run`` ran it restricted to two cores and beside
the other five targets, with FORMAL_JOBS at its default. The run on commit 5b8bffe also passed all
ten tasks, and its task times are not given here (the span of the target is in section 9.2 of the
implementation).

===================  ======  ========  ======================
Task                 Result  Time (s)  Target
===================  ======  ========  ======================
lx_voq_bank prove    PASS    218       ``make formal``
lx_voq_bank cover    PASS    16        ``make formal``
lx_crx_lane prove    PASS    25        ``make formal``
lx_crx_lane cover    PASS    14        ``make formal``
lx_ctx_port prove    PASS    19        ``make formal``
lx_ctx_port cover    PASS    20        ``make formal``
lx_merge prove       PASS    42        ``make formal``
lx_merge cover       PASS    13        ``make formal``
lx_mcsel prove       PASS    204       ``make formal``
lx_mcsel cover       PASS    154       ``make formal``
===================  ======  ========  ======================

The eight-port task of ``make formal-long`` was first run on commit 664f70b, before the release changes
of lx_mcsel, beside other builds on a machine at a load of 20 to 30 on eight cores. Its
induction step passed after four and a half minutes, but its base case was still at step 11 of 14
when the limit of 3,600 s stopped it, so the task failed undecided. On commit 105d954, with the
same lx_mcsel, it passed in 669 s of wall time on a core of its own, while simulation and
synthesis ran on the other seven cores. On commit 735f1ec, the release RTL, whose lx_mcsel no
longer limits MC_J (the harness takes every 7-bit j as driven), it passed in 603 s on
an otherwise idle machine.

5.1 VOQ Bank, Lane Buffer and Grant Launch
------------------------------------------

What each of the three proofs shows is listed in the table below.

============  ==============================================================
Unit          Proved
============  ==============================================================
lx_voq_bank   every read-modify-write of a slot, merged or not
lx_crx_lane   lane buffer order, drop and slip under the cut-off rule
lx_ctx_port   one grant message per matching, on its launch cycle or late behind another
============  ==============================================================

The VOQ bank proof runs two inputs of four ports with the behavioural array of lx_ram_1r1w and the
clear sweep of lx_voq. A reference follows one entry, chosen freely and then held, and applies
the increments, the grant and the refresh of each slot as section 6.1 of the specification states
them. Every write of that entry must carry the reference value, every entry that a slot touches
is written exactly once in that slot, and no read addresses the entry written in the same cycle.
At every boundary the RAM word, the request level min(count, 4) (min(count, 2) in builds without
the speedup mode) and the captured requests must agree with the reference. The cover task reaches
an entry that takes both increments, a grant and a refresh of its other class in one slot and is
updated again in the next slot, and a clamp. The corrected refresh value is a free input that
settles at c4, so lx_voq_hist is not part of this proof, and four ports is below the shipped range
because the merge works per entry. The speedup file runs the same harness at S = 12, where each
input has two grants per slot and the bank a fifth operation, and checks the second request as
well. Its cover task also reaches two grants to one VOQ, a second grant that shares the refreshed
entry of another output, and a clamp raised by the fifth operation.

The lane proof drives lx_crx_lane from a line-card model that sends messages with free payloads,
a start code inside a message included, back to back or with idle words between them. A reference
queue applies section 5.4 and the quiet slots of section 5.7. The update of every slot must be the
oldest queued message, identified by its seq and restart flag, and LANE_DROP and LANE_SLIP must
be raised for exactly the third and the slipped messages. The CRC verdict is taken from the lane,
so the CRC check is left to the lx_crx testbench. The cover task reaches a dropped third message,
a slip, and a slot with no message that drains the buffer.

The grant launch proof builds a matching at every boundary. The harness chooses in reset between
the active offset of the rule of section 13.1, computed from a free LAUNCH_OFFSET value, and a free
offset at every build, which the top never makes. Word 0 of each message must be on the pin
GRANT_LAUNCH_LATENCY + k cycles after its build or, where the link is still busy then, directly
after the message before it, in build order, with idle words between messages and with its own
offset, restart and unicast fields in word 1. LAUNCH_LATE must be raised for exactly the messages
that start late, and under the rule no message may start late. No build may overwrite an entry
still waiting. The cover task reaches two messages back to back after an offset fall, a launch at
the largest offset that still waits when the next matching is built, and a late start. The offset
rule itself belongs to lx_slot and is not part of this proof.

5.2 Multicast Selector and Merge
--------------------------------

The lx_mcsel proof checks every stage of the effective-iteration rule against a reference in the
harness: the pairwise compares and ranks, the per-output roots, the effective ranks, the threshold
T, the OPI window and every grant of the weighted and round-robin stages, together with one input
per output, no grant without a request and no requested output left free. MC_J is a free input over
its whole field, so every j from 0 to the port count is covered, as are larger values, which weigh
every effective input. The limit of 64 is applied by lx_csr and is not part of this proof.

The prove task runs at 4_1_10 in CI. The rule is the same logic at every size, and four inputs
already meet j below, at and above the number of effective inputs, ties broken by the rotating
pointer and outputs split between the two stages, so four ports is used although it lies below the
shipped range. The prove8 task runs the same harness at 8_1_10. In its last pass, on the RTL
before the stage strobes, the induction step passed after six minutes and the base case after
29 minutes, so it runs in ``make formal-long``. It passed again on the release RTL of commit 735f1ec
(section 5), and on commit e34d7fb, whose ten-cycle window is formed from the holder of each
rank, in 1,450 s beside two layouts.
The cover task reaches a merge in which the first and the last output take different inputs.

The lx_mcsel_speedup tasks run the same harness at 4_1_12, where speedup mode is built and an
output whose sub-slot 1 eligibility is set has two places. The sub-slot 1 mask is a free input
that holds from c2 to the end of the slot. The proof adds the second-least root of each output,
the effective ranks of both roots and every grant of both sub-slots. It also shows one input per
output and sub-slot, no input twice at one output, sub-slot 1 empty where sub-slot 0 is empty, and
sub-slot 1 empty at every output with one place. The cover task reaches a merge in which the first
and the last output both fill sub-slot 1.

The harness drives the ports of lx_mcsel and reads, inside it, the pointer and j registers, the
pairwise beats of lx_mcsel_rank, the ranks, the roots that leave each pick module, the
effective-rank and threshold registers of lx_mcsel_threshold, the weighted ranks and the OPI window.
It reads no state inside the pick and checks the grant only in the merge cycle c(S − 2), so the
pick can be restructured or registered without a change to the proof. Every property of the harness
is also an assertion of lx_mcsel_chk, which runs in the lx_mcsel testbench against a sequential
comparator and in every top-level test.

The lx_merge proof runs at 8_4_10 and shows that an output takes at most one source and that an
input is granted one kind of cell per matching, at every slot ratio and enable setting. It also
shows, with a CFG_LEAD rise allowed at any boundary, that no data slot is owned twice, that a
matching is empty only when its data slot is already owned or reserved, and that each rise
reserves the data slot of section 11.2 of the specification and leaves its matching empty.

The lx_merge_matching tasks prove the final matching of both sub-slots at 8_4_12, with SPEEDUP
free until the first boundary so that both modes are covered, and again at 8_4_10, where the mode
is not built. The harness compares every grant with a reference merge (``rtl/chk/lx_merge_ref.sv``,
also used by lx_merge_chk) that lists the six placements of a unicast-first matching in their
order, and shows one input per output and sub-slot, one cell per input and sub-slot, eligibility
per sub-slot and the served set as the union of both sub-slots. The masks of lx_cred are held
from c1 to the slot end, and the harness asserts that the copies in lx_merge equal them from c2
on. The final matching is loaded in the merge cycle and held, so an induction of depth 4 is
complete. Yices took minutes per step after the first merge and PDR left the sub-slot
properties open, so Bitwuzla proves these tasks. On commit ab9f9a1, whose builds without planes
copy the port masks in c1, the prove and cover tasks of the four lx_merge files passed (8 of 8,
the slowest lx_merge_matching prove in 24 s), run beside two layouts.

The merge opens an input or output to multicast in a unicast-first matching from the unicast pairs
as they leave the flops of lx_ucm, without the masks, and reads the outputs of those pairs from
``ucm_merge_taken``. The harness drives that port from a decode of the free match, which
lx_ucm_chk asserts as ``a_taken_view``. The merge meets the reference only while every unicast
pair is eligible, as lx_ucm asserts (``a_pair_eligible``, ``a_second_empty_unless_split`` and,
with planes, ``a_empty_without_plane``), so the reference compare is made only for such merges.
Every other property, eligibility included, is proved for any pairs. On commit cec959a the prove
and cover tasks of the four lx_merge files passed (8 of 8, the slowest lx_merge_matching prove in
152 s) beside two layouts.

The copy was also checked against a scratch copy of the design, not kept, whose merge read the
masks of the previous slot. Every credit line of the test list that was tried at 8_1_10, 16_4_12
and 24_4_16 failed on it, first at ``a_port_masks`` of lx_merge_chk, and with assertions turned off
at run time the compare with the model failed 31 to 197 slots into each of the twelve lines.
``smoke_light_unicast``, which leaves every credit free, passed on it.

The lx_merge_planes tasks run the same harness at 4_1_12_2, four ports with two planes, again with
SPEEDUP free until the first boundary, so that K = 1 and K = 2 are both proved. The turn and the
input and output masks of each matching are free inputs, so the turn rule itself is left to the
simulation checks of section 2.5. Besides the reference merge, one input per output and one cell
per input in each matching, and every grant within the masks of its matching, the proof shows that
a matching whose turn has no working plane carries no grant and that the final matching carries the
turn that it was computed for. Four ports lies below the shipped range, and no task runs the
planes proof at eight ports. The cover task reaches a multicast-first matching in which a pick of
the selection moves to matching 1. The prove task passed in 11 s, run alone on the files of the
proof of commit 2199877. Both tasks run in ``make formal`` (section 5). The lx_ctx_port proof runs at one plane, with the plane input of its message ring
tied to 0.

5.3 Mutant Equivalence
----------------------

A mutant that survives its tests is proved equivalent to the unmutated unit. The proof is run by
``scripts/mutants.py``, which first proves the unmutated unit against itself. A proof that fails,
is undecided, runs past the limit of 1,200 s or cannot start leaves the mutant a survivor.

Three of the five proofs are eqy files, ``formal/mutants/NAME.eqy``. Each reads the unit twice with
read_slang, as gold from the design and as gate with the mutated copy in its place, inside an
environment module that is the same for both. The environment holds reset in the first cycle only
and keeps the inputs legal, so the outputs are compared from reset. Both designs are flattened.
The environment outputs and the unit registers whose names end in _q are matched, except the
mutated register and the registers that decide whether it can be seen. Those stay unmatched, so
that each output partition that reads them carries both copies from reset. Every partition is
proved by the sby strategy with the PDR engine of ABC, which finds its own invariant. The depth of
the former miter is kept in each file, but it does not bound a PDR proof.

The k-induction engine of the sby strategy was tried first, with the mutated lx_ucm at depth 12.
The partition that reads the unmatched grant registers was still undecided after four minutes,
because the induction starts from unreachable states in which the two copies differ.

The m06 and m65 proofs are SymbiYosys miters. ``lx_cred_report_valid.sby`` carries invariants
written by hand. Its eqy form needs the report, balance, credit and timebase registers of all eight outputs
unmatched. PDR proved 61 of its 68 partitions in 7 minutes for one design pair and was stopped
there, so the pair of proofs would have added about half an hour to ``make mutants``.

The proofs are listed in the table below. The build is given as ports_classes_slotcycles.

=======  ========  ========  ===================================================  ==========
Mutant   Unit      Build     Also unmatched                                       Proof
=======  ========  ========  ===================================================  ==========
m06      lx_cred   8_1_10    none, miter at depth 12                              smtbmc
m25      lx_xcfg   8_1_10    history_valid_q, history_idle_q, history_link_q      eqy, PDR
m28      lx_mcsel  8_1_10    rank_q, the stage strobes, the timebase              eqy, PDR
m36      lx_slot   8_1_10    loaded_q of the environment                          eqy, PDR
m65      lx_merge  8_1_12    none, miter at depth 4                               smtbmc
=======  ========  ========  ===================================================  ==========

The environments of lx_cred and lx_mcsel run the free slot timebase of section 5. The lx_xcfg
environment replaces an empty idle vector of a sub-slot by input 0 while an output of that sub-slot
is unmatched, which is the rule of section 12.2 of the specification. The lx_cred miter
assumes the rule of section 19.3, an invalid matching until the first capture. lx_slot shows its
data slot distance only from the edge that ends the first running slot, the first that lx_ctx can
read, so the lx_slot environment compares that output as 0 until then.

The results of the last run of the proved rows alone, five at the time, are given in the table
below. It was ``scripts/mutants.py run --id m06 m16 m25 m28 m36 --jobs 1`` on commit f62dd7f, at
low priority beside two layout runs, and took 802 s. The times are wall times of the unmutated proof and of
the mutant row, which includes its lint check.

=======  ==========  ==============  ==========
Mutant   Result      Unmutated (s)   Mutant (s)
=======  ==========  ==============  ==========
m06      proved      33              38
m16      proved      19              26
m25      proved      27              36
m28      proved      291             243
m36      proved      39              46
=======  ==========  ==============  ==========

m16 left the table when lx_ucm came to register its unicast grants one-hot per output, because
the mutated line was gone. Its proof and environment were removed with it. Rows m02, m12, m19,
m21, m22 and m27 also left the table with their lines, and m31 to m37 were drawn in place of the
seven rows. Rows m20, m23, m30 and m34 left the table with their lines when speedup-two mode was
built, and m38 to m47 were drawn from the lines changed for it (``scripts/mutants.py draw --count
36 --since 810a62d``). The line of m03 moved one generate level deeper, so its row follows the same
statement with two more spaces of indent. Row m41 left the table with its line when lx_ucm came
to gather its M(m,0) accepts by an OR, and m48 and m49 were drawn on the lines of lx_ucm changed
by that edit and by the masked match record that followed it. m50 was drawn on the accept rows of
lx_ucm when they came to read the class of each grant from flops. m51 and m52 were drawn on lines
of lx_ucm and lx_merge changed by later timing edits. Rows m44, m45 and m52 left the table when
the planes change rewrote their lines, and m53 to m64 were drawn with seed 37 from the lines
changed since commit a3486a2, which added the PLANES parameter. Eleven of the twelve new rows name
a planes test of section 2.5, and m60 names ``speedup_mc_unicast_first_24_4_16``. The table now
holds 49 rows.

Row m60 left the table when the copy of the port masks in lx_merge rewrote its line, and m65 was
drawn with seed 37 from the lines changed since commit 1ebe0a8. It sets the reset value of the
input mask copy to all ones. No output can show it, because the output mask copy resets to 0 and
both copies load in c1. The miter ``lx_merge_in_mask_reset.sby`` drives both designs from the
lx_merge harness of section 5.2 and compares every register, and it proved the row by k-induction
in 18 s, after 9 s for the unmutated unit.

The twelve new rows were run with ``scripts/mutants.py run`` on commit d6180d4. Eight were killed
by the tests first named. m54, m58, m61 and m64 survived. m61 (the straight placement of
``lx_merge_place``) and m64 (the idle encoder of the word of matching 1) sat on lines that their
first tests do not reach, a multicast-free slot and a K = 1 build, so they now name
``speedup_mc_unicast_first_24_4_16`` and ``planes_uniform_95_speedup_16_4_12_2``, which killed
both. m58 was moved to the same K = 2 test and survives there. m54 and m58 carry the two waivers
that the table allows, as equivalent by reading and not by proof: m54 swaps a generate branch
that is built only without speedup mode, where both branches read the same mask, and m58 changes
the default of an encoder that no output reads when no input is idle.

Row m11 left the table when lx_ucm_arbiter came to run one encoder per class beside the class
select, because its line was gone. m66 was drawn in its place with seed 37 from the lines changed
since commit 33a45e5 (``scripts/mutants.py draw --count 49 --since 33a45e5 --seed 37``). It starts
the OR of the picked class from all ones instead of 0. No changed line of control logic takes a
fault from the operator list, so m66 is a data row, and the table now holds 23 control rows and 26
data rows. m66 and the other lx_ucm rows (m03, m37, m48, m49, m50 and m51) were run with
``scripts/mutants.py run`` on the design of commit 1544304, and all seven were killed by their unit
tests, in 110 s on three jobs. m66 fails at both 8_1_10 and 8_4_16.

The last full run of ``make mutants`` was made by ``.ci/run`` on commit d65f5b8, with the 49 rows
of the table. It killed 42 of them, proved five equivalent (m06, m25, m28, m36 and m65) and waived
m54 and m58, in 1,106 s on four jobs. The run of ``.ci/run`` on commit 3345029, with m66 in place
of m11, killed 42, proved the same five equivalent and waived m54 and m58, in 865 s on four jobs.

6 Gate-Level Checks
===================

``make netlist-sim`` checks the gate netlist of lx_top that ``make synth`` writes for
SYNTH_PORTS, SYNTH_CLASSES and SYNTH_SLOT_CYCLES (``1_2_yosys.v`` under the synthesis results, or
``1_synth.v`` where the flow writes one). It runs outside CI, like ``make synth`` and
``make pnr``, and takes the ASAP7 cell models and Liberty files from FLOW_HOME. A missing netlist,
cell model or Liberty file, a netlist that does not load and a harness that does not build all
fail. The run ends with the count of passed and failed checks. The 8-port netlist is made and
checked with the commands below::

   make synth SYNTH_PORTS=8 SYNTH_CLASSES=1 SYNTH_SLOT_CYCLES=10
   make netlist-sim SYNTH_PORTS=8 SYNTH_CLASSES=1 SYNTH_SLOT_CYCLES=10 COMPILE_JOBS=2

6.1 Reset from X
----------------

The netlist is simulated in Icarus with the RVT cell models of the platform and the register-file
model ``rtl/sim/fakeregfile_128x64.sv``. Every net and flop starts at X. ``rst_n`` is low from
time 0 for 16 cycles and is then released. The inputs stay idle (idle control words, no sync
pulse, no APB transfer) through the reset synchronizer, the VOQ clear of 2·PORTS cycles and eight
slots after it. Every bit of every output port is sampled on each falling clock edge, and from the
second rising edge after time 0 on it must be 0 or 1. The second edge lets an output flop without
reset load a value from reset state. The cell models run without their timing checks, because
the netlist carries no delays.

6.2 Top-Level Tests
-------------------

Tests of ``dv/tests/cases/top.list`` run on the harness of section 1, built against the netlist.
Yosys replaces every cell by the function of its slow-corner Liberty file and flattens the design,
and Verilator compiles the result with the register-file model. The harness reads top-level ports
only. The bound checkers are left out, because they bind to RTL modules, so each run checks at the
pins and against the reference model alone. The harness is built once, and every test runs on the
same build. Each test keeps its seed and options and runs at the netlist's set.

The second check, after the reset check, runs one test in normal mode. NETLIST_TEST names it.
Left empty, it is the first test at the netlist's set with unicast and multicast traffic
(``--scenario multicast`` with ``--uc-load``) that does not set ``--speedup 1``, or, where the
list has none at that set, the first ``mc_bernoulli_fanout4_mixed`` test.

The third check runs one test in speedup-two mode, and only at a set that has the mode
(SLOT_CYCLES of 12 or more). NETLIST_SPEEDUP_TEST names it. Left empty, it is the first test at
the netlist's set with ``--speedup 1`` and unicast and multicast traffic, or, where the list has
none at that set, the first such test of the list. At 16_4_12 this is
``speedup_mc_multicast_first_16_4_12``. At a set without the mode the third check is not run and
is not counted.

A missing list line, a netlist that does not flatten, a harness that does not build and a failing
run each fail the check of the test concerned.

6.3 Results
-----------

The last runs of ``make netlist-sim`` are listed in the table below, each on a netlist that
``make synth`` made from the RTL of the commit given. The checks ran on a shared machine, and the
harness was compiled with two jobs. The first build of the harness, flattening included, took
1,001 s at 8_1_10 and about 1,740 s at 16_4_12. The times of commit 9b4259f are those of the runs
alone, and the test times of 9a7500d and 3dd8591 include the harness build. The times of the
runs of commit 0d1e7d7, the first with the stage strobes and configuration copies, were not
recorded.

=======  ========  ================  ========================================  ======  ========
Commit   Set       Check             Test                                      Result  Time (s)
=======  ========  ================  ========================================  ======  ========
9b4259f  8_1_10    reset from X                                                PASS    112
9b4259f  8_1_10    top-level test    ``mc_j_zero_8_1_10``                      PASS    3
9b4259f  16_4_12   reset from X                                                PASS    115
9b4259f  16_4_12   top-level test    ``mc_bernoulli_fanout4_mixed_24_4_16``    PASS    9
9a7500d  16_4_12   reset from X                                                PASS    96
9a7500d  16_4_12   top-level test    ``mc_bernoulli_fanout4_mixed_24_4_16``    PASS    705
3dd8591  16_4_12   reset from X                                                PASS    110
3dd8591  16_4_12   top-level test    ``mc_bernoulli_fanout4_mixed_24_4_16``    PASS    823
0d1e7d7  16_4_12   reset from X                                                PASS
0d1e7d7  16_4_12   top-level test    ``mc_bernoulli_fanout4_mixed_24_4_16``    PASS
27e7cbf  16_4_12   reset from X                                                PASS    107
27e7cbf  16_4_12   top-level test    ``mc_bernoulli_fanout4_mixed_24_4_16``    PASS    1171
90198e4  16_4_12   reset from X                                                PASS    98
90198e4  16_4_12   top-level test    ``mc_bernoulli_fanout4_mixed_24_4_16``    PASS    746
d55752a  16_4_12   reset from X                                                PASS    63
d55752a  16_4_12   top-level test    ``mc_bernoulli_fanout4_mixed_24_4_16``    PASS    351
735f1ec  16_4_12   reset from X                                                PASS    113
735f1ec  16_4_12   top-level test    ``mc_bernoulli_fanout4_mixed_24_4_16``    PASS    1078
cc012fc  16_4_12   reset from X                                                PASS    66
cc012fc  16_4_12   top-level test    ``mc_bernoulli_fanout4_mixed_24_4_16``    PASS    5
cc012fc  16_4_12   speedup test      ``speedup_mc_multicast_first_16_4_12``    PASS    3
0644bdb  16_4_12   reset from X                                                PASS    67
0644bdb  16_4_12   top-level test    ``mc_bernoulli_fanout4_mixed_24_4_16``    PASS    5
0644bdb  16_4_12   speedup test      ``speedup_mc_multicast_first_16_4_12``    PASS    4
=======  ========  ================  ========================================  ======  ========

In the runs up to commit 3dd8591 every output was known from the first rising edge after time 0,
one edge earlier than the check of section 6.1 requires. For commit 0d1e7d7 only the pass of the
check was recorded, not the first edge. In the runs of commits 27e7cbf and 90198e4 every output was
known from cycle 1, and their test times include the harness build. In the runs of commits d55752a and
735f1ec every output was known from cycle 1. The run of 735f1ec, the release RTL, shared the
machine with two layouts, and its test time includes the harness build. With ``NETLIST_TEST``
empty the script takes the first fanout-four mixed test of the list, so the 16-port netlist ran
``mc_bernoulli_fanout4_mixed_24_4_16`` with its seed and options. The run of ``mc_j_zero_8_1_10``
on the netlist ends with the same output digest as its RTL run. The netlist of commit 9a648cb
passed both checks as well, and so did that of commit 105d954 at 16_4_12 (2 passed and 0 failed).
The reset check fails as it should on a copy of the 8-port
netlist in which the flop of ``irq_o`` has no reset and holds its own value, with ``irq_o``
unknown from cycle 2 on.

Commit cc012fc is the first with the speedup test, and its run ended with 3 passed and 0 failed.
Its netlist took 1,090 s in ``make synth`` at 16_4_12. The harness was flattened and built once in
433 s, and the test times in the table are those of the runs alone. The C++ compile of the harness
went through the compiler cache, so 433 s is not the time of a cold build. Every output was known
from cycle 1. The set 16_4_12 has no normal-mode test with unicast and multicast traffic, so the
second check again ran ``mc_bernoulli_fanout4_mixed_24_4_16``. The speedup test checked 1,516
matchings in speedup mode, in which 3,508 unicast grants and 832 multicast HOL cells were sent in
sub-slot 1. The output digests of the two tests were not compared with RTL runs. The 8-port
netlist, which has no speedup mode, and any 64-port netlist were not checked at cc012fc.
NETLIST_SPEEDUP_TEST and the choice of a speedup test from another set were not exercised.
Commit 0644bdb carries the later timing changes of lx_ucm and lx_merge, and its run ended with 3
passed and 0 failed on a netlist that ``make synth`` made in 1,689 s beside two layouts. Every
output was known from cycle 1, and the speedup test again checked 1,516 matchings. The test times
in the table are those of the runs alone.
