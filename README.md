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
| Line and branch coverage of the RTL, top-level tests at 8/1/10 and 24/4/16, after the written exclusions of `dv/coverage_waivers.txt` | 99.7% of lines, 99.2% of branches, 31 of 31 cover points hit | `make coverage` |
| Formal proofs at small sizes | k-induction proofs of the VOQ bank's read-modify-writes (4/2/10, depth 13), the lane buffer (8/2/10, depth 24), the grant launch (8/1/10, depth 12) and lx_merge (8/4/10, depth 24), each with a cover task; the effective-iteration rule of lx_mcsel (8/1/10, depth 14) in 1,556 s of CPU, outside CI (known issue) | `make formal`, `make formal-long` |
| 30 one-line RTL mutants of `dv/mutants.tsv` (deliberate test bugs, applied to copies) | 26 killed by their tests, 4 proved equivalent by a SymbiYosys miter (m06, m16, m25, m28), none waived, none surviving | `make mutants` |
| Link protocol model with the quiet slots | 10,635,338 states, no error | `make model` (outside CI) |

The timing and size of each unit synthesized alone at 64/4/12 are given in the table below (ASAP7,
slow corner, 585.9375 MHz, cell delays only before placement, from the project's config and SDC).
A unit alone carries 30% input and output budgets at its ports, so a port path is pessimistic
where its driver is a flop of another unit. The whole top was not synthesized (see the known
issues).

| Unit, run alone at 64/4/12 | Cells | Flops | Macros | Worst slack (ps) | Worst path |
|---|---|---|---|---|---|
| lx_voq_bank (one of 32) | 8,159 | 1,711 | 1 | 411 | timebase to write delta; register paths 766 |
| lx_voq_hist (one of 64) | 1,060 | 204 | 0 | 353 | input to refresh accept |
| lx_crx_lane (one of 64) | 2,634 | 673 | 0 | 727 | slot end to lane entry |
| lx_ctx_port (one of 64) | 4,165 | 738 | 0 | 689 | data-slot base to grant word |
| lx_mcib_input (one of 64) | 4,370 | 391 | 0 | −103 | WEIGHT_F input to request, through the 30% input budget; register paths 300 |
| lx_xcfg | 34,895 | 4,617 | 0 | 101 | data slot to configuration parity |
| lx_cred | 40,844 | 5,328 | 0 | 392 | final matching to output mask |
| lx_slot | 5,275 | 498 | 0 | 217 | configuration to launch offset |
| lx_csr | 12,909 | 2,282 | 0 | 501 | event counter carry |

Reset recovery and removal are timed at every asynchronous pin behind the reset synchronizer
(recovery at least +1,202 ps, removal at least +49 ps in these runs). Only `rst_n` into the
synchronizer is a false path. From the repeated sub-modules, lx_voq is about 329,000 cells at 64
ports, lx_mcib 280,000, lx_ctx 267,000 and lx_crx 169,000, so the whole block is well above the
plan's 700,000 cells. At 16 ports the VOQ banks now map to one register-file tile each (arrays
over 1,024 bits), which took one bank from 13,765 cells to 3,260 cells and a macro, and the block
from the earlier 281,084 cells to about 197,000 by the sum of its units (not run as a whole).

## Known issues

This is not release 1.0. The release is held back by the missed multicast target, the synthesis
and timing of the whole block at 64 ports, the layout at 16 ports and the netlist checks, each
listed below.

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
- The lx_mcsel k-induction proof is not in CI. It passes (8/1/10, depth 14), but its base case
  takes about 26 minutes of CPU, so it runs in `make formal-long`. Its properties run as
  assertions of lx_mcsel_chk in the lx_mcsel testbench and every top-level test.
- Synthesis of the whole top at 64 or 16 ports did not finish on the shared build machine, and
  lx_ucm, lx_mcsel, lx_merge, lx_mcib and lx_voq were not synthesized whole at 64 ports, so the
  decision loop of the effective-iteration rule (c2 to c8) and the unicast iterations are not
  confirmed at 585.9375 MHz. lx_mcib_input misses by 103 ps alone, on its input budget. Layout
  (`make pnr`) has not been run to the end: lx_slot at 16/4/12 passed global route with +163 ps
  of setup slack and was stopped in detailed route. The netlist simulation of a release has not
  been run.
- The interrupt timing is specified only as "within a few cycles" of an event, so the harness
  checks `irq_o` within S + 4 cycles either way. The RTL was within three.
- Increments that a line card sends during the quiet slots after a reset are ignored and come
  back only through the refresh rotation, which takes up to PORTS x CLASSES slots.
- `make model` took about eleven minutes on a loaded machine (about five minutes of CPU on two
  threads), past the five-minute aim, and needs MODEL_TIMEOUT raised from its default of 300 s.
- The VOQ bank proof runs at four ports, below the shipped range. lx_voq_hist and the CRC check
  are outside the proofs and are covered by simulation.
- `.ci/run` passed all six targets in 1,181 s (20 minutes) on eight cores in a clean clone with
  an empty HOME (test 1,181 s, coverage 982 s, lint 926 s, mutants 858 s, elab 425 s, formal
  94 s, side by side). Its longest path is the 64/4/12 harness build and its tests. On two cores
  it has not been run. From the CPU seconds of its steps it is estimated at 100 to 135
  minutes there, so it may pass the 120-minute limit. The largest steps are the 64/4/12 harness
  compile (about 2,500 s of CPU), the mutant runs (about 1,600 s), `make lint` (about 900 s) and
  the 64/4/12 elaboration (about 400 s).
- The unit testbenches run at 8 to 25 ports in CI. Their 64-port builds run in
  `make -C dv test-long`, whose 64-port lx_voq build has not been run. The 64/4/10 re-sync run
  of design review row R9 is in `make -C dv test-long` and has not been run.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | SystemVerilog sources, `lx.f` (design) and `lx_chk.f` (bound checkers) |
| `rtl/chk/` | assertion checker modules, bound into the units in simulation |
| `dv/model/` | C++ transaction-level reference model, its self-test and the WBA study |
| `dv/tb/` | C++ Verilator harness: line cards, link models, timing card, scoreboards |
| `dv/unit/` | unit testbenches of lx_crx, lx_voq, lx_ucm and lx_mcsel |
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
package rumur), synthesis (`make synth`) and layout (`make pnr`).
Build products go to `build/`.
