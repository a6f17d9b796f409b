# Landler-XBS crossbar scheduler

Landler-XBS is the central scheduler of a cell-switched optical crossbar. Every slot it reads one
request message from each of PORTS control links, keeps the request state of every virtual output
queue, every egress credit and every multicast head-of-line cell, computes one unicast-and-multicast
matching, and sends one grant message on every grant link and one configuration word to the
crossbar. The default build has 64 ports, four classes and a slot of twelve cycles at
585.9375 MHz (20.48 ns).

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

Every feature below is built in RTL and exercised by the tests named in section 2 of the test plan
and section 2 of the design review.

- PORTS 8 to 64, CLASSES 1 to 4 and SLOT_CYCLES 10 to 16 by defines. CI lints, elaborates and
  tests 8/1/10, 11/3/15, 13/2/11, 16/4/12, 16/4/14, 24/4/16, 37/3/13 and 64/4/12, and lints 64/4/10.
- Control receive with deframing, CRC-16, sequence-gap counting, field checks, a two-message lane
  buffer with a fixed cut-off, lane phase reports, and a restart handshake after a programmable
  number of quiet slots, so a stale acknowledgement of a previous run never restarts a port.
- VOQ counters (12 bits, 64 x 64 x 4 by default) in 1R1W RAM banks of two inputs, one
  read-modify-write per touched entry and slot, clamps, and the absolute refresh with a 16-matching
  grant history.
- Egress credits from tagged free-count reports with a 16-data-slot history, and port enables.
- Multicast input blocks with four-cell announce queues, residue, fanout, saturating age and the
  weight a·age + f·(PORTS − fanout), with a·age formed as a product.
- WRRM selector with pairwise rank, rotating tie-break, OPI and round-robin completion, where only
  effective inputs use up one of the j weighted iterations (0 to 64, set at run time).
- A decision loop of one cycle per path. At S ≥ 11 the multicast grant is registered after the
  pick. At S = 10 the pick and the merge share one cycle at 488.28 MHz, so the slot stays 20.48 ns.
- Prioritized request-grant-accept unicast matching with per-class pointers and floor((S − 3)/2)
  iterations, merged with multicast by a programmable slot ratio.
- Configuration words with idle-input selects, parity and a programmable lead. A lead rise under
  traffic reserves one empty data slot, so no word that carries cells is ever held short.
- Grant messages with CRC, per-port launch offsets, the exact cycles to the data slot and the
  active offset. Each queued message keeps a due flag, so a start that its sender delays is made
  once, late and counted (LAUNCH_LATE), never a timer wrap later.
- Slot timebase with sync capture, sync-loss detection and a slew of one cycle per slot in the
  shorter direction, with slot lengths fixed eight slots ahead.
- APB4 registers that take effect together at a slot boundary, one read wait state, writes held
  while a commit is pending, 13 event counters and an interrupt on the cycle that the
  specification gives for each event. Every output comes from a flop.
- Stage strobes decoded a cycle ahead and configuration fields copied into flops of each unit, one
  copy per eight ports where one reaches thousands of flops, so none is broadcast from lx_slot or
  lx_csr. The copies carry `keep`, and `make elab` fails when a unit's kept flop bits, after equal
  flops are merged, differ from the count that its build parameters give.

## 3 Measured results

The results are given in the table below, each with the make target that measured it and the
commit of the RTL it ran on. Runs on the default build are at 64/4/12. Where a printed figure has
not been read again since the commit that first stated it, that commit is named. The design of
commit fbc8faa is the current one. Commits 6b4de81, 8560210 and d55752a differ from it only in
lx_cred, which now forms its input mask once for the mask and the copies it keeps for lx_ucm, and
a Yosys equivalence check found the two forms of lx_cred equal at 8/1/10 and 16/4/12. Commits
9a648cb and 9d742f4 also lack those copies, which the 64-port link of section 3 of the
implementation document asked for.

