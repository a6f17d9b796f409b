# Landler-XBS crossbar scheduler

Landler-XBS is the central scheduler of a cell-switched optical crossbar. Every slot it reads one
request message from each of PORTS control links, keeps the request state of every virtual output
queue, every egress credit and every multicast head-of-line cell, computes one unicast-and-multicast
matching, and sends one grant message on every grant link and one configuration word to the
crossbar. The default build has 64 ports, four classes and a slot of twelve cycles at
585.9375 MHz (20.48 ns). In speedup-two mode the crossbar runs at twice the port rate, and every
slot yields two matchings and two configuration words. A build with PLANES of 2 or 4 drives that
many crossbar planes, each with its own configuration bus, and spreads the matchings over them.

The block is specified in the Landler-XBS Crossbar Scheduler Interface Specification. Its tests
and their results are given in the Landler-XBS Crossbar Scheduler Test Plan, the review findings
and the tests that cover them in the Landler-XBS Crossbar Scheduler Design Review, and synthesis,
layout and CI cost in the Landler-XBS Crossbar Scheduler Implementation.

## 1 Block diagram

```
 slot_sync_i ──► lx_slot ──── timebase, offsets, launch strobes ───────────────┐
                                                                               │
 ctl_word_i ──► lx_crx ──┬─► lx_voq ──► lx_ucm ─────────┐                      │
  (PORTS x 32)  lanes,   ├─► lx_cred ── masks ──────────┤                      │
                CRC,     └─► lx_mcib ──► lx_mcsel ──────┴─► lx_merge ──┬─► lx_xcfg ──► xcfg_select_o,
                buffers                                  final matching │            xcfg_parity_o,
                                    ▲                                   │            xcfg_valid_o
                                    └──── grants of M(m−1) ◄────────────┤
                                                                        └─► lx_ctx ──► gnt_word_o
 APB4 ◄──► lx_csr ── staged registers, counters ──► every unit, irq_o                  (PORTS x 32)
```

## 2 Features

Every feature below is built in RTL and exercised by the tests of section 2 of the Landler-XBS
Crossbar Scheduler Test Plan. The flop copies of the last item are checked by `make elab`.

- PORTS 8 to 64, CLASSES 1 to 4, SLOT_CYCLES (S) 10 to 16 and PLANES 1, 2 or 4, set by defines.
  CI lints the 13 sets of `BUILDS`, elaborates the 12 of `ELAB_BUILDS` and runs tests at 13 sets,
  four of them with planes (8/1/10 and 16/4/12 with two planes, 24/4/16 and 64/4/12 with four).
- Control receive with deframing, CRC-16, sequence-gap counting, field checks, a two-message lane
  buffer and a restart handshake that ignores stale acknowledgements of a previous run.
- VOQ counters of 12 bits in 1R1W RAM banks of two inputs, with clamps and the absolute refresh.
- Egress credits from tagged free-count reports, and port enables.
- Multicast input blocks with announce queues, residue, fanout, saturating age and the
  programmable weight.
- WRRM selector with a pairwise rank, rotating tie-break, OPI and round-robin completion. Only
  effective inputs use up one of the j weighted iterations (0 to 64, set at run time).
- Prioritized request-grant-accept unicast matching with per-class pointers, merged with
  multicast by a programmable slot ratio.
- Configuration words with idle-input selects, parity and a programmable lead. A lead rise under
  traffic reserves one empty data slot, so no word that carries cells is held short.
- Grant messages with CRC and per-port launch offsets. A start that its sender delays is made
  once, late and counted (LAUNCH_LATE).
- Slot timebase with sync capture, sync-loss detection and a slew of one cycle per slot.
- APB4 registers that take effect together at a slot boundary, 13 event counters and an
  interrupt. Every output comes from a flop.
- A decision loop that closes within the slot at every S. The build with S = 10 is clocked at
  488.28 MHz, so its slot also lasts 20.48 ns.
