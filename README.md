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
  OPI and round-robin completion. In slots of eleven cycles or more the multicast grant is
  registered after the pick, so every path of the decision loop takes one cycle. A build with
  ten-cycle slots shares the pick and the merge in one cycle and is clocked at 488.28 MHz, so
  that its slot also lasts 20.48 ns.
- Prioritized request-grant-accept unicast matching with per-class pointers, floor((S − 3)/2)
  iterations, merged with multicast by a programmable slot ratio.
- Configuration words with idle-input selects, parity and a programmable lead, and grant messages
  with CRC, per-port launch offsets, the exact cycles to the data slot and the active offset.
- Slot timebase with sync capture, a one-cycle-per-slot slew in the shorter direction with slot
  lengths fixed eight slots ahead, and sync-loss detection.
- APB4 registers that take effect together at a slot boundary, registered read data with one wait
  state, writes held while a commit is pending, twelve event counters and an interrupt whose
  cycle the specification gives for every event. Every output of the block comes from a flop.
- Every unit decodes its stage strobes one cycle ahead into flops of its own and loads the
  configuration fields it uses into registers of its own, with one copy per eight ports where a
  strobe or field reaches thousands of flops, so no enable or configuration net is broadcast from
  lx_slot or lx_csr.

## Measured results

Each figure names the make target that measured it. Runs on the default build are at 64 ports,
four classes and twelve-cycle slots.

| Target | Figure | Run |
|---|---|---|
| Grant messages, configuration words and `irq_o` equal to the reference model on every cycle | every top-level test of `top.list` that is not a listed known issue, at all seven sets | `make test` |
| Request-to-earliest-grant latency, at most three slots and fixed | three slots (granted by M(s + 2), launched at b(s + 3)) for every isolated request, at 8/1/10, 24/4/16, 64/4/12 and the four range sets | `make test` (`latency_fixed_three_slots_*`) |
| Uniform Bernoulli unicast at 95% load, accepted over offered at least 94% | accepted over offered 0.9986 over 4,000 slots at an offered load of 0.950, mean VOQ occupancy 23.8 cells per input in the first half and 26.7 in the second; the 20,000-slot runs gave 0.9997 (seed 7) and 0.9996 (seed 101), with mean VOQ occupancy 25.1 and 24.5 cells per input in their first halves and 25.3 and 25.1 in their second (bounded) | `make test` (`throughput_uniform_95_load_short`), `make -C dv test-long` (`throughput_uniform_95_load`) |
| Unicast match size against the maximum (SciPy) at 80% load | 86.7% of the maximum bipartite matching over 2,243 matchings; at 90% load and S = 10, 90.7% over 20,270 matchings | `make test` (`unicast_bernoulli_64_4_12`, matching report), `make -C dv test-long` (`unicast_bernoulli_90_64_4_10`) |
| HOL bound M + f·N/a − 1 with multicast only, j = 64 | no cell past the bound of 67 matchings at WEIGHT_A 15, WEIGHT_F 1; longest HOL wait 14 matchings, and 19 over 20,000 slots | `make test` (`mc_hol_bound_64_ports`), `make -C dv test-long` (`mc_hol_bound_64_ports_long`) |
| Multicast: highest load at which pure WBA keeps the mean cell delay under ten slots | 0.748 (output load), 9.76 slots over eight seeds, at the reset values WEIGHT_A 15 and WEIGHT_F 1 | `make -C dv study` (grid: `make -C dv study-grid`) |
| Multicast: j = 8 within 15% of pure WBA at that load | missed (known issue): the study gives 11.60 slots, 1.19 times pure WBA, and no pair of the a, f grid goes below 1.19; on the RTL at 64/4/12 against the model's pure WBA on the same arrivals, 1.21 over 3,000 slots (seed 39) and 1.17 over 20,000 slots (seed 105) | `make -C dv study`, `make test` (`mc_target_cell_delay_j8`), `make -C dv test-long` (`mc_target_cell_delay_j8_long`) |
| Line and branch coverage of the RTL, top-level tests at 8/1/10 and 24/4/16, after the written exclusions of `dv/coverage_waivers.txt` | 99.8% of lines, 99.3% of branches, 31 of 31 cover points hit (commit 8c8c10f) | `make coverage` |
| Formal proofs at small sizes | k-induction proofs of the VOQ bank's read-modify-writes (4/2/10, depth 13), the lane buffer (8/2/10, depth 24), the grant launch (8/1/10, depth 12), lx_merge (8/4/10, depth 24) and the effective-iteration rule of lx_mcsel at four ports (4/1/10, depth 14, 223 s on two shared cores), each with a cover task (lx_mcsel's at 8/1/10), 10 passed; the lx_mcsel rule at eight ports (8/1/10, depth 14) passed in 1,547 s on the RTL before the stage strobes and was not run again | `make formal`, `make formal-long` |
| 30 one-line RTL mutants of `dv/mutants.tsv` (deliberate test bugs, applied to copies) | 25 killed by their tests, 5 proved equivalent by a SymbiYosys miter (m06, m16, m25, m28, m36), none waived, none surviving (m02, m12, m22 and m27 left the table when their lines were removed or rewritten, and m33 to m36 were drawn in their place) | `make mutants` |
| Link protocol model with the quiet slots | 10,635,338 states, no error, in about four minutes | `make model` (outside CI) |
| Gate netlist of the whole top at 16/4/12 (RTL of commit 0d1e7d7, with the stage strobes and copies) | from X in Icarus, every output known from the second clock edge through reset, the VOQ clear and eight slots after it; one top-level test with unicast and multicast traffic (the fanout-four mixed test, run at 16/4/12) equal to the model on every cycle (2 passed, 0 failed) | `make netlist-sim SYNTH_PORTS=16` (outside CI) |
| Whole top at 64/4/12 at 585.9375 MHz, slow corner, before placement | units buffered by `repair_design` and linked under lx_top: no failing endpoint, worst +54.6 ps (lx_mcib), 1,954,596 cells; cell delays only (known issue) | `make synth-units` (outside CI) |
| Layout at 16/4/12, unit by unit | lx_voq_hist and lx_slot on the current RTL, and lx_csr, lx_merge and lx_cred on earlier RTL: every net routed, no DRC or antenna violation, no negative setup or hold slack at either corner (table below); the other seven layout units not finished (known issue) | `make pnr` (outside CI) |

