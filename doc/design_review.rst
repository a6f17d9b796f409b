=============================================
Landler-XBS Crossbar Scheduler: Design Review
=============================================

1 Method
========

The plan was reviewed independently of its writing, with only the requirements and the plan as
input. Concrete cases were worked through it, its budgets were recomputed, and only faults that a
failing case shows were reported. The plan was then fixed, and the Landler-XBS Crossbar Scheduler
Interface Specification (the specification below) records the result. Each finding has one row
below with the test or run that covers it. A second reading of the plan added the cases F1 to F4,
and the link protocol model (``make model``) found the cases M1 to M3. The change of the multicast
selection to effective iterations was read against the requirements and added the rows R9 to R11.
The change that registers the multicast grant at the end of c8 was read the same way and added the
rows R12 to R15. The change that gives every unit registered stage strobes and configuration copies
(specification, section 19.4) added the rows R16 and R17. The guard for CFG_LEAD rises and the
launch rule of the grant messages were read against the requirements and added the rows R18 to R21.
The plan of speedup-two mode (specification, section 20) was read against the requirements before
its design. Concrete cases of its mode register, its unicast sub-slots and its merge were worked
through it and added the rows R22 to R24, which are functional cases. No timing or VOQ bank budget
of the mode is recomputed in these rows. The row R25 was added later, when the iteration count
of the mode was checked against the requirements. The plan of crossbar planes (specification,
section 21) was read against the requirements before its design, and the cases worked through its
turns, slot ratio, plane and lane enables and CFG_DELAY changes added the rows R26 to R30.

2 Findings
==========