- Speedup-two mode in builds with S ≥ 12, chosen by MODE.SPEEDUP before the start. Each slot
  gives two matchings on the same engines: sub-slot eligibility from the egress credits, a VOQ of
  two cells granted in both sub-slots with strict class priority in each, multicast selection
  with an output capacity of two, a merge that moves multicast grants into the sub-slots that
  unicast left free, two configuration words per data slot, and the second unicast grant and
  the multicast sub-slots in word 2 of the grant message.
- Crossbar planes (PLANES of 2 or 4). The K matchings of a slot (one, or two with speedup) go to
  the planes of the slot's turn group, each plane holds its word for P/K slots on its own bus, and
  the first matching of a pair alternates between its two planes. PLANE_ENABLE and a transmit and
  receive enable per lane and plane take planes and lanes out of service from a chosen data slot,
  without losing granted cells. Eligibility, unicast masks and the multicast placement follow the
  lanes of each matching, residue bits of outputs that an input no longer reaches are pruned, the
  slot ratio steps once per turn, a CFG_LEAD rise reserves one data slot per turn group, word 2
  of the grant message names the plane, and a counter per plane counts the cells it carried.
- Stage strobes and configuration fields held in flops of each unit, so none is broadcast from
  lx_slot or lx_csr. `make elab` fails when a unit's kept flop count differs from the count that
  its build parameters give.

## 3 Measured results

Release 1.0 is the design of commit 735f1ec, on which its release runs were made. Speedup-two
mode was added after it, and every test of the release passes unchanged, cycle for cycle, in
normal mode. Each figure names the make target that measured it and the commit of the RTL it ran
on. Runs on the default build are at 64/4/12. Figures of earlier commits were not measured again.
The synthesis and layout rows are those of the release design, without the mode, unless a row
names the mode (section 4).

