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

Every feature below is built in RTL and exercised by the tests named in `doc/design_review.rst`
and `dv/tests/cases/top.list`.

- Any PORTS from 8 to 64, CLASSES from 1 to 4 and SLOT_CYCLES from 10 to 16, set by defines.
- Control receive with deframing, CRC-16, sequence-gap counting, field checks, a two-message lane
  buffer with a fixed cut-off, lane phase reports and the restart handshake after reset.
- VOQ counters (12 bits, 64 x 64 x 4 at the default build) in 1R1W RAM banks of two inputs, merged
  read-modify-writes, the absolute refresh with a 16-matching grant history, and clamps.
- Egress credits from tagged free-count reports with a 16-data-slot history, and port enables.
- Multicast input blocks with four-cell announce queues, residue, fanout, saturating age and the
  weight a·age + f·(PORTS − fanout).
- The WRRM selector: pairwise rank with a rotating tie-break, j from 0 to 64 changeable at run
  time, the OPI and round-robin completion.
- Prioritized request-grant-accept unicast matching with per-class pointers, floor((S − 3)/2)
  iterations, merged with multicast by a programmable slot ratio.
- Configuration words with idle-input selects, parity and a programmable lead, and grant messages
  with CRC, per-port launch offsets, the exact cycles to the data slot and the active offset.
- Slot timebase with sync capture, a one-cycle-per-slot slew in the shorter direction with slot
  lengths fixed eight slots ahead, and sync-loss detection.
- APB4 registers that take effect together at a slot boundary, with writes held while a commit is
  pending, twelve event counters and an interrupt.

## Measured results

Each figure names the run that measured it. Runs on the default build are at 64 ports, four
classes and twelve-cycle slots.

| Target | Figure | Run |
|---|---|---|
| Grant messages and configuration words equal to the reference model on every cycle | every top-level test of `top.list` at 8/1/10, 24/4/16 and 64/4/12 | `make test` |
| Request-to-earliest-grant latency, at most three slots and fixed | three slots (granted by M(s + 2), launched at b(s + 3)) for every isolated request | `make test` (`latency_fixed_three_slots_*`) |
| Uniform Bernoulli unicast at 95% load, accepted over offered at least 94% | accepted over offered 0.9997 over 20,000 slots at an offered load of 0.950; mean VOQ occupancy 25.1 cells per input in the first half and 25.3 in the second (bounded); the 4,000-slot CI version gives 0.9986 | `make -C dv test-long` (`throughput_uniform_95_load`) and `make test` (`throughput_uniform_95_load_short`) |
| Unicast match size against the maximum (SciPy) at 80% load | 86.7% of the maximum bipartite matching over 2,229 matchings | `make test` (`unicast_bernoulli_64_4_12`, matching report) |
| HOL bound M + f·N/a − 1 with multicast only, j = 64 | no cell past the bound of 127; longest HOL wait 12 matchings | `make test` (`mc_hol_bound_64_ports`) |
| Multicast: highest load at which pure WBA keeps the mean cell delay under ten slots | 0.748 (output load), 9.76 slots, at the reset values WEIGHT_A 15 and WEIGHT_F 1 | `make -C dv study` (grid: `make -C dv study-grid`) |
| Multicast: j = 8 within 15% of that delay | missed: RTL at 64/4/12 11.61 slots over 3,000 slots, 1.19 times pure WBA (model 11.60, 1.19), and no pair of the grid below 1.19 (known issue) | `make -C dv study`, `make test` (`mc_target_cell_delay_j8`) |
| Timing at 585.9375 MHz, ASAP7 slow corner | 16 ports, after synthesis and before placement (no wire delay): no failing path, worst 211 ps slack (APB read path), worst register path 241 ps | `make synth SYNTH_PORTS=16` |
| Line and branch coverage of the RTL, top-level tests at 8/1/10 and 24/4/16, after the written exclusions of `dv/coverage_waivers.txt` | 99.7% of lines, 99.2% of branches | `make coverage` |
| 30 one-line RTL mutants of `dv/mutants.tsv`, each killed by its test or waived (at most two) | 25 killed, 2 waived as equivalent, 3 survivors (known issue); 539 s and 1,610 CPU seconds on eight jobs in a clean clone, with other builds loading the machine | `make mutants` |
| Cells at 16 ports | 281,084 cells, 42,561 flops (VOQ counters in flops at this size) | `make synth SYNTH_PORTS=16` |

Not run: `make synth` at 64 ports (expected well over an hour), `make pnr`, and the netlist
simulation of a release.

## Known issues

- The multicast target is missed. With only effective inputs counted in the weighted stage, the
  reference model puts the mean cell delay at j = 8 at 1.19 times pure WBA's 9.76 slots (load
  0.748, WEIGHT_A 15, WEIGHT_F 1). The grid of `make -C dv study-grid` over the ratio a / f gives
  1.19 to 1.41, lowest once a / f reaches four (specification, section 9.4). The RTL at 64 ports
  gives 11.61 slots, 1.19 times pure WBA, in `mc_target_cell_delay_j8`. The tests `mc_target_cell_delay_j8` and
  `mc_target_hol_latency_j8` stay in the list and are reported as known issues. With HOL time
  alone (first HOL matching to retire) the mean never reaches ten slots at any load, so that
  reading of the target names no load.
