# Landler-XBS crossbar scheduler

Landler-XBS is the central scheduler of a cell-switched optical crossbar. Every slot it reads one
request message from each of PORTS control links, keeps the request state of every virtual output
queue, every egress credit and every multicast head-of-line cell, computes one unicast-and-multicast
matching, and sends one grant message on every grant link and one configuration word to the
crossbar. The default build has 64 ports, four classes and a slot of twelve cycles at
585.9375 MHz (20.48 ns).

The specification is `doc/interface.rst`. The design review and its coverage are in
`doc/design_review.rst`.

## Block diagram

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

## Features

Every feature below is built in RTL and exercised by the tests named in `doc/design_review.rst`,
`doc/test_plan.rst` and `dv/tests/cases/top.list`.

- Any PORTS from 8 to 64, CLASSES from 1 to 4 and SLOT_CYCLES from 10 to 16, set by defines.
  CI builds and tests 8/1/10, 11/3/15, 13/2/11, 16/4/14, 24/4/16, 37/3/13 and 64/4/12.
- Control receive with deframing, CRC-16, sequence-gap counting, field checks, a two-message lane
  buffer with a fixed cut-off, lane phase reports, and the restart handshake after reset behind a
  programmable number of quiet slots, so that a stale acknowledgement of a previous run never
  restarts a port.
- VOQ counters (12 bits, 64 x 64 x 4 at the default build) in 1R1W RAM banks of two inputs, one
  read-modify-write per touched entry and slot, the absolute refresh with a 16-matching grant
  history, and clamps.
- Egress credits from tagged free-count reports with a 16-data-slot history, and port enables.
- Multicast input blocks with four-cell announce queues, residue, fanout, saturating age and the
  weight a·age + f·(PORTS − fanout), with a·age formed as a product.
- The WRRM selector: pairwise rank with a rotating tie-break, a weighted stage in which only
  effective inputs use up one of the j iterations (j from 0 to 64, changeable at run time), the
  OPI and round-robin completion.
- Prioritized request-grant-accept unicast matching with per-class pointers, floor((S − 3)/2)
  iterations, merged with multicast by a programmable slot ratio.
- Configuration words with idle-input selects, parity and a programmable lead, and grant messages
  with CRC, per-port launch offsets, the exact cycles to the data slot and the active offset.
- Slot timebase with sync capture, a one-cycle-per-slot slew in the shorter direction with slot
  lengths fixed eight slots ahead, and sync-loss detection.
- APB4 registers that take effect together at a slot boundary, registered read data with one wait
  state, writes held while a commit is pending, twelve event counters and an interrupt. Every
  output of the block comes from a flop.

## Measured results

Each figure names the make target that measured it. Runs on the default build are at 64 ports,
four classes and twelve-cycle slots.