| Target | Figure | Make target | Commit |
|---|---|---|---|
| Grant words, configuration buses and `irq_o` equal to the reference model on every cycle, with the copy of the port masks in lx_merge | 730 passed, 0 failed (281 top-level and 449 unit testbench runs, 396 of them of lx_mcsel), the two listed known issues failing as listed | `make test` (in `.ci/run`) | d65f5b8 |
| Grant words, configuration buses and `irq_o` equal to the reference model on every cycle, with the sync loss tests at a LOSS commit | 577 passed, 0 failed (281 top-level, including the five sync loss lines, and 296 unit testbench runs), the two listed known issues failing as listed | `make test` (in `.ci/run`) | 1039cfa |
| Grant words, configuration buses and `irq_o` equal to the reference model on every cycle, with planes | 572 passed, 0 failed (including the 45 planes lines), the two listed known issues failing as listed | `make test` (in `.ci/run`) | df315cc |
| Grant words, configuration bus and `irq_o` equal to the reference model on every cycle, in both modes | 521 passed, 0 failed (230 top-level, the match-size report and 290 unit testbench runs), the two listed known issues failing as listed | `make test` | 2879cae |
| Random top-level tests on 20 fresh seeds at 8/1/10, 16/4/12 and 64/4/12 | 2,600 runs, 0 failed (39 runs of the two listed multicast-target tests failing as listed) | `make -C dv sweep` | 6ff2771 |
| Speedup-mode tests on 8 fresh seeds and normal-mode tests on 3, at 16/4/12 | 232 and 186 runs, 0 failed | `make -C dv sweep SWEEP_TESTS=... SWEEP_SKIP=...` | cc012fc |
| Speedup-mode tests on 8 further seeds at 16/4/12, after the change of the M(m,1) mask | 200 runs, 0 failed | `make -C dv sweep SWEEP_TESTS=...` | 275a202 |
| Every swept test mapped to 16/4/12 on one further seed, after the change of lx_merge | 78 runs, 0 failed | `make -C dv sweep SWEEP_SETS=16_4_12` | fbfcc39 |
| Speedup mode: uniform unicast at 99 % load, 3,000 slots, accepted ≥ 98 % of offered | 0.9958 of offered (normal mode on the same arrivals, reference model: 0.9804), mean VOQ occupancy 10.9 and 16.4 cells per input (first and second half), largest egress buffer 23 of 32 | `make test` (`speedup_target_uniform_99_short`) | 1da3dac, a66a6cf |
| Speedup mode: 2/3 of each input's load to output i and 1/3 to i + 1, 95 % load, 3,000 slots, accepted ≥ 98 % | 1.0000 of offered (normal mode 0.9156), mean VOQ occupancy 3.8 cells per input in both halves | `make test` (`speedup_target_own_output_95_short`) | 1da3dac, a66a6cf |
| Speedup mode: multicast, mean fanout four, load 0.748, j = 8, mean cell delay at most half of normal mode's | 1.326 slots against 11.68 slots (0.114) | `make test` (`speedup_target_mc_delay_j8_short`) | 1da3dac, a66a6cf |
| The three speedup targets over 20,000 slots | uniform 99 %: 0.9986 of offered (normal 0.9717), mean VOQ occupancy 23.4 and 30.2 cells per input; two outputs per input: 1.0000 (normal 0.9155), 3.8 cells in both halves; multicast: 1.323 slots against 11.61 (0.114) | `make -C dv test-long` (`speedup_target_*`) | 1da3dac |
| Crossbar planes: the 45 planes lines of the test list against the RTL at 8/1/10 and 16/4/12 with two planes and 24/4/16 and 64/4/12 with four | 45 passed, 0 failed | `make test` (`planes_*`, run as lists of those lines) | 4aed259, b212a9a |
| Planes, uniform unicast at 95 % load with K = 1, accepted ≥ 94 % (normal-mode target) | 0.9974 at 16/4/12 with two planes, 0.9959 at 64/4/12 with four (about 3,000 and 2,300 slots) | `make test` (`planes_uniform_95_*`) | 4aed259, b212a9a |
| Planes, uniform unicast at 99 % load with K = 2, accepted ≥ 98 % (speedup target) | 0.9976 and 0.9940 | `make test` (`planes_uniform_99_speedup_*`) | 4aed259, b212a9a |
| Planes, share of each plane at 95 % load, 0.99/P to 1.01/P | K = 1: 0.4999 to 0.5001 and 0.2499 to 0.2502; K = 2: 0.4988 to 0.5012 and 0.2493 to 0.2508 | `make test` (`planes_uniform_95_*`) | 4aed259, b212a9a |
| Planes, one plane disabled by a commit at 95 % load, K = 2, accepted ≥ 94 %, no grant on it from the first data slot the commit governs, none lost or duplicated | 0.9924 and 0.9993, with the harness checks of every plane, lane and cell passing | `make test` (`planes_plane_disable_95_speedup_*`) | 4aed259, b212a9a |
| Planes, one transmit lane of input 5 disabled at 95 % load, K = 1: that input within 1 % of min(offered, (P − 1)/P), every other input as in normal mode | 0.5000 cells per slot (limit 0.5) and 0.7500 (limit 0.75); other inputs 0.9986 and 0.9984 of offered | `make test` (`planes_tx_lane_target_*`) | 4aed259, b212a9a |
| The planes targets over 20,000 slots at 16/4/12 with two planes | uniform 95 %: 0.9996 (K = 1) and 0.9999 (K = 2), shares 0.4999 to 0.5001; 99 % with K = 2: 0.9989; plane disabled: 0.9988; lane: 0.5000 cells per slot, other inputs 1.0000 of offered | `make -C dv test-long` (`planes_*_20000_slots_16_4_12_2`, run one by one) | b212a9a |
| The planes targets over 20,000 slots at 64/4/12 with four planes | uniform 95 %: 0.9997 (K = 1) and 1.0000 (K = 2), shares 0.2498 to 0.2505; 99 % with K = 2: 0.9990; plane disabled: 1.0000; lane: 0.7500 cells per slot, other inputs 0.9998 of offered | `make -C dv test-long` (`planes_*_20000_slots_64_4_12_4`, run one by one) | b212a9a |
| Request-to-earliest-grant latency fixed, at most three slots | three slots for every isolated request | `make test` (`latency_fixed_three_slots_*`, `fibers_skew_cancelled_*`) | 6b4de81 |
| No word that carries cells held short across CFG_LEAD rises | none in any top-level test | `make test` (`lead_*` and the harness word check) | 6b4de81 |
| Unicast at 95 % load, 4,000 slots, accepted ≥ 94 % of offered | 0.9986, mean VOQ occupancy 23.8 and 26.7 cells per input (first and second half) | `make test` (`throughput_uniform_95_load_short`) | 6b4de81 |
| The same over 20,000 slots | 0.9997 (seed 7) and 0.9996 (seed 101), mean VOQ occupancy 25.1 and 24.5 (first halves), 25.3 and 25.1 (second halves) | `make -C dv test-long` (`throughput_uniform_95_load*`) | 07928e3, ebb07e4, 9d742f4 |
| Unicast match size against the maximum (SciPy), 80 % load | 86.7 % over 2,243 matchings | `make test` (`unicast_bernoulli_64_4_12`) | 6b4de81 |
| The same at 90 % load and S = 10 | 90.7 % over 20,291 matchings | `make -C dv test-long` (`unicast_bernoulli_90_64_4_10`) | 9d742f4 |
| HOL bound M + f·N/a − 1, multicast only, j = 64 | bound of 67 matchings (WEIGHT_A 15, WEIGHT_F 1) never passed, longest wait 14 | `make test` (`mc_hol_bound_64_ports`) | 6b4de81 |
| The same over 20,000 slots | bound never passed, longest wait 19 matchings | `make -C dv test-long` (`mc_hol_bound_64_ports_long`) | 07928e3, ebb07e4, 9d742f4 |
| Highest multicast load at which pure WBA keeps mean cell delay under ten slots | 0.748, 9.76 slots | `make -C dv study` | ef74056 |
| j = 8 within 15 % of pure WBA at that load, model | 11.60 slots, 1.19 times pure WBA, missed | `make -C dv study`, `make -C dv study-grid` | ef74056 |
| The same on the RTL, same arrivals, 3,000 slots | 1.208, missed | `make test` (`mc_target_cell_delay_j8`) | 6b4de81 |
| The same over 20,000 slots | 1.166, missed | `make -C dv test-long` (`mc_target_cell_delay_j8_long`) | 735f1ec |
| Runs of `dv/tests/cases/long.list` and the 64-port unit testbenches | 17 passed, 0 failed | `make -C dv test-long` | 735f1ec |
| Line and branch coverage after exclusions, one-plane builds | 100.0 % of 599 lines and 564 branches after the exclusions of the plane-only code (29 points excluded), 44 of 44 cover points | `make coverage` (in `.ci/run`) | d65f5b8 |
| Formal proofs with the planes proof | 20 of 20 tasks passed, the longest (lx_mcsel_speedup prove) in 243 s | `make formal` (in `.ci/run`) | d65f5b8 |
| 49 one-line RTL mutants | 42 killed, 5 proved equivalent (m06, m25, m28, m36, m65), 2 waived as equivalent by reading (m54, m58) | `make mutants` (in `.ci/run`) | d65f5b8 |
| CI with the planes sets on eight cores | 2,252 s (clean clone, empty HOME, idle machine), over the half hour that CI aims at; lint was the last target, its three 64-port builds waiting for the large-build slots | `.ci/run` | df315cc |
| Effective-iteration rule of lx_mcsel at 8/1/10 | passed in 1,450 s beside two layouts | `make formal-long` | e34d7fb |
| Link protocol model | 10,635,338 states, no error, about four minutes | `make model` | df75dfe |
| CI with the plane grant counts of the model at the cycle of section 21.7, eight cores | 2,258 s (clean clone, empty HOME, idle machine), over the half hour that CI aims at; every target passed: test 730 passed, 0 failed (1,620 s), lint last (2,258 s), its 64-port builds waiting for the large-build slots; the cause of the rise over the 1,863 s of d65f5b8 was not traced | `.ci/run` | 11a4d92 |
| CI with one encoder per class in the arbiters of lx_ucm, eight cores | passed in 1,364 s (clean clone, empty HOME, idle machine): test 730 passed, 0 failed; formal 20 of 20; mutants 42 killed, 5 proved, 2 waived; coverage 100 % of lines and branches, 44 of 44 cover points; lint and elab clean | `.ci/run` | 3345029 |
| CI with the taken outputs of lx_ucm, eight cores | passed in 3,359 s (clean clone, empty HOME, beside the layout of lx_voq at 8/3/12): test 730 passed, 0 failed; formal 20 of 20; mutants 42 killed, 5 proved, 2 waived; coverage 100 % of lines and branches, 44 of 44 cover points; lint and elab clean | `.ci/run` | d35b736 |
| CI with every unit laid out, eight cores | 1,863 s (clean clone, empty HOME, idle machine), about a minute over the half hour that CI aims at; elab was the last target (1,863 s, the 64-port elaboration 1,196 s of it), then lint (1,858 s), coverage (1,440 s), test (1,354 s), mutants (1,107 s) and formal (331 s) | `.ci/run` | d65f5b8 |
| CI on eight cores, within half an hour | 1,157 s (clean clone, empty HOME, beside a 64-port synthesis), with coverage failing on two stale exclusion lines, fixed in the next commit | `.ci/run` | 2879cae |
| CI on two cores, within 120 minutes | 2,319 s | `.ci/run` (`taskset -c 0,1`) | d55752a |
| Gate netlist of the whole top with the mode at 16/4/12, reset from X and one test in each mode | 3 passed, 0 failed | `make netlist-sim SYNTH_PORTS=16` | 0644bdb |
| Whole top with the mode at 16/4/12, slow corner, before placement, 256 ps allowance | no failing endpoint, worst setup slack +235.9 ps | `make synth SYNTH_PORTS=16` | 0644bdb |
| Whole top at 64/4/12 at 585.9375 MHz, slow corner, before placement, 256 ps allowance | no failing endpoint, worst setup slack +3.6 ps, 2,083,819 cells | `make synth-units` | 735f1ec |
| Speedup mode, each unit alone at 64/4/12 at 585.9375 MHz, slow corner, before placement, 256 ps allowance | every unit but lx_merge meets the clock alone, least slack +169.5 ps (lx_mcsel), 3,370,160 cells without lx_merge; lx_ucm +182.8 ps in 773,390 cells; lx_merge not finished, whole top not linked | `make size-unit-UNIT SYNTH_PORTS=64` | 31a4a2b, 1544304 (lx_ucm) |
| Ten-cycle path at 64/4/10, 488.28 MHz, before placement, 307.2 ps allowance | no failing endpoint, worst setup slack +361.1 ps (c7 round-robin search of lx_mcsel), 862,042 cells; lx_mcib, lx_mcsel and lx_merge linked, the other eight units black boxes | `make synth-units-ten SYNTH_PORTS=64` | fa8a99d |
| Layout with the mode at 16/4/12, port budgets that meet (minimum input delay 20 ps, output load 4.0 fF) | every unit and part laid out at 16/4/12 clean at WC and BC, least setup slack +20.0 ps (lx_cred at WC), least hold slack +33.4 ps (lx_merge at BC); lx_merge +58.3 ps at WC with the taken outputs of lx_ucm; lx_ucm with one encoder per class in its arbiters +405.5 ps at WC, 47,296 instances | `make pnr` (`PNR_UNITS=` one unit a run) | 1544304 (lx_ucm), 3e207ce, ab9f9a1, 2c3cd08, 69deb3a |
| Layout of lx_voq whole at the reduced build 8/3/12 | clean, setup +48.0 ps at WC, hold +33.7 ps at BC (−0.5 ps of setup after global routing) | `make pnr PNR_UNITS=` | b5c6ec4 |
| Layout of lx_top's reset synchronizer | clean, setup +1,043.5 ps at WC, hold +42.6 ps at BC | `make pnr PNR_UNITS=lx_rst_sync PNR_REDUCED_UNITS=` | 7d9e7aa |

