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
| Line and branch coverage of the RTL, top-level tests at 8/1/10 and 24/4/16, after the written exclusions of `dv/coverage_waivers.txt` | 99.8% of lines, 99.2% of branches, 31 of 31 cover points hit | `make coverage` |
| Formal proofs at small sizes | k-induction proofs of the VOQ bank's read-modify-writes (4/2/10, depth 13), the lane buffer (8/2/10, depth 24), the grant launch (8/1/10, depth 12), lx_merge (8/4/10, depth 24) and the effective-iteration rule of lx_mcsel at four ports (4/1/10, depth 14, 31 s), each with a cover task (lx_mcsel's at 8/1/10); the lx_mcsel rule at eight ports (8/1/10, depth 14) in 1,547 s | `make formal`, `make formal-long` |
| 30 one-line RTL mutants of `dv/mutants.tsv` (deliberate test bugs, applied to copies) | 26 killed by their tests, 4 proved equivalent by a SymbiYosys miter (m06, m16, m25, m28), none waived, none surviving (m22 left the table when its line was removed, and m33 was drawn in its place) | `make mutants` |
| Link protocol model with the quiet slots | 10,635,338 states, no error, in about four minutes | `make model` (outside CI) |
| Gate netlist of the whole top at 16/4/12 (RTL of commit 07928e3, with the grant register) | from X in Icarus, every output known from the second clock edge through reset, the VOQ clear and eight slots after it; one top-level test with unicast and multicast traffic (the fanout-four mixed test, run at 16/4/12) equal to the model on every cycle (2 passed, 0 failed) | `make netlist-sim SYNTH_PORTS=16` (outside CI) |
| Whole top at 64/4/12 at 585.9375 MHz, slow corner, before placement | units linked under lx_top: no failing endpoint with an estimated buffer tree on every net over 64 loads (worst +137.5 ps); 140,965 endpoints fail as synthesized, behind unbuffered high-fanout nets (known issue) | `make synth-units` (outside CI) |
| Layout at 16/4/12, unit by unit | lx_voq_hist, lx_slot, lx_csr, lx_merge and lx_cred: every net routed, no DRC or antenna violation, no negative setup or hold slack at either corner (table below); the other seven layout units not finished (known issue) | `make pnr` (outside CI) |

Synthesis and timing use ASAP7 with the project's `syn/config.mk` and `syn/constraints.sdc`, at
the slow corner (WC) and 585.9375 MHz, or 488.28 MHz in a build with ten-cycle slots.
`syn/synth_timing.tcl` and `syn/link_timing.tcl` time the netlist before placement, with cell
delays only. Each netlist is first given port buffers and buffered and sized by the pre-placement
pass of `repair_design` for the SDC's limit of 32 loads per net, pin capacitance and slew. The
reset nets are left unbuffered and ideal, because their tree is built at placement. The figures
below that name buffer trees come from an earlier estimate in `syn/link_timing.tcl`, which gave
every driver of more than 64 loads a fixed delay instead of buffers, and which has been removed.

### Whole top at 64/4/12, by units

The whole top at 64/4/12 was synthesized by units and timed linked (`make synth-units`). Each unit
is synthesized and sized alone from the same config and SDC, lx_top's own logic is synthesized
with the units as black boxes, and the netlists are linked under lx_top and timed as one in
OpenSTA, so that every path between units sees its real drivers and loads. A flat run at 64 ports
was not tried again, because it had not finished on a shared machine before. The units were run
through the flow commands that `make synth-units` expands to, by hand and one or two at a time,
not through the target itself. The link below has lx_mcsel and lx_merge with the multicast grant
register, and every other unit at the current RTL.

Synthesis leaves the nets of the slot timebase and the configuration registers with one small
driver each and up to tens of thousands of loads, which placement buffers. The link is therefore
reported twice: as synthesized, and with an estimate of a buffer tree on every net of more than 64
loads (741 drivers, 50 ps plus 25 ps per fanout-of-four level, 40 ps slew). The units are listed
in the table below, with the worst endpoint in each unit from any start.