Synthesis and timing use ASAP7 with the project's `syn/config.mk` and `syn/constraints.sdc`, at
the slow corner (WC) and 585.9375 MHz, or 488.28 MHz in a build with ten-cycle slots.
`syn/synth_timing.tcl` and `syn/link_timing.tcl` time the netlist before placement, with cell
delays only. Each netlist is first given port buffers and is then buffered and sized by the
pre-placement pass of `repair_design` for the SDC's limit of 32 loads per net, pin capacitance and
slew. The units are not placed first, because a floorplan and global placement of lx_mcib alone
took 13 minutes at 16 ports and the OpenSTA link reads netlists without parasitics. The reset
nets are left unbuffered and ideal, because their tree is built at placement.

### Whole top at 64/4/12, by units

`make synth-units` synthesizes every unit alone from the same config and SDC, buffers and sizes
it alone, synthesizes lx_top's own logic with the units as black boxes, links the netlists under
lx_top and times them as one in OpenSTA, so that every path between units sees its real drivers
and loads. A unit whose netlists carry the key of the same RTL, flow files and build is reused,
so a second run only links. The run below was made by the target itself (`make -j4`) from a
clean build folder, on the RTL of commit cfbabd9 with the flow scripts of commit f000d04.
lx_merge was made by the same target's `size-unit-lx_merge` in a second folder beside it and
taken in by its key. Later commits change the spelling of CFG_RESET in lx_pkg and keep four
single configuration copies, which changes no logic of a unit synthesized alone. The figures
below are those of `syn/units_report.py`.

The whole top at 64/4/12 links with no failing endpoint at the slow corner. The ten worst paths
lie inside lx_mcib (HOL cell to request row, +54.6 ps to +139.3 ps) and lx_mcsel (effective rank
to threshold, +128.7 ps). Reset recovery is +1,624.3 ps and removal +47.8 ps from the reset
synchronizer with an ideal reset net, which is the only net left over the limit of 32 loads
(143,477 loads). Only `rst_n` into the synchronizer is a false path. The run took 2 hours 16
minutes of wall time with four units at a time on a shared machine, the link about 8 minutes and
7.8 GB in OpenSTA. The units are listed in the table below, with the worst endpoint in each unit
from any start.