The tests and proofs behind these figures are described in sections 2, 4, 5 and 6 of the
Landler-XBS Crossbar Scheduler Test Plan, and every synthesis, layout and CI run in sections 3 to
12 of the Landler-XBS Crossbar Scheduler Implementation. The layouts with the minimum input delay
of 85.3 ps that came before the current budgets are kept there (sections 6.2 and 10.3).

## 4 Known issues

The items below hold no data corruption or hang. The first three are failing tests that
`dv/tests/cases/known_issues.list` also names, so `make test` and `make -C dv test-long` report
them apart and do not fail on them.

- `mc_target_cell_delay_j8` fails because the RTL at j = 8 misses the 15 % limit against pure WBA
  (1.21 at WEIGHT_A 15, WEIGHT_F 1 and load 0.748, section 3), and no a, f pair of the model's
  grid meets it (specification, section 9.4).
- `mc_target_cell_delay_j8_long` fails for the same reason over 20,000 slots (1.17).
- `mc_target_hol_latency_j8` fails because the mean HOL time alone (first HOL matching to retire)
  never reaches ten slots at any load, so that reading of the target names no load.
- Timing at 64 ports is met only before placement, with cell delays, an ideal clock and reset and
  the setup allowance for wires and skew. The grant iteration of lx_ucm had the least of it in the
  link of 735f1ec (+3.6 ps). No unit is placed at 64 ports.