- `make coverage` fails: line and branch coverage reach the 90% target, but 9 of the 31 cover
  points of `rtl/chk/lx_cover.sv` are hit by no top-level test (lane drop, field error, refresh
  drop, VOQ clamp, credit clip, credit drop, announce drop to a full queue, j = 0 below 64 ports,
  interrupt). The unit testbenches of lx_crx and lx_voq raise some of these events, but coverage
  counts top-level tests only. `doc/test_plan.rst` lists them.
- `make mutants` fails on three survivors that are not waived. Each is equivalent by inspection of
  the RTL, but none is proved. An eqy run on the waived row m16 (lx_ucm at eight ports, sat
  strategy, depth 3) left unproven the partitions that read the mutated register, because eqy
  proves each partition by induction on its own outputs and the register is read only under a
  valid bit and a slot stage that are free inputs of the partition. The survivors below have the
  same shape.

  | Row | Fault | Why no test can see it |
  |---|---|---|
  | m06 | lx_cred `report_valid_q` resets to 1 | the first capture after reset finds a zero balance and leaves the credit at zero |
  | m12 | lx_ctx captures the echoed seq on any valid update | the crx update changes only at a slot boundary, where both versions capture it |
  | m25 | lx_xcfg lowest idle input defaults to all ones | an idle input always exists while an output is unmatched |

- `.ci/run` with all six targets has not been timed as a whole. Its steps were timed one at a
  time while other builds held the load average between 30 and 50 on eight cores, so only their
  CPU seconds (user plus system) carry over to another machine. The measured steps are given in
  the table below.

  | Step | CPU s | Wall s | Jobs |
  |---|---|---|---|
  | Harness 64/4/12, Verilator | 224 | 589 | 1 |
  | Harness 64/4/12, C++ of the model in two output groups (four files, 4.8 GB each) | 2,281 | 1,779 | 2 |
  | Harness 8/1/10, whole build | 141 | 1,613 | 2 |
  | Harness 13/2/11, whole build | 156 | 539 | 2 |
  | Harness 16/4/14, whole build | 224 | 1,477 | 2 |
  | Harness 11/3/15, whole build | 134 | 736 | 2 |
  | Harness 24/4/16, Verilator | 50 | 730 | 1 |
  | One top-level test at 11/3/15, 13/2/11 or 16/4/14 | 1 to 3 | 4 to 61 | 1 |
  | One top-level test at 37/3/13 | 8 to 11 | 16 to 20 | 1 |
  | Lint of 11/3/15, 13/2/11, 16/4/14 and 37/3/13 (Verilator and slang) | 12, 13, 22 and 64 | 34 to 178 | 1 |
  | `make lint`, eight builds with 40/3/15 in place of 11/3/15, and the wrappers | 922 | 3,910 | 2 |
  | Elaboration of 11/3/15, 13/2/11, 16/4/14 and 37/3/13 | 11, 12, 16 and 88 | 52 to 731 | 1 |
  | Elaboration of 64/4/12 | 388 | 4,113 | 1 |
  | `make formal` with the proofs of lx_mcsel and lx_merge | 40 | 284 | 1 |

  Not measured: the 64-port top-level tests, the 64-port unit builds,
  the coverage builds and the mutant runs. From the steps above, a full run is estimated at
  12,000 to 16,000 CPU seconds. That is 100 to 135 minutes on two cores, so it can pass the
  120-minute limit there, and 30 to 40 minutes on eight, where the 64/4/12 harness build and its tests
  form the longest path. `.ci/run` starts the targets side by side with the test, elaboration and
  formal targets at normal priority and the others niced, so that the longest path is not
  stretched.
- Synthesis at 64 ports and layout have not been run. Reset recovery and removal are not timed
  (resets are false paths before placement). The APB read data path is combinational from
  PADDR and is the worst path at 16 ports.
- The unit testbenches run at 8 to 25 ports in CI. Their 64-port builds run in
  `make -C dv test-long`, and the 64-port top-level tests cover the units at that size in CI.
  The 64-port build of the lx_voq testbench has not been run.


## Layout

| Folder | Contents |
|---|---|
| `rtl/` | SystemVerilog sources, `lx.f` (design) and `lx_chk.f` (bound checkers) |
| `rtl/chk/` | assertion checker modules, bound into the units in simulation |
| `dv/model/` | C++ transaction-level reference model, its self-test and the WBA study |
| `dv/tb/` | C++ Verilator harness: line cards, link models, timing card, scoreboards |
| `dv/unit/` | unit testbenches of lx_crx, lx_voq, lx_ucm and lx_mcsel |
| `dv/tests/cases/` | top-level test lists |
| `doc/` | specification and design review |
| `sw/lx_regs.h` | register header |
| `syn/` | ASAP7 flow configuration and constraints |
| `model/` | Murphi model of the link protocol (`make model`, outside CI) |
| `formal/` | SymbiYosys proofs of lx_mcsel and lx_merge (`make formal`) |

## Running

The test command is `make lint elab test coverage formal mutants`. `.ci/run` installs ccache
(Debian) and numpy and SciPy (PyPI), fails when a tool is missing, prints the tool versions and
runs the six targets side by side, each as its own make with its log in `build/logs/`. It closes
with one line per target and the count of targets passed and failed, and it fails when any
target fails. The 20,000-slot runs, the 64/4/10 runs and the 64-port unit testbench builds are
in `make -C dv test-long`, outside CI.
Build products go to `build/`.