| Unit at 64/4/12 | Cells | Port buffers | `repair_design` buffers | Flops | Macros | Worst slack alone (ps) | Worst slack linked (ps) | Worst path linked |
|---|---|---|---|---|---|---|---|---|
| lx_mcsel | 412,289 | 8,653 | 34,989 | 11,659 | 0 | +128.7 | +128.7 | effective rank to threshold |
| lx_voq | 377,402 | 20,687 | 21,873 | 68,051 | 32 | +641.0 | +641.0 | register-file read to two-or-more flag |
| lx_ctx | 298,855 | 12,506 | 20,227 | 47,599 | 0 | +908.2 | +690.1 | lx_mcib status to message entry |
| lx_mcib | 251,206 | 18,959 | 12,639 | 30,768 | 0 | +54.6 | +54.6 | HOL cell to request row |
| lx_ucm | 223,540 | 17,986 | 12,690 | 4,172 | 0 | +150.2 | +150.2 | grant source to unicast match |
| lx_crx | 199,464 | 12,575 | 9,810 | 43,132 | 0 | +935.4 | +904.5 | lx_slot running through the commit of lx_csr to the QUIET_SLOTS copy |
| lx_merge | 85,617 | 10,232 | 6,412 | 5,481 | 0 | +483.8 | +422.7 | unicast match of lx_ucm to final matching |
| lx_cred | 45,288 | 1,615 | 2,725 | 5,475 | 0 | +664.8 | +607.8 | final matching to grant history |
| lx_xcfg | 38,160 | 601 | 2,985 | 4,625 | 0 | +519.3 | +359.8 | data slot of lx_slot to parity |
| lx_csr | 15,624 | 2,243 | 660 | 2,282 | 0 | +449.5 | +449.5 | event counter carry |
| lx_slot | 7,146 | 872 | 347 | 905 | 0 | +990.4 | +750.0 | running to configuration prelaunch |
| lx_top glue, reset synchronizer | 5 | | | 2 | 0 | | +1,567.9 | synchronizer |
| Whole top | 1,954,596 | 232,286 (both kinds) | | 224,151 | 32 | | none fails | |

"Alone" is register to register in the unit's own sizing run, without the port budgets.
Before the stage strobes and copies the same link failed on 140,965 endpoints (worst
−1,590.8 ps, one configuration bit of lx_csr with 450 loads into the age product of every lx_mcib
input), and met only when a removed estimate gave every net over 64 loads a fixed buffer-tree
delay.

The ten-cycle build was not linked at 64 ports. `make synth-units-ten` was started at 64/4/10 and
stopped after about 30 minutes, to leave the machine to the 64/4/12 run. At 16/4/10 the same
target links lx_mcib, lx_mcsel and lx_merge with the other eight units as black boxes and meets
2,048 ps with +673.8 ps, all ten worst paths on the c8 path from a request flop of lx_mcib
through the pick of lx_mcsel into the final matching of lx_merge. Before this release lx_mcsel and
lx_merge met alone at 64/4/10 (+44.8 ps and +553.9 ps, RTL before the stage strobes).

### Whole top at 16/4/12

The whole top at 16/4/12 (`make synth SYNTH_PORTS=16`, RTL of commit 0d1e7d7) is 205,692 cells
as synthesized and 221,768 after 1,211 port buffers and 14,865 buffers of `repair_design`, with
29,489 flops and 8 register-file tiles. No endpoint fails. The worst path, +499.9 ps, runs from
the running flop of lx_slot through the commit multiplexer of lx_csr back to lx_slot's
configuration prelaunch flop, and the next ones (+520.1 ps) from the HOL cell to the request row
of lx_mcib. Reset recovery is +1,637.4 ps and removal +38.0 ps, with the reset net ideal. The VOQ banks map
to one 128 x 64 register-file tile each (arrays over 1,024 bits).

### Layout at 16/4/12