- The ten-cycle build is timed at 64 ports only on the path of the pick and the merge (design
  review rows R12 to R14), because the other eight units are black boxes in that link.
- The minimum input delay of 20 ps is met at each port only up to the delay of the BUFx2 that
  the SDC places ahead of every input, which STA adds to it (4.1 ps at BC on the worst input hold
  path of lx_ctx). Every layout keeps at least 33.4 ps of hold at BC (lx_merge) against the 30 ps
  asked for, and the budgets were not changed, because that would call for every layout again
  (implementation, section 12). Hold is not timed on the assembled block.
- The maximum port budgets do not meet either. Each layout allows 70 % of the cycle to the logic on
  its own side of a port, so a path through two units is timed for up to 140 % of the cycle across
  the two layouts. Setup between units is timed only before placement, by `make synth-units` at
  64/4/12 and `make synth` at 16/4/12.
- The block at 64 ports exceeds the cell estimate of row R8 of the design review, because its
  largest structures were not reduced.
- The line cards of the harness are given their own fiber delays, so the way a line card learns
  them is not modelled. While it acknowledges a restart, a line card sends its first four
  announces in turn rather than one announce in every message.
- Speedup-two mode is synthesized at 64/4/12 only unit by unit. lx_ucm meets 585.9375 MHz alone
  on the current RTL (+182.8 ps). The other units but lx_merge met it alone on the RTL of commit
  31a4a2b, with the least margin in lx_mcsel (+169.5 ps), and were not sized again after the
  planes builds and the ten-cycle changes. The synthesis of lx_merge did not finish (its mapping
  in ABC was stopped after two hours, on the RTL before the copies of section 10.3, and it was not
  run again), so the whole top with the mode is not linked at 64 ports and no path between units
  is timed at that size (implementation, section 10.1).