| Target | Figure | Run |
|---|---|---|
| Grant messages and configuration words equal to the reference model on every cycle | every top-level test of `top.list` that is not a listed known issue, at all seven sets | `make test` |
| Request-to-earliest-grant latency, at most three slots and fixed | three slots (granted by M(s + 2), launched at b(s + 3)) for every isolated request, at 8/1/10, 24/4/16, 64/4/12 and the four range sets | `make test` (`latency_fixed_three_slots_*`) |
| Uniform Bernoulli unicast at 95% load, accepted over offered at least 94% | accepted over offered 0.9986 over 4,000 slots at an offered load of 0.950, mean VOQ occupancy 23.8 cells per input in the first half and 26.7 in the second; the 20,000-slot run gave 0.9997 with mean VOQ occupancy 25.1 cells per input in its first half and 25.3 in its second (bounded), on an earlier revision of the RTL, before the VOQ bank and merge changes, and was not rerun since | `make test` (`throughput_uniform_95_load_short`), `make -C dv test-long` (`throughput_uniform_95_load`) |
| Unicast match size against the maximum (SciPy) at 80% load | 86.7% of the maximum bipartite matching over 2,244 matchings | `make test` (`unicast_bernoulli_64_4_12`, matching report) |
| HOL bound M + f·N/a − 1 with multicast only, j = 64 | no cell past the bound of 67 matchings at WEIGHT_A 15, WEIGHT_F 1; longest HOL wait 13 matchings | `make test` (`mc_hol_bound_64_ports`) |
| Multicast: highest load at which pure WBA keeps the mean cell delay under ten slots | 0.748 (output load), 9.76 slots over eight seeds, at the reset values WEIGHT_A 15 and WEIGHT_F 1 | `make -C dv study` (grid: `make -C dv study-grid`) |
| Multicast: j = 8 within 15% of pure WBA at that load | missed (known issue): the study gives 11.60 slots, 1.19 times pure WBA, and no pair of the a, f grid goes below 1.19; on the RTL at 64/4/12 against the model's pure WBA on the same arrivals, 1.25 over 3,000 slots (seed 39) and 1.19 over 20,000 slots (seed 105) | `make -C dv study`, `make test` (`mc_target_cell_delay_j8`), `make -C dv test-long` (`mc_target_cell_delay_j8_long`) |
| Line and branch coverage of the RTL, top-level tests at 8/1/10 and 24/4/16, after the written exclusions of `dv/coverage_waivers.txt` | 99.8% of lines, 99.2% of branches, 31 of 31 cover points hit | `make coverage` |
| Formal proofs at small sizes | k-induction proofs of the VOQ bank's read-modify-writes (4/2/10, depth 13), the lane buffer (8/2/10, depth 24), the grant launch (8/1/10, depth 12) and lx_merge (8/4/10, depth 24), each with a cover task; the effective-iteration rule of lx_mcsel (8/1/10, depth 14) in 1,556 s of CPU, outside CI (known issue) | `make formal`, `make formal-long` |
| 30 one-line RTL mutants of `dv/mutants.tsv` (deliberate test bugs, applied to copies) | 26 killed by their tests, 4 proved equivalent by a SymbiYosys miter (m06, m16, m25, m28), none waived, none surviving | `make mutants` |
| Link protocol model with the quiet slots | 10,635,338 states, no error, in about four minutes | `make model` (outside CI) |
| Gate netlist of the whole top at 16/4/12 (commit 3dd8591) | from X in Icarus, every output known from the second clock edge through reset, the VOQ clear and eight slots after it; one top-level test with unicast and multicast traffic (the fanout-four mixed test, run at 16/4/12) equal to the model on every cycle | `make netlist-sim SYNTH_PORTS=16` (outside CI) |
| Layout at 16/4/12, unit by unit | lx_slot, lx_csr and lx_merge: every net routed, no DRC or antenna violation, setup slack +182, +511 and +212 ps at the slow corner, hold slack at least +6.7 ps at either corner; the other eight units not laid out (known issue) | `make pnr` (outside CI) |

Synthesis and timing come from `make synth` on ASAP7 with the project's `syn/config.mk` and
`syn/constraints.sdc`, at the slow corner (WC) and 585.9375 MHz. `syn/synth_timing.tcl` times the
netlist before placement: cell delays only, with the gates sized for slew and capacitance
(`repair_design`) but no buffers added, so a net with hundreds of loads is slower than it will be
once placed. Rows marked "unsized" were timed before that sizing step was added to the script.

The whole top at 16/4/12 (`make synth SYNTH_PORTS=16`, commit 3dd8591) is 202,660 cells, 28,805
flops and 8 register-file tiles (30,243 um2), and meets timing before placement with no failing
endpoint. Its worst path, +388 ps, runs from a multicast request flop of lx_mcib through the
round-robin pick of lx_mcsel into the final matching of lx_merge. Its units are listed in the
table below, with the worst register path that ends in each.

| Unit at 16/4/12, in the whole top | Cells | Flops | Macros | Worst slack (ps) | Worst path |
|---|---|---|---|---|---|
| lx_voq (8 banks, 16 histories) | 41,028 | 7,048 | 8 | 580 | slot cycle to write delta |
| lx_crx (16 lanes) | 33,654 | 7,360 | 0 | 835 | configuration to lane entry |
| lx_ctx (16 ports) | 32,338 | 5,472 | 0 | 785 | running to message entry |
| lx_mcib (16 inputs) | 26,368 | 2,416 | 0 | 494 | HOL residue to request row |
| lx_mcsel | 21,992 | 1,006 | 0 | 576 | running to minimum tree |
| lx_ucm | 13,511 | 720 | 0 | 725 | input mask to grant source |
| lx_cred | 10,689 | 1,344 | 0 | 743 | matching to output mask |
| lx_merge | 6,084 | 602 | 0 | 388 | multicast request through the pick to the final matching |
| lx_xcfg | 6,077 | 953 | 0 | 661 | data slot to parity |
| lx_csr | 6,068 | 1,014 | 0 | 773 | event counter carry |
| lx_top glue, reset synchronizer | 2,766 | 660 | 0 | | |
| lx_slot | 1,875 | 210 | 0 | 971 | delay line to data-slot cycles |

Reset recovery (+1,637 ps) and removal (+38 ps) are timed from the reset synchronizer with an
ideal reset net. Only `rst_n` into the synchronizer is a false path. The VOQ banks map to one
128 x 64 register-file tile each (arrays over 1,024 bits), which took the 16-port block from
281,084 cells to about 200,000. The largest contributors at 16 ports are lx_voq, the lane
buffers of lx_crx and the grant message buffers of lx_ctx, together half of the block. The plan
expected about 100,000 cells at 16 ports.