| Unit, linked at 64/4/12 | Cells | Flops | Macros | Worst slack as synthesized (ps) | Worst slack with buffer trees (ps) | Worst path with buffer trees |
|---|---|---|---|---|---|---|
| lx_mcsel | 382,298 | 11,622 | 0 | −1,203.6 | +298.2 | effective ranks to threshold |
| lx_voq | 329,157 | 67,816 | 32 | −738.1 | +623.3 | lx_slot cycle to write delta |
| lx_ctx | 265,050 | 47,591 | 0 | −881.2 | +710.4 | lx_slot running to message entry |
| lx_mcib | 225,135 | 29,700 | 0 | −1,590.8 | +137.5 | HOL cell to request row |
| lx_ucm | 185,882 | 4,160 | 0 | −815.6 | +375.4 | grant source to unicast match |
| lx_crx | 177,387 | 43,089 | 0 | −508.7 | +754.0 | sync flop of lx_slot to lane entry |
| lx_merge | 71,212 | 5,466 | 0 | −689.4 | +608.4 | output mask of lx_cred to final matching |
| lx_cred | 40,844 | 5,328 | 0 | −712.4 | +640.8 | final matching to output mask |
| lx_xcfg | 34,895 | 4,617 | 0 | −745.6 | +444.2 | data slot of lx_slot to parity |
| lx_csr | 12,910 | 2,282 | 0 | −545.0 | +547.9 | event counter carry |
| lx_slot | 5,275 | 498 | 0 | +38.1 | +1,036.1 | configuration to previous offset |
| lx_top glue, reset synchronizer | 5 | 2 | 0 | +1,567.9 | +1,567.9 | synchronizer |
| Whole top | 1,730,050 | 222,171 | 32 | 140,965 endpoints fail | none fails | |

With buffer trees no endpoint fails, and the ten worst paths all lie inside lx_mcib, from the HOL
cell to the request row (+137.5 ps). As synthesized, the worst path (−1,590.8 ps) runs from one
configuration bit of lx_csr, a single inverter with 450 loads and a 3.6 ns slew, to the age product
of every lx_mcib input, and every failing endpoint has such a driver on its path. Reset recovery
(+1,624.3 ps) and removal (+47.8 ps) are timed from the reset synchronizer with an ideal reset
net. Only `rst_n` into the synchronizer is a false path. The link took about 14 minutes and
7.6 GB in OpenSTA. lx_merge took about 70 minutes of synthesis and lx_mcsel 46, each on one core.

The same link with lx_mcsel and lx_merge of the revision before the grant register (commit
7b789f8) failed with buffer trees on 1,142 endpoints, worst −310.1 ps, all on the single-cycle c8
path from an lx_mcib request flop through the round-robin pick of lx_mcsel to the final matching
of lx_merge (clock to output 109 ps, lx_mcsel about 850 ps, lx_merge about 905 ps, setup 33 ps).
The grant register splits that path at S ≥ 11.

At 64/4/10 and 2,048 ps (`make timing-unit-lx_mcsel` and `make timing-unit-lx_merge` with
`SYNTH_SLOT_CYCLES=10`), lx_mcsel alone is 361,574 cells and meets with +44.8 ps from its request
port through the pick to its grant port, through both 30 % budgets, and lx_merge alone is 72,791
cells and meets with +553.9 ps.

### Whole top at 16/4/12

The whole top at 16/4/12 with the multicast grant register (`make synth SYNTH_PORTS=16`, RTL of
commit 07928e3) is 203,022 cells and 8 register-file tiles (30,360 um2), and meets timing before
placement with no failing endpoint. Its worst path, +573.8 ps, runs from the cycle counter of
lx_slot to the write delta of a VOQ bank. The c8 path through the pick into the merge, the worst
path of the previous revision at +388 ps, is now split: lx_mcsel's worst endpoint has +758.3 ps
and lx_merge's +609.5 ps. Reset recovery is +1,637.4 ps and removal +38.0 ps. The VOQ banks map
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