| Target | Figure | Make target | Commit |
|---|---|---|---|
| Grant words, configuration words and `irq_o` equal to the reference model on every cycle | 237 passed and 0 failed: the 161 top-level tests of `top.list` at all nine sets that are not known issues, the match-size report of `unicast_bernoulli_64_4_12` and the checks of the five unit testbenches | `make test` | fbc8faa |
| Request-to-earliest-grant latency fixed and at most three slots | three slots (granted by M(s + 2), launched at b(s + 3)) for every isolated request, at 8/1/10, 24/4/16, 64/4/12, the four range sets and four sets with fibers of fractional slots | `make test` (`latency_fixed_three_slots_*`, `fibers_skew_cancelled_*`) | 6b4de81 |
| No word that carries cells held shorter than its slot, across CFG_LEAD rises | no such word in any top-level test, 19 tests of rises beside CFG_DELAY changes, slews and the slot number wrap | `make test` (`lead_*` and the harness word check) | 6b4de81 |
| Uniform Bernoulli unicast at 95 % load, accepted at least 94 % of offered, 4,000 slots | 0.9986 at an offered load of 0.950, mean VOQ occupancy 23.8 cells per input in the first half and 26.7 in the second | `make test` (`throughput_uniform_95_load_short`) | 6b4de81 |
| The same over 20,000 slots | 0.9997 (seed 7) and 0.9996 (seed 101), mean VOQ occupancy 25.1 and 24.5 cells per input in the first halves and 25.3 and 25.1 in the second, so bounded | `make -C dv test-long` (`throughput_uniform_95_load`, `throughput_uniform_95_load_seed_101`) | 07928e3, ebb07e4, 9d742f4 |
| Unicast match size against the maximum (SciPy) at 80 % load | 86.7 % of the maximum bipartite matching over 2,243 matchings | `make test` (`unicast_bernoulli_64_4_12`) | 6b4de81 |
| The same at 90 % load and S = 10 | 90.7 % over 20,291 matchings | `make -C dv test-long` (`unicast_bernoulli_90_64_4_10`) | 9d742f4 |
| HOL bound M + f·N/a − 1, multicast only, j = 64 | no cell past the bound of 67 matchings at WEIGHT_A 15 and WEIGHT_F 1, longest HOL wait 14 matchings | `make test` (`mc_hol_bound_64_ports`) | 6b4de81 |
| The same over 20,000 slots | no cell past the bound, longest HOL wait 19 matchings | `make -C dv test-long` (`mc_hol_bound_64_ports_long`) | 07928e3, ebb07e4, 9d742f4 |
| Highest multicast load at which pure WBA keeps the mean cell delay under ten slots | 0.748 (output load), 9.76 slots over eight seeds, at the reset values WEIGHT_A 15 and WEIGHT_F 1 | `make -C dv study` | ef74056 (figure) |
| j = 8 within 15 % of pure WBA at that load, in the model | 11.60 slots, 1.19 times pure WBA, and no pair of the a, f grid below 1.19, so missed | `make -C dv study`, `make -C dv study-grid` | ef74056 (figure) |
| The same on the RTL against the model's pure WBA on the same arrivals, 3,000 slots | 1.208 (seed 39, RTL 11.31 slots, model 9.36 slots), missed | `make test` (`mc_target_cell_delay_j8`) | 6b4de81 (fails as listed) |
| The same over 20,000 slots | 1.166 (seed 105, RTL 11.07 slots, model 9.50 slots), missed | `make -C dv test-long` (`mc_target_cell_delay_j8_long`) | ebb07e4, 9d742f4, 105d954 (fails as listed) |
| Every run of `dv/tests/cases/long.list` and the 64-port unit testbenches on the release RTL | 17 passed and 0 failed, `mc_target_cell_delay_j8_long` failing as listed | `make -C dv test-long` | 105d954 |
| Line and branch coverage, top-level tests at 8/1/10 and 24/4/16, after the written exclusions of `dv/coverage_waivers.txt` | 100.0 % of lines (459 of 459), 100.0 % of branches (466 of 466), 34 of 34 cover points | `make coverage` | fbc8faa |
| Formal proofs by k-induction with a cover task each: VOQ bank (4/2/10, depth 13), lane buffer (8/2/10, depth 24), grant launch with late starts (8/1/10, depth 16), lx_merge with data-slot ownership (8/4/10, depth 24), effective-iteration rule of lx_mcsel (4/1/10, depth 14) | 10 tasks passed | `make formal` | fbc8faa |
| Effective-iteration rule of lx_mcsel at 8/1/10, depth 14 | passed in 669 s (one core, with simulation and synthesis on the other seven) | `make formal-long` | 105d954 |
| 30 one-line RTL mutants of `dv/mutants.tsv`, applied to copies | 26 killed and 4 proved equivalent (m25, m28 and m36 by eqy, m06 by a SymbiYosys miter), none waived, none surviving. m02, m12, m16, m19, m21, m22 and m27 left the table with their lines, and m31 to m37 were drawn in their place | `make mutants` | fbc8faa |
| Link protocol model with the quiet slots | 10,635,338 states, no error, about four minutes | `make model` | df75dfe (figure) |
| CI within half an hour | every target passed in 560 s on eight cores (clean clone, empty HOME), with one niced simulation build beside it | `.ci/run` | 56e1f7c |
| CI on two cores, within the limit of 120 minutes | every target passed in 2,319 s (`taskset -c 0,1`, clean clone, empty HOME) | `.ci/run` | d55752a |
| Gate netlist of the whole top at 16/4/12 | 2 passed and 0 failed (reset from X in Icarus, and the fanout-four mixed test) | `make synth SYNTH_PORTS=16`, `make netlist-sim SYNTH_PORTS=16` | 105d954 |
| Whole top at 16/4/12, 585.9375 MHz, slow corner, before placement, 256 ps setup allowance | no failing endpoint, worst +312.4 ps (lx_slot to lx_xcfg), cell delays only | `make synth SYNTH_PORTS=16` | 105d954 |
| Whole top at 64/4/12, 585.9375 MHz, slow corner, before placement, 256 ps setup allowance | no failing endpoint, worst +10.8 ps (input-mask copy of lx_cred into the unicast grants of lx_ucm), 2,081,414 cells, units buffered by `repair_design` and linked under lx_top, cell delays only | `make synth-units` | 8560210 |
| Ten-cycle path at 64/4/10, 488.28 MHz, slow corner, before placement, no allowance | no failing endpoint, worst +160.3 ps (lx_mcib through lx_mcsel into lx_merge), 791,591 cells, the other eight units black boxes | `make synth-units-ten SYNTH_PORTS=64` | 600971a |
| Layout at 16/4/12, unit by unit, on the release RTL, every port timed from the clock at a register of the unit | every net routed, no DRC or antenna violation and no negative setup or hold slack at either corner for lx_ctx, lx_crx and lx_mcib whole (lx_ctx for the first time), lx_mcsel, lx_cred, lx_csr, lx_merge, lx_xcfg, lx_voq_bank, lx_slot and lx_voq_hist (on da150bd). lx_ucm misses setup at WC by 36.1 ps after two attempts | `make pnr` | fbc8faa, 105d954 (same design and SDC) |
| Layout speed on four cores, two runs side by side | lx_ctx 39,024 cells in 47.2 minutes (49,600 an hour), lx_crx 42,090 in 45.5 minutes (55,500 an hour), lx_mcib 42,571 in 53.7 minutes (47,600 an hour), lx_ucm 16,604 in 28.5 minutes (35,000 an hour) | `make pnr` | fbc8faa |