At 64/4/12 the whole top was not synthesized. Each unit, or for the four units built from one
repeated sub-module that sub-module, was synthesized alone from the same config and SDC; the table
below gives them. A unit alone carries 30% input and output budgets at its ports, so a port path
is pessimistic where its driver is a flop of another unit, and a path that crosses units is not
timed whole.

| Unit, run alone at 64/4/12 | Cells | Flops | Macros | Worst slack (ps) | Worst path |
|---|---|---|---|---|---|
| lx_mcsel | 367,538 | 7,078 | 0 | −241 | multicast request port through the round-robin pick to the grant port, through both budgets (4,096 endpoints); register paths 205 |
| lx_ucm | 185,882 | 4,160 | 0 | 0.5 | input mask to grant valid, through the input budget; register paths 375 |
| lx_merge (unsized) | 71,167 | 5,466 | 0 | 115 | input mask to final matching, through the input budget; register paths 533 |
| lx_cred (unsized) | 40,844 | 5,328 | 0 | 392 | final matching to output mask |
| lx_xcfg (unsized) | 34,895 | 4,617 | 0 | 101 | data slot to configuration parity |
| lx_csr (unsized) | 12,909 | 2,282 | 0 | 501 | event counter carry |
| lx_voq_bank, one of 32 (unsized) | 8,159 | 1,711 | 1 | 411 | timebase to write delta; register paths 766 |
| lx_slot (unsized) | 5,275 | 498 | 0 | 217 | configuration to launch offset |
| lx_ctx_port, one of 64 (unsized) | 4,165 | 738 | 0 | 689 | data-slot base to grant word |
| lx_mcib_input, one of 64 | 3,251 | 391 | 0 | 33 | served outputs to status, through both budgets; register paths 155 |
| lx_crx_lane, one of 64 (unsized) | 2,634 | 673 | 0 | 727 | slot end to lane entry |
| lx_voq_hist, one of 64 (unsized) | 1,060 | 204 | 0 | 353 | input to refresh accept |

By these runs the block is about 1.69 million cells at 64 ports, against the plan's 700,000:
lx_mcsel 368,000 (the 64 four-way minimum trees take 225,000 and the pairwise rank 121,000), lx_voq
329,000, lx_ctx 267,000, lx_mcib 208,000, lx_ucm 186,000 (the request masks and grant decodes of
the 64 x 64 matrix), lx_crx 169,000 and the rest about 165,000. The lx_mcib weight, once a sum of
64 addends, is now f times a popcount, which with the age products formed side by side took
each input from 4,370 to 3,251 cells.

## Known issues

This is not release 1.0. The release is held back by the missed multicast target, timing at 64
ports (the c8 path from lx_mcib through lx_mcsel into lx_merge) and the layout of eight of the
eleven units at 16 ports, each listed below.

- The multicast target is missed. With only effective inputs counted in the weighted stage, the
  study puts the mean cell delay at j = 8 at 1.19 times pure WBA's 9.76 slots (load 0.748,
  WEIGHT_A 15, WEIGHT_F 1), and the grid over the ratio a / f gives 1.19 to 1.41, lowest once
  a / f reaches four (specification, section 9.4). Refinements tried in a throwaway simulator
  within the algorithm (round-robin completion from rp instead of the OPI, per-output pointers)
  gave 1.17 to 1.40. On the RTL at 64 ports the ratio against the model's pure WBA on the same
  arrivals is 1.25 over 3,000 slots and 1.19 over 20,000 slots. A single seed at 3,000 slots
  varies the ratio from 1.15 to 1.25 across seeds. `mc_target_cell_delay_j8` and its long version
  stay in the lists as known issues. `mc_target_hol_latency_j8` stays too: with HOL time alone
  (first HOL matching to retire) the mean never reaches ten slots at any load, so that reading of
  the target names no load.
- The lx_mcsel k-induction proof is not in CI. It passes (8/1/10, depth 14), but it took 2,188 s
  in its last run, so it runs in `make formal-long`. Its properties run as
  assertions of lx_mcsel_chk in the lx_mcsel testbench and every top-level test.