- lx_merge was not synthesized at 64 ports after lx_ucm took over the taken outputs. Its merge
  cycle runs the multicast placement and then an OR over every output into the idle flops, an
  arbiter followed by a gather over every port in one cycle as in the accept iteration of lx_ucm,
  and that path is not timed at 64 ports.
- The layout of lx_merge at 16/4/12 meets timing with the setup margin of 100 ps that
  `syn/config.mk` gives lx_merge and lx_ucm only. No plain `make pnr` of every unit was run after
  lx_ucm took over the taken outputs. Each unit was laid out by its own run of the target, lx_ucm
  last on commit 1544304 and every other unit on RTL that has changed since only in comments.
  Run one after another, the layouts of section 12 of the implementation take about nine hours on
  eight cores, lx_voq whole at 8/3/12 not counted.
- No 64-port build with S other than 10 and 12 is synthesized. At S = 11 lx_mcsel ORs its roots
  over every output in the cycle of the last root compare, a path that is timed only at S = 10
  (section 3), where the clock is slower.
- In speedup-two mode at S = 12 each matching gets two request-grant-accept iterations, four per
  slot, as the mode's split sets. No test measures the match size lost to the second matching's
  shorter run (row R25 of the design review).
- In the speedup targets the normal-mode figures come from the reference model on the same
  arrivals, not from a second RTL run. The model matches the RTL on every cycle in normal mode in
  every test.