`make pnr` takes each unit at 16/4/12 through the flow from the one config and SDC. lx_voq
(41,028 cells) is above 40,000, so it is laid out by its bank (lx_voq_bank, with its register-file
tile) and its input history (lx_voq_hist). The glue left out is lx_voq's own level, 57 cells
(6.9 um2) in a synthesis of lx_voq alone. Every run is checked by `scripts/pnr_check.py`, which
fails on a missing report, an unparsed line or any miss. Setup and hold are checked at the slow
(WC) and the fast (BC) corner at 585.9375 MHz, with separate minimum and maximum delays on every
port. The fast library times the XOR, XNOR and half-adder cells with arcs that the slow library
lacks (OpenSTA warning STA-1111), so at BC these cells keep a delay up to 26 ps longer than their
own and hold slack reads high. The check therefore asks for 30 ps of hold at BC, and the flow
repairs hold to 40 ps. The finished runs are listed in the table below.

| Unit at 16/4/12 | RTL commit | Cells, synthesis / final | Die (um2) | Setup WC / BC (ps) | Hold WC / BC (ps) | Run time | Peak memory |
|---|---|---|---|---|---|---|---|
| lx_voq_hist (one of 16) | 644c99f | 921 / 1,373 | 406 | +204.1 / +464.5 | +44.0 / +38.7 | 8 min | 0.9 GB |
| lx_slot | 644c99f | 1,875 / 2,703 | 611 | +125.7 / +424.8 | +46.3 / +39.3 | 22 min | 1.2 GB |
| lx_csr | 524aa41 | 6,132 / 9,155 | 1,923 | +673.9 / +923.8 | +48.0 / +38.2 | 70 min | 2.4 GB |
| lx_merge (with the grant register) | 524aa41 | 5,666 / 8,195 | 1,568 | +188.4 / +758.0 | +45.5 / +38.9 | 82 min | 5.2 GB |
| lx_cred | 644c99f | 10,540 / 14,228 | 3,008 | +262.4 / +784.6 | +59.0 / +38.1 | 54 min | 4.2 GB |
| lx_voq_hist (one of 16), current RTL | a4a5ce2 | 948 / 1,399 | 407 | +235.1 / +475.9 | +43.7 / +39.9 | 5 min | 1.7 GB |
| lx_slot, current RTL | a4a5ce2 | 2,002 / 3,301 | 711 | +335.0 / +796.1 | +40.3 / +37.8 | 7 min | 2.0 GB |

Every finished run has every net routed and no router DRC or antenna violation. The runs shared
the machine with 64-port synthesis and simulation at a load of 10 to 15 on eight cores, on one to
three threads each. Most of the time goes to detailed routing (lx_cred: 35 of 54 minutes, about
8 CPU-minutes per 1,000 cells), and pin access runs once in global and once in detailed routing.
Timing repair and route iteration limits are not the cause (26 s of repair at CTS, routing clean
after four of 64 passes). `syn/config.mk` now sets 55 % utilization, a placement density of 0.68,
placement that is not timing driven and no last-gasp repair. On lx_cred this took the flow from
about 10,200 to about 11,600 cells an hour, but it raised the placed wirelength by 25 % and made
lx_merge congested, so timing-driven placement at 40 to 45 % utilization may route faster and is
yet to be tried. `make pnr` now passes every core of the machine to one layout at a time
(PNR_CORES), and the SDC's limit of 32 loads per net applies in layout as well. The last two rows
are of the RTL with the stage strobes and configuration copies, run by `make pnr` with
`PNR_UNITS` naming them and four cores each, beside one other layout at the end of the 64-port
synthesis. Every other row is of earlier RTL.

## Known issues

This is not release 1.0. The release is held back by the missed multicast target, 64-port timing
that is met only before placement, the ten-cycle link at 64 ports that has not been run, and the
layout at 16 ports, finished on the current RTL for two of the twelve layout units, each listed
below.