Every finished run has every net routed and no router DRC or antenna violation. The runs shared
the machine with 64-port synthesis and simulation at a load of 10 to 15 on eight cores, on one to
three threads each. Most of the time goes to detailed routing (lx_cred: 35 of 54 minutes, about
8 CPU-minutes per 1,000 cells), and pin access runs once in global and once in detailed routing.
Timing repair and route iteration limits are not the cause (26 s of repair at CTS, routing clean
after four of 64 passes). `syn/config.mk` now sets 55 % utilization, a placement density of 0.68,
placement that is not timing driven and no last-gasp repair. On lx_cred this took the flow from
about 10,200 to about 11,600 cells an hour, but it raised the placed wirelength by 25 % and made
lx_merge congested, so timing-driven placement at 40 to 45 % utilization may route faster and is
yet to be tried.

## Known issues

This is not release 1.0. The release is held back by the missed multicast target, 64-port timing
that is closed only before placement and with estimated buffer trees, and the layout of seven of
the twelve layout units at 16 ports, each listed below.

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
- Timing at 64/4/12 is closed only before placement and with an estimate of buffer trees. The
  whole top linked by units has no failing endpoint once every net of more than 64 loads gets an
  estimated buffer tree (worst +137.5 ps), but as synthesized 140,965 endpoints fail (worst
  −1,590.8 ps), all behind single drivers of the timebase and configuration nets with hundreds to
  tens of thousands of loads. These are left to placement buffering, which has not been run at
  64 ports.
- The ten-cycle build has been timed by its two changed units alone, not linked (design review
  rows R12 to R14). At 64/4/10 and 2,048 ps, lx_mcsel meets with +44.8 ps from its request port
  to its grant port through both 30 % budgets, and lx_merge meets with +553.9 ps. By these halves
  the shared c8 path is about 1.76 ns (109 ps clock to output, about 774 ps in lx_mcsel, at most
  880 ps in lx_merge with setup), about 290 ps inside the period, cell delays only.
- The block is about 1.72 million cells at 64 ports by its units, against the plan's 700,000,
  and 202,660 cells at 16 ports against about 100,000. The largest structures (the minimum trees
  and pairwise rank of lx_mcsel, the request flags of lx_voq, the grant message buffers of lx_ctx
  and the 64 x 64 masks of lx_ucm) were not reduced.
- Layout at 16/4/12 is clean for lx_voq_hist, lx_slot, lx_csr, lx_merge and lx_cred only.
  lx_voq_bank was stopped with one router DRC violation left after four routing passes (setup
  +426.9 ps and hold +40.7 ps after global routing). lx_xcfg, lx_ucm, lx_mcsel, lx_mcib, lx_ctx and
  lx_crx were not started. The flow runs at about 11,600 cells an hour on a shared machine, not
  the 30,000 aimed at, so a 30,000-cell unit takes about five CPU-hours of detailed routing.
- Increments that a line card sends during the quiet slots after a reset are ignored and come
  back only through the refresh rotation, which takes up to PORTS x CLASSES slots.
- The VOQ bank proof and the CI proof of lx_mcsel run at four ports, below the shipped range.
  The lx_mcsel cover task runs at eight ports only. lx_voq_hist and the CRC check are outside the
  proofs and are covered by simulation.
- Mutant m33 sits on a line of lx_csr whose text appears twice in the file, so the row is found
  by its line number alone, and an edit above it in lx_csr leaves it stale.
- `.ci/run` passed all six targets in 2,098 s (35 minutes, commit d13b345) on eight cores in a
  clean clone with an empty HOME, sharing the machine with synthesis and layout runs (test
  2,032 s, coverage 2,098 s, lint 2,011 s, mutants 1,644 s, elab 1,062 s, formal 152 s, side by
  side). The later commits change documents and move one RTL function into lx_pkg, after which
  lint at 8/1/10, 13/2/11 and 64/4/12, elab at 8/1/10 and 16/4/14, formal, the tests at 8/1/10
  and 13/2/11 and the mutants of the two changed files were run again and pass. Restricted to two cores, `.ci/run` took 72 minutes on an earlier
  landing (commit 9b4259f). This release adds 14 top-level tests and the four-port lx_mcsel
  proof, and its two-core time was not measured.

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