- At 99 % uniform load the random draw offers some outputs more than one cell per slot, so the
  VOQ occupancy of speedup mode still grows slowly (23.4 to 30.2 cells per input over 20,000
  slots). The harness bound on it (second-half mean at most 1.5 times the first plus one) holds.
- The egress model of the harness takes both cells of a slot before it drains one, which is the
  largest occupancy that the specification allows.
- Crossbar planes are built, simulated, elaborated and proved at small size, but not closed in
  implementation. No unit was synthesized at 64 ports with planes, `make synth-units` was not run
  with `SYNTH_PLANES`, no unit was laid out with planes and `make netlist-sim` has no planes test
  (its script takes three-field set names). lx_merge alone at 32/4/12 missed setup before
  placement, by 404 ps with four planes and by 565 ps with one plane and speedup mode built in
  (the latter before its copy of the port masks), on paths from its input ports with the 512 ps
  input budget (implementation, section 11.2).
- `make coverage` runs no planes build, so the plane logic has no line, branch or cover-point
  figure. It is exercised by the planes tests of `make test`, the bound checkers and the
  lx_merge_planes proof.
- Row R25 of the design review is not measured: no test reports the unicast match size of each
  matching against the maximum in speedup mode, with or without planes.
- No test of the suite reads or clears a PLANE_GRANTS counter while matchings are counted:
  `planes_registers_*` reads each counter after a drain only, so the cycle in which a count is
  raised (specification, section 21.7) and a count that meets a clear are not checked by
  `make test`.
- With every transmit lane of an input down, or every plane disabled, the input reaches no output,
  so its multicast HOL cells retire unserved at their first matching, as the cells of an input
  whose outputs are all disabled do (specification, section 21.2).
- The harness delivers a cell when its data slot is resolved and does not model its T slots in
  flight. It checks the HOL bound with lanes down as the bound of the requirements times T, for
  cells that reach HOL after the commit, because the specification states the bound only with
  every plane and lane enabled. The line-card model announces again the copies that pruning
  removed. Applying a lane enable one slot early is not caught by the lane tests, only a plane
  enable by the plane test.
- With the planes sets, `.ci/run` took 2,252 s on eight cores on an idle machine (commit df315cc)
  and 3,999 s beside a 64-port synthesis (commit 1039cfa), over the half hour that CI aims at. The 64-port lint, elaboration and harness builds share two large-build slots, because run
  all at once they exceeded the memory of the machine and the kernel stopped one of them. CI on
  two cores was not measured with the planes sets.
- Increments sent in the quiet slots after a reset are ignored, so they come back only through the
  refresh rotation (up to PORTS x CLASSES slots).
- The VOQ bank and CI lx_mcsel proofs run at four ports (test plan, sections 5.1 and 5.2). The
  eight-port lx_mcsel proof runs in `make formal-long`, outside CI. lx_voq_hist and the CRC check
  are left to the lx_voq and lx_crx testbenches and the top-level tests.