- The multicast target is missed. The study puts the mean cell delay at j = 8 at 1.19 times pure
  WBA's 9.76 slots (load 0.748, WEIGHT_A 15, WEIGHT_F 1), and its grid over a / f gives 1.19 to
  1.41, lowest once a / f reaches four (specification, section 9.4). Refinements tried earlier in
  a throwaway simulator within the algorithm (round-robin completion from rp instead of the OPI,
  per-output pointers) gave 1.17 to 1.40. On the RTL at 64 ports the ratio against the model's
  pure WBA on the same arrivals is 1.21 over 3,000 slots and 1.17 over 20,000 slots. Both moved
  from 1.25 and 1.19 with this release's harness and model changes, which shift the stimulus of
  the same seeds, and a single seed at 3,000 slots varies the ratio from 1.15 to 1.25 across
  seeds. `mc_target_cell_delay_j8` and its long version stay in the lists as known issues.
  `mc_target_hol_latency_j8` stays too: with HOL time alone (first HOL matching to retire) the
  mean never reaches ten slots at any load, so that reading of the target names no load.
- Timing at 64/4/12 is met before placement only. The linked top with every unit buffered by
  `repair_design` has no failing endpoint, but its worst path in lx_mcib has +54.6 ps with cell
  delays only, no wire parasitics and an ideal clock and reset, and no unit has been placed at
  64 ports.
- The ten-cycle build has not been linked at 64 ports (design review rows R12 to R14). The 16/4/10
  link of lx_mcib, lx_mcsel and lx_merge meets 2,048 ps by +673.8 ps on the c8 path, and at
  64/4/10 lx_mcsel and lx_merge met alone on the RTL before the stage strobes (+44.8 ps and
  +553.9 ps).
- The block is about 1.7 million cells at 64 ports by its units, against the plan's 700,000, and
  about 222,000 cells at 16 ports against about 100,000. The largest structures (the minimum trees
  and pairwise rank of lx_mcsel, the request flags of lx_voq, the grant message buffers of lx_ctx
  and the 64 x 64 masks of lx_ucm) were not reduced.
- Only lx_voq_hist and lx_slot have been laid out on the RTL with the stage strobes and
  configuration copies, both clean. lx_csr, lx_merge and lx_cred are clean on earlier RTL only,
  lx_voq_bank was stopped with one router DRC violation, and lx_xcfg, lx_ucm, lx_mcsel, lx_mcib,
  lx_ctx and lx_crx have never finished a layout.
- No CI check counts the strobe and configuration copies after synthesis, so a lost `keep`
  attribute would show only as a merged driver in `make synth` or `make synth-units`.
- Increments that a line card sends during the quiet slots after a reset are ignored and come
  back only through the refresh rotation, which takes up to PORTS x CLASSES slots.
- The VOQ bank proof and the CI proof of lx_mcsel run at four ports, below the shipped range.
  The lx_mcsel cover task runs at eight ports only. The eight-port lx_mcsel proof of
  `make formal-long` has not been run on the RTL with the stage strobes. lx_voq_hist and the CRC
  check are outside the proofs and are covered by simulation.
- Mutants m03, m08 and m33 sit on lines whose text appears more than once in their files, so
  those rows are found by their line numbers alone, and an edit above them leaves them stale.
- The checkers of units that no longer take the timebase (lx_mcib, lx_mcsel, lx_ucm, lx_xcfg,
  lx_ctx) compare their strobes with a timebase rebuilt from the ahead view, and lx_slot_chk ties
  that view to the timebase. The checkers of lx_cred and the VOQ banks reach the timebase by an
  upward name instead.
- `.ci/run` was timed once restricted to two cores (`taskset`, commit 8c8c10f, clean clone,
  empty HOME): 6,480 s (108 minutes), above the 100 minutes aimed at. The two cores were not
  its own, because 64-port synthesis ran on the machine at a load of 12 to 18 on eight cores.
  Test passed (169 passed, 0 failed, 5,883 s), coverage passed (99.8 % lines, 99.3 % branches,
  31 of 31 cover points, 6,449 s), lint (6,250 s), elab (1,744 s) and formal (10 passed, 741 s)
  passed, and mutants failed on m36 alone (25 killed, 4 proved, 1 survived, 6,279 s). Commit
  3887273 proves m36 equivalent by a miter (`scripts/mutants.py run` for m36 alone: 1 proved).
  The builds were made cheaper afterwards (see CI cost under Running), and `.ci/run` has not
  been timed on two cores since.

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
| `syn/` | ASAP7 flow configuration, constraints and the timing scripts of `make synth` and `make synth-units` |
| `model/` | Murphi model of the link protocol (`make model`, outside CI) |
| `formal/` | SymbiYosys proofs (`make formal`, `make formal-long`); `formal/mutants/` holds the mutant equivalence miters |