- Timing at 64 ports is not closed, after two attempts. lx_mcsel alone at 64/4/12 meets on its
  register paths (+205 ps) since the OPI lookup reads its own copy of the ranks (it was -133 ps),
  and misses by 241 ps on the path from its multicast request port through the round-robin pick
  to its grant port, which carries both 30% budgets.
  The c8 path from a multicast request flop of lx_mcib through the round-robin pick of lx_mcsel
  and the merge into the final-matching register of lx_merge is not timed whole at 64 ports. Its
  halves, each timed alone after sizing, take about 930 ps (lx_mcsel, request port to grant port)
  and 1,020 ps (lx_merge, grant port to its flop, setup included), so with a flop's 100 ps the
  whole path is estimated at about 2.05 ns against the 1.71 ns cycle, about 340 ps short. At 16
  ports the same path has +388 ps. The decision loop leaves no spare cycle at SLOT_CYCLES = 10,
  so the fix is a restructured pick and merge, which is not done. The whole top at 64 ports was
  not synthesized, so the other paths between units are not timed at that size.
- The block is about 1.69 million cells at 64 ports by its units, against the plan's 700,000,
  and 202,660 cells at 16 ports against about 100,000 (see the synthesis tables). The largest
  structures (the minimum trees and pairwise rank of lx_mcsel, the request flags of lx_voq, the
  grant message buffers of lx_ctx and the 64 x 64 masks of lx_ucm) were not reduced.
- Layout (`make pnr`) at 16/4/12 reached the end for lx_slot, lx_csr and lx_merge only. lx_mcsel
  was stopped in global placement, and lx_cred, lx_xcfg, lx_ucm, lx_mcib, lx_voq, lx_crx and
  lx_ctx were not started: at one hour per 8,000 cells on the build machine they did not fit.
  The hold figures at the fast corner may be optimistic on XOR, XNOR and half-adder cells,
  whose fast-corner timing arcs in the PDK's library do not match the slow corner's (OpenSTA
  warns STA-1111).
- The interrupt timing is specified only as "within a few cycles" of an event, so the harness
  checks `irq_o` within S + 4 cycles either way. The RTL was within three.
- Increments that a line card sends during the quiet slots after a reset are ignored and come
  back only through the refresh rotation, which takes up to PORTS x CLASSES slots.
- The VOQ bank proof runs at four ports, below the shipped range. lx_voq_hist and the CRC check
  are outside the proofs and are covered by simulation.
- `.ci/run` passed all six targets in 1,218 s (20 minutes, commit 83e2644) on eight cores in a
  clean clone with an empty HOME (test 1,217 s, coverage 1,032 s, lint 979 s, mutants 902 s, elab
  452 s, formal 114 s, side by side).
  Restricted to two cores (taskset), it passed in 4,333 s (72 minutes) on the previous landing
  (commit 9b4259f), within the 120-minute limit. Its longest steps there were coverage
  (4,333 s), lint (4,224 s), mutants (4,001 s) and test (3,855 s), side by side.
- The 64-port builds of the unit testbenches and the 64/4/10 runs are outside CI, in
  `make -C dv test-long`. Of these, the 64-port lx_voq testbench and the re-sync run of design
  review row R9 at 64/4/10 were run and pass; the rest of the long list was not rerun for this
  release.
- Two runs of `make test-one` and `make test` on the same BUILD_ROOT share the unit build folders
  and can disturb each other.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | SystemVerilog sources, `lx.f` (design) and `lx_chk.f` (bound checkers) |
| `rtl/chk/` | assertion checker modules, bound into the units in simulation |
| `dv/model/` | C++ transaction-level reference model, its self-test and the WBA study |
| `dv/tb/` | C++ Verilator harness: line cards, link models, timing card, scoreboards |
| `dv/unit/` | unit testbenches of lx_crx, lx_voq, lx_ucm and lx_mcsel |
| `dv/gate/` | gate netlist checks: reset from X in Icarus, flattening for the harness |
| `dv/tests/cases/` | top-level test lists and known issues |
| `dv/mutants.tsv` | mutant table |
| `doc/` | specification and design review |
| `sw/lx_regs.h` | register header |
| `syn/` | ASAP7 flow configuration and constraints |
| `model/` | Murphi model of the link protocol (`make model`, outside CI) |
| `formal/` | SymbiYosys proofs (`make formal`, `make formal-long`); `formal/mutants/` holds the mutant equivalence miters |

## Running

The test command is `make lint elab test coverage formal mutants`. `.ci/run` installs ccache
(Debian) and numpy and SciPy (PyPI), fails when a tool is missing, prints the tool versions and
runs the six targets side by side, each as its own make with its log in `build/logs/`. It closes
with one line per target and the count of targets passed and failed, and it fails when any
target fails. Outside CI: the 20,000-slot runs, the 64/4/10 runs and the 64-port unit
testbench builds (`make -C dv test-long`), the lx_mcsel prove task (`make formal-long`), the WBA
grid (`make -C dv study-grid`), the link protocol model (`make model`, which needs the Debian
package rumur), synthesis (`make synth`), layout (`make pnr`) and the gate netlist checks
(`make netlist-sim`, on the netlist that `make synth` leaves).
Build products go to `build/`.