- Mutant rows m03, m08, m33 and m54 are found by line number alone, because their text repeats
  in their files, so an edit above them makes `make mutants` fail on the row.
- Mutant m06 is proved by a SymbiYosys miter instead of eqy or mcy, because its eqy proof was too
  slow (test plan, section 5.3). The eqy proof of m36 assumes, unchecked, that lx_ctx reads
  lx_slot's distance output no earlier than the first running slot loads it.

## 5 Folders

The folders of the repository are listed in the table below.

| Folder | Contents |
|---|---|
| `rtl/` | SystemVerilog sources, `lx.f` (design) and `lx_chk.f` (bound checkers) |
| `rtl/chk/` | assertion checker modules, bound into the units in simulation |
| `dv/model/` | C++ transaction-level reference model, its self-test and the WBA study |
| `dv/tb/` | C++ Verilator harness: line cards, link models, timing card, scoreboards |
| `dv/unit/` | unit testbenches of lx_crx, lx_voq, lx_ucm, lx_mcsel and lx_ctx_port |
| `dv/gate/` | gate netlist checks: reset from X in Icarus, flattening for the harness |
| `dv/tests/cases/` | top-level test lists and known issues |
| `dv/mutants.tsv` | mutant table |
| `doc/` | specification, test plan, design review and implementation |
| `sw/lx_regs.h` | register header |
| `syn/` | ASAP7 flow configuration, constraints and the timing scripts of `make synth` and `make synth-units` |
| `model/` | Murphi model of the link protocol (`make model`, outside CI) |
| `formal/` | SymbiYosys proofs (`make formal`, `make formal-long`) and, under `formal/mutants/`, the mutant equivalence proofs (eqy files with their environments, and one SymbiYosys miter) |
| `scripts/` | lint waivers, the elaboration script and the mutant, coverage and layout-check scripts |
| `dv/scripts/` | SciPy match-size report |
| `.ci/` | `run`, the CI entry point |

## 6 Running

The test command is `make lint elab test coverage formal mutants`. `.ci/run` is the CI entry. It
installs ccache (Debian) and numpy and SciPy (PyPI), fails when a tool is missing, prints the tool
versions and runs the six targets side by side, each as its own make with its log in
`build/logs/`. It ends with one line per target and the count passed and failed, and fails when
any target fails. `make test` and every `make test-one` build in folders of their own under
`build/`, so they can run side by side. Builds of 48 ports or more hold one of two large-build
slots (`HEAVY_SLOTS`) in every target, to keep CI within memory. Build products go to `build/`.

Outside CI run the 20,000-slot runs, the 64/4/10 runs and the 64-port unit testbench builds
(`make -C dv test-long`), the eight-port lx_mcsel proof (`make formal-long`), the WBA grid
(`make -C dv study-grid`), the link protocol model (`make model`, which needs the Debian package
rumur), synthesis (`make synth` flat, `make synth-units` unit by unit and linked, and
`make synth-units-ten` for lx_mcib, lx_mcsel and lx_merge at ten-cycle slots), layout
(`make pnr`), the per-unit equivalence against an earlier commit (`make equiv EQUIV_REF=COMMIT`),
the seed sweep (`make -C dv sweep SWEEP_SEEDS=...`) and the gate netlist checks
(`make netlist-sim`, on the netlist of `make synth`).

The whole top is over 40,000 cells, so `make pnr` lays it out unit by unit at 16/4/12 from one
config (`syn/config.mk`) and one SDC (`syn/constraints.sdc`), with the reset synchronizer of
lx_top as a unit of its own. lx_voq is over 40,000 cells too, so it is laid out by its bank and
its input history at 16/4/12 and then whole at the reduced build 8/3/12 (Landler-XBS Crossbar
Scheduler Implementation, section 6.1). `make pnr` fails when any of these layouts fails
`scripts/pnr_check.py`.