## Running

The test command is `make lint elab test coverage formal mutants`. `.ci/run` installs ccache
(Debian) and numpy and SciPy (PyPI), fails when a tool is missing, prints the tool versions and
runs the six targets side by side, each as its own make with its log in `build/logs/`. It closes
with one line per target and the count of targets passed and failed, and it fails when any
target fails. Outside CI: the 20,000-slot runs, the 64/4/10 runs and the 64-port unit
testbench builds (`make -C dv test-long`), the eight-port lx_mcsel prove task
(`make formal-long`), the WBA grid (`make -C dv study-grid`), the link protocol model
(`make model`, which needs the Debian package rumur), synthesis (`make synth` flat, or
`make synth-units` unit by unit and linked, and `make synth-units-ten` for lx_mcib, lx_mcsel and
lx_merge alone at ten-cycle slots), layout (`make pnr`) and the gate netlist checks
(`make netlist-sim`, on the netlist that `make synth` leaves). `make test` and every
`make test-one` keep their builds in folders of their own under `build/`, so they can run side by
side.
Build products go to `build/`.

### CI cost

Most of the CPU time of CI goes to the C++ compiles of the Verilated harness, above all at 64
ports. Four changes make CI cheaper without dropping a build set, test, proof, mutant or coverage
set, and without changing what a check compares.

- Verilator cuts every generated function at 2,000 statements (`--output-split-cfuncs`) in the
  harness and coverage builds, because the compiler's time and memory grow faster than the size
  of a function. The 64/4/12 harness then compiles in 895 CPU seconds instead of 3,072, with
  1.8 GB per compile job instead of 5.2 GB (`make -C dv build` at 64/4/12, two jobs). Its 19
  tests ran 470 s against 475 s and gave the same output digests (each run by
  `dv/tb/run_test.sh`, as `make test` runs it).
- The harness builds of `make test`, `make coverage` and `make mutants` share one ccache under
  `build/ccache`. Only one harness file takes the build set, so the other twelve and the
  Verilator runtime are compiled once for every set and target.
- Mutant builds keep the generated files apart and name the design files relative to the design
  folder, so that a one-line change recompiles only the files that it touches (one or two of 21
  in 11 of the 15 top-level rows). The unit testbenches name their design files the same way.
  Top-level rows skip the separate compile check, because their own build reports a failed
  build.
- `.ci/run` gives mutants, coverage and lint at least two jobs, because on two cores they are
  the targets left at the end.

The table below gives the CPU time (user and system) of each target before and after these
changes. The figures before for test, mutants, lint, elab and formal were taken from the
two-core `.ci/run` of commit 664f70b (5,271 s wall) as the CPU time of each target's process
tree. Its test figure includes a 64-port compile job that was stopped for lack of memory on the
shared machine and run again. Coverage before was measured on commit 664f70b with the same
options as after. Every figure after was measured with the make target named, at most two jobs,
from an empty cache, on the same shared machine.

| Target | Before (CPU s) | After (CPU s) | Run after |
|---|---|---|---|
| `make test` (169 passed, 0 failed) | 5,640 | 2,970 | `make test JOBS=2 COMPILE_JOBS=1 TEST_JOBS=2` |
| `make mutants` (25 killed, 5 proved) | 2,120 | 1,101 | `make mutants MUTANT_JOBS=2` |
| `make coverage` (99.8 % lines, 99.3 % branches, 31 of 31) | 696 | 664 | `make coverage COV_JOBS=2 COV_COMPILE_JOBS=1` |
| `make lint` | 501 | not changed | |
| `make elab` and `make formal` | 755 | not changed | |
| Sum | 9,712 | 5,991 | |

On two cores the sum after comes to 50 minutes of CPU time per core, against 81 minutes before,
so a two-core run is expected near 55 minutes with its tail. The two-core `.ci/run` has not been
timed after these changes.