The long runs, the eight-port proof and the gate netlist checks are described in sections 2, 5
and 6 of the test plan, and every synthesis and layout run in sections 3 to 7 of the
implementation document.

## 4 Known issues

This is not release 1.0. Every feature of the requirements is built and tested at the top level
and the linked top at 64/4/12 meets 585.9375 MHz with the allowance, but not every unit of the
release RTL is laid out clean at 16/4/12 with the final port budgets. lx_ucm misses setup at WC
by 36.1 ps (item below), and every other unit is clean. On the design of commit 105d954 `make -C
dv test-long`, `make formal-long` and `make netlist-sim` at 16/4/12 pass. The
first three items are failing tests that `dv/tests/cases/known_issues.list` also names, so
`make test` and `make -C dv test-long` report them apart and do not fail on them.

- `mc_target_cell_delay_j8` fails because the multicast target is missed (1.21 times pure WBA
  against 1.15, and 1.19 to 1.41 over the model's a / f grid, specification section 9.4).
- `mc_target_cell_delay_j8_long` fails for the same reason (1.17 over 20,000 slots).
- `mc_target_hol_latency_j8` fails because the mean HOL time alone (first HOL matching to retire)
  never reaches ten slots at any load, so that reading of the target names no load.
- Timing at 64 ports is met only before placement, with cell delays, an ideal clock and reset and
  the setup allowance of 256 ps for wires and skew. The worst path, from lx_cred into the unicast
  grants of lx_ucm, keeps only +10.8 ps of it. No unit is placed at 64 ports.
- The ten-cycle build is timed at 64 ports only on the path of the pick and the merge (design
  review rows R12 to R14), because the other eight units are black boxes in that link.
- The block is about 2.08 million cells at 64 ports, against the estimate of about 700,000 in
  row R8 of the design review, because its largest structures were not reduced. The timing fixes
  for the allowance added about 127,000 cells, most of them in lx_ucm and lx_mcib.
- lx_ucm misses setup at WC after two attempts, by 36.1 ps on four endpoints with the final port
  budgets (9.7 ps with a latency that understated its tree at WC). Every failing path starts at
  the input mask from lx_cred, which the SDC gives only 70 % of the cycle, as it does every input.
- The line cards of the harness are given their own fiber delays, so the way a line card learns
  them is not modelled.
- Increments sent in the quiet slots after a reset are ignored, so they come back only through the
  refresh rotation (up to PORTS x CLASSES slots).
- The VOQ bank and CI lx_mcsel proofs run at four ports (test plan, sections 5.1 and 5.2). The
  eight-port lx_mcsel proof passes in `make formal-long` (669 s on commit 105d954), outside CI.
  lx_voq_hist and the CRC check are left to the lx_voq and
  lx_crx testbenches and the top-level tests.
- Mutant rows m03, m08, m10 and m33 are found by line number alone, because their text repeats in
  their files, so an edit above them makes `make mutants` fail on the row.
- Mutant m06 is proved by a SymbiYosys miter instead of eqy or mcy, because eqy had proved 61 of
  68 partitions after 7 minutes (test plan, section 5.3). The eqy proof of m36 assumes, unchecked,
  that lx_ctx reads lx_slot's distance output no earlier than the first running slot loads it.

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
`build/`, so they can run side by side. Build products go to `build/`.

Outside CI run the 20,000-slot runs, the 64/4/10 runs and the 64-port unit testbench builds
(`make -C dv test-long`), the eight-port lx_mcsel proof (`make formal-long`), the WBA grid
(`make -C dv study-grid`), the link protocol model (`make model`, which needs the Debian package
rumur), synthesis (`make synth` flat, `make synth-units` unit by unit and linked, and
`make synth-units-ten` for lx_mcib, lx_mcsel and lx_merge at ten-cycle slots), layout
(`make pnr`) and the gate netlist checks (`make netlist-sim`, on the netlist of `make synth`).

The whole top is over 40,000 cells, so layout runs at 16 ports, unit by unit, from one config
(`syn/config.mk`) and one SDC (`syn/constraints.sdc`), with lx_voq laid out by its bank and its
input history (its own level of 57 cells is left out). Every port delay is timed from the clock as
it arrives at one register of the unit, so that the ports see the unit's own clock tree. The
Landler-XBS Crossbar Scheduler Implementation gives the detail.