The findings, their fixes and their coverage are given in the table below. Test names refer to
the top-level test list in ``dv/tests/cases/top.list`` and run under ``make test`` unless another
target is named.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 32 25

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - Multicast only, j = 64, a = f = 1. A class-0 cell on input 0 waits behind a class-3 stream
       from input 1 to the same output past the HOL bound of 127 slots when the rank is class-first.
     - high
     - Inputs are ranked by weight alone, ties by the rotating pointer. The class is carried and
       returned in the grant message only.
     - ``mc_hol_bound_classes_r1_24_4_16`` (a class-3 stream from input 1 against a class-0 cell
       of input 0, both to output 1) and ``mc_hol_bound_64_ports``, both multicast only at
       j = PORTS with mixed classes. The harness scoreboard fails a test in which any HOL cell
       waits past the bound, and the ``hol_wait_within_bound`` assertion of lx_mcib_chk, which
       the harness turns on in these tests, fails the first matching that would.
   * - R2
     - S = 12 and the sync arrives one cycle early. Stretching one slot to 22 or 23 cycles spans
       two timing-card slots with one matching, so a fabric slot goes unscheduled.
     - high
     - The timebase slews one cycle per slot in the shorter direction. The decision loop fits
       S − 1 cycles and CFG_LEAD is at most S − 2.
     - ``resync_steps_drift_loss_64_4_12``, ``resync_steps_drift_loss_8_1_10`` and
       ``resync_every_fourth_slot_24_4_16`` compare the slot count with the sync count and every
       launch cycle with the model. The nine-cycle loop of S = 10 is timed at 64/4/10 by
       ``make synth-units-ten`` for lx_mcib, lx_mcsel and lx_merge only, before placement
       (rows R12 and R13).
   * - R3
     - A lane completes its messages at cycle 0. A lengthened slot takes two messages, the lane
       buffer applies one per slot and the lane stays one slot late for good. A second event
       drops a message.
     - high
     - Line cards time their requests from the grant links and complete them near mid-window,
       so a slew moves no message across the cut-off. A crossing is counted (LANE_SLIP) and a slot
       with no message drains the buffer.
     - ``lane_at_cutoff_crossed_by_slew``, ``lane_at_cycle_zero_crossed_by_slew``
   * - R4
     - A reset with a full egress buffer grants cells into it. A lost grant message leaks a
       credit for good, and a lost multicast grant clears residue bits whose copies were never
       sent. After a reset the multicast sequence no longer matches the line card's window.
     - high
     - Credits come from an absolute free-count report less the grants in data slots after its
       tag. Grant messages carry the residue left. A restart handshake after reset keeps a port
       out of matching until it is acknowledged, and restarts its sequence numbering.
     - ``reset_mid_traffic_restart_8_1_10`` and ``reset_mid_traffic_restart_24_4_16`` (one
       egress buffer full at the first reset), ``lost_grant_messages_healed``,
       ``lost_grant_messages_healed_8_1_10`` and ``credits_exhausted_slow_egress``, and the link
       protocol model of ``make model``
   * - R5
     - An unmatched output keeps its previous select and copies a cell of an input that is now
       sending to another output.
     - high
     - An unmatched output selects an idle input. It keeps its previous select if that input is
       idle and otherwise takes the lowest-numbered idle input.
     - the select scoreboard of every top-level test, and the ``a_unmatched_idle`` and
       ``a_no_shared_input`` assertions of lx_xcfg_chk
   * - R6
     - A launch offset falls from 14 to 10 at a commit, and a message due before the boundary
       never leaves. A rise sends one twice, and CFG_LEAD and CFG_DELAY changes skip or double
       words.
     - medium
     - Offsets are latched at the message's base boundary and fall by at most S − 1 − 8 per slot.
       CFG_LEAD is latched one boundary before its word. A CFG_DELAY fall by d leaves d matchings
       without a data slot, and a rise leaves d empty words. A CFG_LEAD rise shortens only the
       empty word of a reserved data slot (rows R18 to R20).
     - ``register_changes_under_traffic_8_1_10``, ``register_changes_under_traffic_24_4_16`` and
       ``register_changes_under_traffic_64_4_12``, and for CFG_LEAD the tests of rows R18 to R20
       with the harness check that no word which carries a grant is held shorter than its slot.
   * - R7
     - At the largest offset in shortened slots a four-entry message history is overwritten
       while its oldest message is still being sent.
     - medium
     - Each port holds every message from its build to its last word. That is at most
       2 + 2S + 8 cycles, with a new message every S − 1 cycles, so four entries cover it.
     - ``resync_steps_drift_loss_8_1_10`` (offset 20 at S = 10) and
       ``resync_every_fourth_slot_24_4_16`` (offset 32 at S = 16) during slews, with the
       no-overwrite assertion of lx_ctx_port_chk
   * - R8
     - The cell estimate was three times what routes in an hour at 16 ports.
     - medium
     - ``make pnr`` runs at 16 ports unit by unit from one configuration and SDC, and 64 ports is
       synthesized unit by unit by ``make synth-units``. The estimate of about 700,000 cells at
       64 ports was exceeded, which stays a known issue.
     - ``make synth-units`` and ``make pnr`` (Landler-XBS Crossbar Scheduler Implementation,
       sections 3.1, 6.2 and 12). ``make pnr`` lays out lx_voq by its bank and history and every
       other unit whole.
   * - F1
     - A far port with two slots of fiber each way predicts the data-slot boundary four slots
       ahead. A slew shortens the slots under it, and its cells reach the crossbar about four
       cycles after it has switched.
     - high
     - Slot lengths are fixed eight slots ahead, and each grant message carries ds_delay, the
       exact number of cycles from its first word to the start of its data slot.
     - the grant-word scoreboard of every top-level test, which checks ds_delay bit for bit against
       the model, in the resync tests above
   * - F2
     - An offset falling from 24 to 0 shortens eight grant intervals to nine cycles. A line card
       that times its requests from them sends two messages into one slot twice, the lane buffer
       overflows and the lane stays at four-slot latency.
     - high
     - Grant messages carry their active offset, and line cards subtract it, so their request
       timing does not move when an offset changes.
     - ``register_changes_under_traffic_*`` with offsets falling by the full step under traffic
   * - F3
     - After a reset the line card repeats its restart acknowledgement for a round trip. A later
       acknowledgement restarts the multicast numbering again and a cell served after the first
       one is accepted as new and sent twice.
     - high
     - Only the first acknowledgement received while the port awaits restart restarts it. Later
       acknowledgements are ignored, so their repeated announce of number 0 is out of order.
     - ``reset_mid_traffic_restart_8_1_10`` and ``reset_mid_traffic_restart_24_4_16``, in which
       the line cards repeat the acknowledgement, and ``make model``
   * - F4
     - A commit is written in cycle 1 of a slot, and writes of the next register group reach the
       staging copy before the boundary, so part of an uncommitted group takes effect.
     - medium
     - While a commit is pending, writes to staged registers and to COMMIT are held with PREADY
       low until the boundary at which it takes effect.
     - ``commit_pairs_slew_8_1_10`` and ``commit_pairs_slew_11_3_15`` (a staged write or a
       second COMMIT behind a pending commit, each completing in its boundary cycle),
       ``reset_mid_traffic_restart_*`` (a staged write held behind a commit across the reset),
       and the ``held_write_waits`` and ``no_staged_write_while_pending`` assertions of
       lx_csr_chk
   * - M1
     - Found by ``make model``. A port restarts and M(2) grants its one unicast cell. The block is
       reset again before that grant message arrives, and the line card, still acknowledging the
       first restart, sends restart_ack with refresh 1 and free count 1. The new run takes this
       stale message as its restart and sets a VOQ count of 1 and a credit of 1 for a line card
       that has sent its cell and whose egress buffer is full.
     - high
     - Lanes ignore every message in the first RESTART_CTRL.QUIET_SLOTS slots after b(0) (reset
       value 16). The value must cover the largest launch offset and the link round trip, so every
       acknowledgement that a line card sent before it applied the last grant message of the old
       run arrives in a quiet slot. ``QUIET_START`` in the model follows this rule.
     - ``reset_stale_restart_ack`` and ``reset_stale_restart_ack_24_4_16`` (the trace on the RTL,
       with a grant message of the old run on the fiber, checked against the model and the line
       cards), and ``make model``, in which ``QUIET_START false`` still shows the trace
   * - M2
     - Found by ``make model``. Cells A and B of one input both go to output 1. The grant message
       that serves and retires A is lost, B is served next, and A is announced again behind it, so
       output 1 receives B before A.
     - low
     - The specification states that per-output order holds only while no grant message of the
       input is lost and no copy is pruned.
     - the per-output order check of the harness in every top-level test, kept for an input
       until one of its grant messages is lost or a copy is pruned or announced again, and run in
       the multicast tests at 8_1_10 and 24_4_16. ``make model`` runs with the strict order
       check off, and ``STRICT_ORDER true`` turns it on.
   * - M3
     - Found by ``make model``. An announce taken into an empty queue at b(m + 1) is counted in
       mc.expected_seq of M(m)'s grant message while mc.hol is 0. A line card that reads this as
       "the cell retired" announces it again and it is served twice.
     - high
     - The specification gives the line-card rule for mc.hol = 0. The cell below
       mc.expected_seq counts as retired only after an earlier grant message showed the same
       expected number.
     - ``make model``, and the line-card model of the harness, which follows the rule in every
       top-level test
   * - R9
     - S = 10 and a slot shortened to nine cycles by a slew. With the effective-iteration rule the
       threshold step (an OR per rank, a prefix count, the compare with j and the rank-to-input
       lookup) takes two stages, so M(m) would register after M(m + 1) has read its state at c0.
       Input 4, granted output 1 in M(m), is granted output 1 again, which sends a duplicate copy
       and takes a second credit.
     - high
     - Two cycles are found before the rule. The weight is formed at c1 as a·age plus f times
       the count of outputs missing from the residue. a·age is a true product formed at c0, and
       the count is kept with the residue as four slice counts, formed at c0 and summed at c1.
       The compare, rank, roots, threshold and OPI take c2 to c7. At S = 10 the round-robin
       search on the OPI window is registered at the end of c7, and the final pick and the merge
       share c8, with the unicast result used as a mask beside the pick (row R14).
     - The lx_mcsel proof at 4_1_10 (``make formal``) and the 8_1_10 proof of
       ``make formal-long``, outside CI (Landler-XBS Crossbar Scheduler Test Plan, section 5).
       The reference assertions of lx_mcsel_chk run in every top-level test, the resync tests at
       8_1_10 and 64_4_10 (S = 10) included, and in the lx_mcsel testbench.
       ``resync_steps_drift_loss_64_4_10`` (``make -C dv test-long``) slews the timebase at S = 10
       (Landler-XBS Crossbar Scheduler Test Plan, section 2).
       Before the multicast grant register of rows R12 to R15, ``make synth-units`` at 64/4/12
       timed the c8 path from lx_mcib through the lx_mcsel pick into lx_merge whole, and it missed
       by 310 ps. The register splits it at S ≥ 11, and ``make synth-units`` at 64/4/12 with every
       unit buffered by ``repair_design`` has no failing endpoint (row R16). At S = 10 the path is
       timed by ``make synth-units-ten`` (rows R12 and R13).
   * - R10
     - The target metric read as time at HOL never reaches ten slots at any load, because the
       service rate at saturation holds it near five slots, so the target names no load.
     - medium
     - The specification defines the metric as the mean delay of a cell from its arrival in the
       line card's FIFO to the matching that retires it, the same for pure WBA and j = 8 at the
       same WEIGHT_A and WEIGHT_F. The HOL-time test stays listed with its reason.
     - the WBA study of the model (``make -C dv study``) and ``mc_target_cell_delay_j8``
   * - R11
     - A model probe put j = 8 at 1.15 to 1.30 times the delay of pure WBA depending on a and f, at
       the edge of the 15 % limit.
     - medium
     - The study sweeps a and f for both runs together over enough slots and seeds to give the
       ratio to two digits. No pair reaches 1.15 (specification, section 9.4), so the reset values
       (WEIGHT_A 15, WEIGHT_F 1) are those of the lowest ratio and the target is a known issue.
     - The WBA study of the model (``make -C dv study-grid``). ``mc_target_cell_delay_j8_long``
       (``make -C dv test-long``) compares the RTL with pure WBA on the same arrivals over 20,000
       slots and fails as a listed known issue.
   * - R12
     - The requirements give one clock at 585.9375 MHz. At S = 10 the pick and the merge share
       c8, no cycle of the nine-cycle loop is free, and the shared path is about 2.05 ns at
       64 ports, so the ten-cycle build would need a slower clock than the default build.
     - medium
     - The slot stays 20.48 ns at every length the customer runs, so a build with S = 10 is
       clocked and timed at 488.28 MHz and every build with S ≥ 11 at 585.9375 MHz. The port
       table and the slot schedule of the specification give both clocks. Timing sign-off is the
       default build.
     - ``syn/constraints.sdc`` sets the period from the build and holds back the same 15 %
       allowance for wires and skew before placement at every S. ``make synth-units-ten`` at
       64/4/10 links lx_mcib, lx_mcsel and lx_merge, each buffered by ``repair_design``, and
       meets 2,048 ps with +361.1 ps on commit fa8a99d (Landler-XBS Crossbar Scheduler
       Implementation, section 4).
   * - R13
     - No run times the S = 10 variant. ``make synth`` and ``make pnr`` take S = 12, so a
       claim that the shared c8 path meets 2,048 ps at 64 ports would stand unchecked.
     - medium
     - ``make synth-units-ten`` synthesizes lx_mcib, lx_mcsel and lx_merge at 64/4/10 and times
       them linked under lx_top at 2,048 ps with the 307.2 ps allowance, the shared path through
       the three included.
     - ``make synth-units-ten SYNTH_PORTS=64`` on commit fa8a99d has no failing endpoint, worst
       +361.1 ps in the c7 round-robin search of lx_mcsel (Landler-XBS Crossbar Scheduler
       Implementation, section 4). The other eight units are black boxes in that link.
   * - R14
     - Forming the unwindowed lowest-set search at c7 takes only a parallel leg out of c8. The
       windowed leg (request and OPI window, a 64-bit lowest-set search, the select) still
       starts at the request flop, so the pick half of the S = 10 path barely shrinks.
     - low
     - At S = 10 the windowed search runs in c7, and its one-hot candidate and a flag for a
       requester after the OPI are registered at the end of c7. The valid requester of each rank
       is registered at c6 beside the threshold, so c7 starts at flops with the select of the
       holder of T and the decode of its index into the window. c8 keeps only the select between that candidate and the early pick, and
       the merge. The input and output views of a multicast-first slot are formed side by side
       from the multicast rows and columns, and both source encodes sit beside the conflict
       logic. Builds with S ≥ 11 are unchanged.
     - The linked run of row R13, before placement and with cell delays only. ``make equiv`` at
       16/4/12 and 16/4/11 proves lx_mcsel and lx_merge unchanged for S ≥ 11 (Landler-XBS
       Crossbar Scheduler Implementation, section 4). The OPI window cases of the lx_mcsel
       testbench and the lx_mcsel proofs at 4_1_10 and 8_1_10.
   * - R15
     - With the multicast grant registered at the end of c8, masking the multicast grants of a
       unicast-first slot at the register input would use an unfinished unicast match at
       S ≥ 11, where the last accept falls at c(2·floor((S − 3)/2)), up to c12. At S = 12 input
       5, matched to output 9 by the fourth accept at c8, would also keep a multicast grant.
     - medium
     - The grant register holds the unmasked pick. lx_merge applies both maskings at c(S − 2)
       from the registered pick and the final unicast match. The slot schedule of the
       specification gives the unicast iterations up to c(2·U) for every S.
     - every top-level test at a set with S ≥ 11, which is every set of the list but 8_1_10
       (final matching against the model on every slot), the reference merge assertion of
       lx_merge_chk, and the grant-register assertion of lx_mcsel_chk
   * - R16
     - At 64/4/12 each stage enable is a compare of the broadcast cycle count and each
       configuration field comes straight from the active register of lx_csr, so single drivers
       reach up to tens of thousands of pins. As synthesized, one configuration bit (an inverter
       with 450 loads and a 3.6 ns slew) into the age product of every lx_mcib input missed by
       1,590.8 ps, and 140,965 endpoints failed behind such drivers. The earlier figure that
       closed timing gave those drivers an assigned buffer-tree delay instead of real buffers.
     - high
     - Every unit decodes its stage strobes one cycle ahead from ``slot_all_ahead`` into flops
       of its own, with one copy per group of eight ports where a strobe enables thousands of
       flops, and loads every configuration field it uses into its own register from
       ``csr_all_cfg_ahead``. ``syn/constraints.sdc`` limits every net to 32 loads, and
       ``repair_design`` buffers each unit before the link. The assigned-delay estimate is gone.
     - The bound checkers assert that every local strobe equals the decode it replaces and every
       copy its source of the cycle before, in every top-level test at every set of the list.
       The commit tests ``commit_every_cycle_*``, ``enable_toggle_every_cycle_*`` and
       ``start_near_sync_*`` exercise them. ``make synth-units`` at 64/4/12, with the units
       buffered and linked, has no failing endpoint (Landler-XBS Crossbar Scheduler
       Implementation, sections 2 and 3.1).
   * - R17
     - A configuration copy loads ``commit_apply ? active_d : active_q`` and resets to the same
       value as lx_csr's active register, so after the enable becomes a multiplexer both have the
       same next state. Flattened, lx_slot's copy of 406 flops merged into the active register,
       and eight group copies written alike synthesize to one flop, which restores the single
       driver.
     - medium
     - The active register, every configuration copy and every strobe copy are kept with a
       ``keep`` attribute on their always_ff. Unused bits of a copy are still removed.
     - ``make elab`` merges equal flops with ``opt_merge`` and fails unless every unit keeps its
       count of kept flop bits at every set of ELAB_BUILDS. Every unit matched its count at the six
       sets that ELAB_BUILDS held on commit 7e7eb20. ``make synth SYNTH_PORTS=16`` on the RTL of
       commit 0d1e7d7 (flat, before the single copies of lx_cred, lx_crx, lx_mcsel and lx_merge
       were kept) gave 29,489 flops and no failing endpoint (worst +499.9 ps), and gave the same
       figures on commit 27e7cbf, on which those copies are kept.

   * - R18
     - CFG_DELAY falls from 2 to 1 and CFG_LEAD rises from 0 to 4 in the commit at b(c). M(c) is
       meant for data slot c + 2, which M(c − 1) already owns, so M(c) is empty, but a new lead
       taken up by the word of c + 3 shortens the word of c + 2, which carries the cells of
       M(c − 1). A fall from 7 to 1 one commit earlier does the same to the word of c + 6.
     - high
     - A rise that takes effect at b(c) after b(0) reserves data slot x0, the meant data slot of
       M(c) or, where that is already owned, the data slot above the highest owned one. lx_merge
       takes x0 as owned, so M(c) is empty, and returns it to lx_csr, which keeps the old lead
       active through the word of x0 and applies the new one at b(x0). Only the empty word of x0
       is shortened (specification, sections 11.2 and 12.1).
     - ``lead_rise_with_delay_fall_2_13_2_11``, ``lead_rise_with_delay_fall_7_16_4_14``,
       ``lead_rise_after_delay_fall_7_8_1_10`` and ``lead_rise_after_delay_fall_2_24_4_16``
       under full load, the model on every cycle, and the harness check that no word which
       carries a grant is held shorter than its slot, which runs in every top-level test. The
       ``a_granted_word_held_whole_slot`` assertion of lx_xcfg_chk, the ``a_reserved_slot``
       assertion of lx_merge_chk, and the ``reserved_slot`` property of the lx_merge proof
       (``make formal``) check the same in the RTL. Run with the rise applied at once, the
       assertion and the harness check both fail.
   * - R19
     - A rise commits at b(c) and M(c) is made empty, then CFG_DELAY falls from 2 to 1 at
       b(c + 1). M(c + 1) is meant for c + 3, which no matching owns, so it takes the data slot
       whose word the rise shortened and its cells are cut.
     - high
     - x0 counts as owned in the ownership rule, so no later matching can own it. The commit at
       b(c + 1) also waits while the rise is pending (row R20).
     - ``lead_rise_then_delay_fall_2_8_1_10`` and ``lead_rise_then_delay_fall_7_13_2_11``, the
       ``a_owned_once`` assertion of lx_merge_chk and the ``owned_once`` property of the lx_merge
       proof.
   * - R20
     - CFG_DELAY 1, CFG_LEAD rises from 0 to 8 at b(c) and is set to 4 at b(c + 1). Taken as a
       fall, 4 applies to the word of c + 2 and shortens the word of c + 1, which carries cells.
       The pending 8 then applies to the word of c + 3 and stays while TIMING reads 4.
     - high
     - No commit takes effect while a rise is pending. COMMIT_PENDING stays 1 and writes to
       staged registers stay held until b(x0 + 1) at the earliest, so rises apply one at a time
       and the lead that ends up active is the one that TIMING reads back (specification,
       section 14.2). This form was chosen over a queue of pending leads because it needs one
       pending lead register.
     - ``lead_rise_then_fall_*`` and ``lead_rise_then_rise_*`` at CFG_DELAY 1, 2 and 7,
       ``lead_changes_back_to_back_16_4_14`` and ``lead_changes_back_to_back_64_4_12``, the
       harness read-back of TIMING against the lead in use, the ``no_commit_while_rise_pending``
       and ``active_lead_is_staged`` assertions of lx_csr_chk, and the cover point
       ``c_commit_held_by_rise`` of ``make coverage``.
   * - R21
     - S = 12, a 5-bit launch stamp and LAUNCH_OFFSET up to 2·S. A wrap-aware "reached or
       passed" compare finds a new entry with an offset of 20 already 12 behind the timer
       modulo 32 and starts it 20 cycles early in every slot. The equality compare that replaced
       it starts a message only in the cycle in which the timer equals its stamp, so a stamp that
       passes while the sender is busy waits a whole timer wrap and the port stays one wrap late
       until reset.
     - high
     - Every entry of lx_ctx_port keeps a due flag, set in the one cycle in which the timer
       equals its stamp and cleared when the entry is popped or rebuilt. A message starts when
       its head entry is due and the sender is free. A start after the stamp raises LAUNCH_LATE
       (event 12), which the launch rule (specification, section 13.1) never allows at the top.
     - The ``lx_ctx_port`` proof of ``make formal`` (8/1/10, k-induction of depth 16, with an
       environment that may break the offset rule) shows that every built entry starts exactly
       once, in order, at its stamp or in the first cycle after the sender is free, and its cover
       task reaches a late start. The ``lx_ctx_port`` unit testbench forces late starts against the
       rule and checks every start cycle, COUNTER[12], INT_STATUS and ``irq_o``. The
       ``no_late_launch`` assertion of lx_ctx_chk holds in every top-level test, and the
       ``resync_*`` tests run the largest offset in shortened slots at S = 10, 11, 13, 14, 15 and
       16.
   * - R22
     - Software commits ENABLE, then commits ENABLE with a staged SPEEDUP bit while the block
       waits for sync. The pulse makes b(0) fall before the second commit takes effect, so the bit
       is staged for a next start that never comes, because the scheduler stops only by reset.
       One cycle later the same writes give speedup mode, and the bit reads 1 while the block runs
       in normal mode.
     - high
     - SPEEDUP is not staged. It sits in the MODE register, is written only while STATUS.RUNNING
       is 0, acts from its value in b(0), and a write while running is ignored, so MODE reads
       back the acting mode (specification, section 20.2).
     - ``speedup_mode_writes_16_4_12``, ``speedup_mode_writes_24_4_16`` and
       ``speedup_mode_writes_64_4_12`` write MODE before the start, behind a pending commit, in
       the cycle before b(0), in b(0) and while running, and check the acting mode by MODE reads
       and by the matchings against the model. ``speedup_mode_absent_8_1_10`` and
       ``speedup_mode_absent_13_2_11`` check that the bit stays 0 where S < 12, and
       ``speedup_mode_reset_other_mode_*`` start the next run in the other mode after a reset
       under traffic.
   * - R23
     - Output 5 has credit 2, input 0 holds two class-3 cells for output 5 and input 1 one
       class-1 cell. M(m,0) grants input 0 at class 3. With that VOQ removed from M(m,1), output 5
       grants input 1 at class 1, so a class-1 cell goes ahead of a class-3 cell that could have
       been sent. If input 0 also holds a class-0 cell for output 5, that cell overtakes its own
       input's class-3 cell.
     - medium
     - The two request flags become one saturating copy min(count, 4) per counter. M(m,1)
       requests from the count less the grants of M(m − 1) and of M(m,0), so a VOQ of two cells
       is granted in both sub-slots (specification, section 20.4).
     - ``speedup_directed_16_4_12``, ``speedup_directed_24_4_16`` and
       ``speedup_directed_64_4_12`` run the case and its class-0 variant, and a VOQ of one cell
       that must be granted only once. The scoreboard checks strict class priority in each
       sub-slot of every matching, and the class priority assertion of lx_ucm_chk checks that no
       grant of M(m,k) goes to a lower class than one that its input still requests at that
       output in M(m,k).
   * - R24
     - Output 7 has credit 2 and multicast requesters i1 (rank 0) and i2 (rank 1), placed in
       sub-slots 0 and 1. The slot is unicast-first and M(m,0) matches i1 to output 9. The merge
       drops (i1, 7) in sub-slot 0 and keeps (i2, 7) in sub-slot 1, so output 7 idles in sub-slot
       0 and the heaviest input loses its grant, while the swapped order keeps both.
     - medium
     - In a unicast-first matching the multicast grants of each output are placed into the
       sub-slots in which the output is eligible and unicast left the output and the input free,
       keeping the most and the heavier grant in sub-slot 0 on a tie (specification, section
       20.7).
     - ``speedup_directed_*`` run the case and its tie case. ``speedup_mc_unicast_first_24_4_16``
       runs mixed traffic with every matching unicast-first, and the scoreboard recomputes the
       placement of every matching from the unit results and compares it with the final
       matching.
   * - R25
     - S = 12 in speedup mode. The four unicast iterations of the slot are split as the plan of
       the mode sets, ceil(4 / 2) = 2 for M(m,0) and the other two for M(m,1), so each matching
       gets two request-grant-accept iterations against the three per slot that the requirements
       ask of lx_ucm. With every pointer at 0, one class and credit at every output, input 0
       requests outputs 0, 1 and 2, input 1 outputs 1 and 2, and input 2 output 2. M(m,0) matches
       input 0 to output 0 in its first iteration and input 1 to output 1 in its second, and
       leaves input 2 and output 2 unmatched in sub-slot 0, which a third iteration would match.
     - low
     - Accepted. Per slot lx_ucm runs four iterations, and per matching two. The split of the
       plan is followed (specification, section 20.5). M(m,1) requests from the grants of M(m,0),
       so the two matchings run one after the other in the four iterations that the slot
       schedule holds at S = 12.
     - No test measures the match-size loss of two iterations per matching. The SciPy match-size
       report runs only on the dumps of normal-mode tests. The speedup targets are measured with
       this split by ``speedup_target_*`` (Landler-XBS Crossbar Scheduler Test Plan, section 2.4).
   * - R26
     - PLANES = 4, K = 1, CFG_DELAY 3 and MC_SLOTS 4. An accumulator that steps in every slot marks
       every fourth slot, and the data slots of all marked matchings fall in turn group 0, so plane 0
       carries every multicast-first matching. Once PLANE_ENABLE[0] is cleared no matching is
       multicast-first, and the multicast share that MC_SLOTS sets is gone. Every MC_SLOTS whose
       period is a multiple of T does the same.
     - high
     - The accumulator steps only for the matchings M(m) with m mod T = 0, so the T matchings that
       share one decision cover each turn group once. The pair rotation r(x) takes bit 4 of the
       turn number besides bit 0, so matching 0 of a pair does not follow the 16-turn cycle of the
       ratio (specification, sections 21.1 and 21.4).
     - ``planes_r26_mc_first_16_4_12_2`` and ``planes_r26_mc_first_24_4_16_4`` (K = 1, T = 2 and
       4) count the multicast-first turns of each plane at MC_SLOTS 1, 2, 4 and 8 over 640 slots
       each, first with every plane enabled and then with plane 1 (16_4_12_2) or plane 0
       (24_4_16_4) disabled. Each working plane must take MC_SLOTS in 16 of its turns to within two
       turns, and a disabled plane must carry no matching. The tests count turns, not multicast
       cells. The model self-test ``planes_slot_ratio_per_turn`` works the case above at 8 ports
       with PLANE_ENABLE 0xF and 0xE, and the step pattern with K = 2 at P = 4. The K = 2 line
       ``planes_r26_mc_first_speedup_24_4_16_4`` is in ``dv/tests/cases/long.list`` and has not
       been run.
   * - R27
     - P = 2, K = 1. Both lanes of port 9 on plane 1 are down, and plane 0 is then disabled. No
       matching has output 9 eligible, but OUT_ENABLE still holds it, so its residue bits stay.
       Input 3's cell to {9, 20} is served to 20 and keeps {9}, input 3 is never valid again, the
       cell never retires and its announce queue fills. An input and an output that share no plane
       with both lanes up end the same way.
     - high
     - Input i reaches output o when some enabled plane has the transmit lane of i and the receive
       lane of o enabled. The reach matrix is formed at the boundary at which a commit takes
       effect, and the residue bits of outputs that the input does not reach are pruned from the
       first matching of the commit, as those of a disabled output are (specification, section
       21.2).
     - Four tests at 16_4_12_2 under multicast at 0.15 cells per input and slot, mean fanout four
       and j = PORTS: ``planes_r27_lane_then_plane_16_4_12_2`` (both lanes of port 9 on plane 1
       cleared, then plane 0, the case above), ``planes_r27_split_lanes_16_4_12_2`` (input 3 left
       with its transmit lane on plane 0 only and output 9 with its receive lane on plane 1 only,
       then input 12 and output 2 in the same way), ``planes_output_down_mc_16_4_12_2`` (every
       receive lane of output 7, then of output 0) and ``planes_input_down_mc_16_4_12_2`` (every
       transmit lane of input 4, then of input 15, with unicast at 0.2). From bound + 8 slots after
       each commit of the enables, and for the next 300 slots, the scoreboard fails any HOL cell
       that waits more than 32 matchings, T times the bound of the requirements for j = PORTS. The
       drain at the end, with every lane enabled again, must empty every queue. The model
       self-test ``planes_residue_prune_at_commit`` works the case and three variants at 24 ports
       and checks the served set, residue and retire of each matching.
   * - R28
     - 16/4/12, P = 2, K = 1, uniform unicast at 95 %. With one enable per lane, clearing input 5's
       lane on plane 1 also takes output 5 out of every odd data slot, so output 5 takes at most 0.5
       cells per slot against 0.89 offered. Every other input loses about 3 %, its VOQ to output 5
       grows by about 560 cells over 20,000 slots, and the lane target fails.
     - medium
     - Each lane has two enables: TX_LANE_ENABLE for the lane from the line card into the plane,
       used by the input, and RX_LANE_ENABLE for the lane from the plane to the egress, used by the
       output (specification, sections 21.2 and 21.3).
     - ``planes_tx_lane_target_16_4_12_2`` and ``planes_tx_lane_target_64_4_12_4`` clear the
       transmit lane of input 5 on plane 1 under uniform unicast at 0.95 in normal mode. Input 5
       must take the lesser of its offered rate and (P − 1)/P cells per slot to within 1 %, and the
       other inputs together at least 0.94 of their offered cells (Landler-XBS Crossbar Scheduler
       Test Plan, section 2.5). A loss of 3 % at the other inputs alone would pass that limit, so
       the case rests on the comparison with the model in every cycle.
       ``planes_r28_rx_lane_16_4_12_2`` clears the receive lane of output 5 on plane 1 for 2,000
       slots under the same load and checks every matching, word and cell against the model and
       the crossbar model per plane. It sets no throughput limit.
   * - R29
     - P = 4, K = 2, CFG_DELAY 3, PLANE_ENABLE[1] cleared by a commit at b(100). M(98,0) went to
       plane 1 for data slot 102 and its grants left at b(99). Launching that word puts a grant on
       the disabled plane after the commit, and blanking it loses cells that line cards were told
       to send.
     - medium
     - A plane or lane enable committed at b(c) governs M(c) and the later matchings, from data
       slot c + 1 + D(c) on. Words already computed are launched and held as computed, and the
       targets are measured from that data slot (specification, sections 21.2 and 21.10).
     - ``planes_r29_disable_plane_1_speedup_24_4_16_4`` runs the case under unicast at 0.95 and
       enables plane 1 again after 400 slots. ``planes_plane_lane_sweep_delays_16_4_12_2``,
       ``planes_plane_lane_sweep_delays_speedup_16_4_12_2``,
       ``planes_plane_lane_sweep_delays_24_4_16_4`` and ``planes_lane_sweep_delays_8_1_10_2``
       disable a plane, a transmit lane and a receive lane and enable them again at every
       CFG_DELAY from 1 to 7, and ``planes_pair_one_plane_speedup_24_4_16_4`` and
       ``planes_lane_sweep_delays_64_4_12_4`` do so at 1, 4 and 7, with K = 2 in the speedup lines
       and K = 1 in the others. The crossbar model checks every grant of M(m) against the enables
       of the commit that governs M(m) and that every granted cell arrives once, and each of these
       tests fails unless some cell of a word computed before a disabling commit was carried on
       the disabled plane or lane. The model self-test ``planes_disable_from_committed_slot``
       works the case and checks that the word of data slot c + 2 carries M(c − 2) on plane 1 and
       that no later matching has plane 1 working.
   * - R30
     - P = 2, K = 1, CFG_DELAY falls from 3 to 1 at b(100). M(98) and M(99) own data slots 102 and
       103 on planes 0 and 1. As the plan was worded, the empty matchings M(100) and M(101) of the
       fall gave those planes empty words, and cells already granted and charged to credit were
       lost.
     - medium
     - The matchings that a fall leaves without a data slot launch no word, and every plane keeps
       the words computed for the data slots that earlier matchings own. Only a rise leaves data
       slots with empty words (specification, section 21.5).
     - ``planes_r30_delay_fall_3_1_16_4_12_2`` commits CFG_DELAY 1, 3 and 1 from 3, 100 slots
       apart, under unicast at 0.9 and multicast at 0.02. ``planes_delay_falls_rises_16_4_12_2``,
       ``planes_delay_falls_rises_24_4_16_4`` and their speedup lines step CFG_DELAY from 2
       through 1, 6, 2, 5, 1, 4, 3, 7 and 1, 80 slots apart, which gives falls of 1, 4 and 6 and
       rises of 3, 4 and 5 at P = 2 and 4 in both K. The crossbar model per plane checks that each
       bus changes only in its launch cycles and holds each word for T data slots, and that every
       granted cell arrives once. The model self-tests ``planes_delay_fall_writes_no_word``
       (the case above) and ``planes_delay_steps_per_plane`` (P = 4, K = 2, falls of 6, 5, 1 and
       3 and rises of 6, 3 and 2) check every plane word against the owner of its data slot.

A CFG_LEAD rise in speedup mode could reserve only sub-slot 1 of x0, because only that word is
shortened. A rise is rare, so the whole data slot stays reserved and both modes keep one rule.
