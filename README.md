# Landler-XBS crossbar scheduler

Landler-XBS is the central scheduler of a cell-switched optical crossbar. Every slot it reads one
request message from each of PORTS control links, keeps the request state of every virtual output
queue, every egress credit and every multicast head-of-line cell, computes one unicast-and-multicast
matching, and sends one grant message on every grant link and one configuration word to the
crossbar. The default build has 64 ports, four classes and a slot of twelve cycles at
585.9375 MHz (20.48 ns).

The block is specified in the Landler-XBS Crossbar Scheduler Interface Specification. Its tests
and their results are given in the Landler-XBS Crossbar Scheduler Test Plan, and the review
findings and the tests that cover them in the Landler-XBS Crossbar Scheduler Design Review.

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

- Any PORTS from 8 to 64, CLASSES from 1 to 4 and SLOT_CYCLES from 10 to 16, set by defines.
  CI lints, elaborates and tests 8/1/10, 11/3/15, 13/2/11, 16/4/12, 16/4/14, 24/4/16,
  37/3/13 and 64/4/12, and lints 64/4/10.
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
  state, writes held while a commit is pending, 13 event counters and an interrupt whose
  cycle the specification gives for every event. Every output of the block comes from a flop.
- Every unit decodes its stage strobes one cycle ahead into flops of its own and loads the
  configuration fields it uses into registers of its own, with one copy per eight ports where a
  strobe or field reaches thousands of flops, so no enable or configuration net is broadcast from
  lx_slot or lx_csr. The copies carry a `keep` attribute. `make elab` merges equal flops and then
  counts the kept flop bits of every unit against the count that the build parameters give, and
  fails on any difference.

## 3 Measured results

Each figure names the make target that measured it. Runs on the default build are at 64 ports,
four classes and twelve-cycle slots.

| Target | Figure | Run |
|---|---|---|
| Grant messages, configuration words and `irq_o` equal to the reference model on every cycle | every top-level test of `top.list` that is not a listed known issue, at all eight sets, and the four unit testbenches (198 passed and 0 failed on commit 90198e4, counting the checks that each unit testbench reports, the 124 top-level tests that are not known issues and the match-size report of `unicast_bernoulli_64_4_12`) | `make test` |
| Request-to-earliest-grant latency, at most three slots and fixed | three slots (granted by M(s + 2), launched at b(s + 3)) for every isolated request, at 8/1/10, 24/4/16, 64/4/12 and the four range sets | `make test` (`latency_fixed_three_slots_*`) |
| Uniform Bernoulli unicast at 95% load, accepted over offered at least 94%, 4,000 slots | 0.9986 at an offered load of 0.950, with mean VOQ occupancy 23.8 cells per input in the first half and 26.7 in the second (first given at commit a8ff3e6 and not updated since) | `make test` (`throughput_uniform_95_load_short`) |
| The same over 20,000 slots | 0.9997 (seed 7) and 0.9996 (seed 101), with mean VOQ occupancy 25.1 and 24.5 cells per input in the first halves and 25.3 and 25.1 in the second, so bounded (RTL of commits 07928e3 and ebb07e4) | `make -C dv test-long` (`throughput_uniform_95_load`, `throughput_uniform_95_load_seed_101`) |
| Unicast match size against the maximum (SciPy) at 80% load | 86.7% of the maximum bipartite matching over 2,243 matchings | `make test` (`unicast_bernoulli_64_4_12`, matching report) |
| The same at 90% load and S = 10 | 90.7% over 20,270 matchings (RTL of commits 07928e3 and ebb07e4) | `make -C dv test-long` (`unicast_bernoulli_90_64_4_10`) |
| HOL bound M + f·N/a − 1 with multicast only, j = 64 | no cell past the bound of 67 matchings at WEIGHT_A 15 and WEIGHT_F 1, longest HOL wait 14 matchings | `make test` (`mc_hol_bound_64_ports`) |
| The same over 20,000 slots | no cell past the bound, longest HOL wait 19 matchings (RTL of commits 07928e3 and ebb07e4) | `make -C dv test-long` (`mc_hol_bound_64_ports_long`) |
| Multicast: highest load at which pure WBA keeps the mean cell delay under ten slots | 0.748 (output load), 9.76 slots over eight seeds, at the reset values WEIGHT_A 15 and WEIGHT_F 1 | `make -C dv study` (grid: `make -C dv study-grid`) |
| Multicast: j = 8 within 15% of pure WBA at that load, in the model | 11.60 slots, 1.19 times pure WBA, with no pair of the a, f grid below 1.19, so missed (known issue) | `make -C dv study`, `make -C dv study-grid` |
| The same on the RTL at 64/4/12, against the model's pure WBA on the same arrivals, 3,000 slots | 1.21 (seed 39), missed (known issue) | `make test` (`mc_target_cell_delay_j8`) |
| The same over 20,000 slots | 1.17 (seed 105, RTL of commits 07928e3 and ebb07e4), missed (known issue) | `make -C dv test-long` (`mc_target_cell_delay_j8_long`) |
| Line and branch coverage of the RTL, top-level tests at 8/1/10 and 24/4/16, after the written exclusions of `dv/coverage_waivers.txt` | 100.0% of lines (419 of 419), 100.0% of branches (440 of 440), 31 of 31 cover points hit (commit 90198e4) | `make coverage` |
| Formal proofs at small sizes: the VOQ bank's read-modify-writes (4/2/10, depth 13), the lane buffer (8/2/10, depth 24), the grant launch (8/1/10, depth 12), lx_merge (8/4/10, depth 24) and the effective-iteration rule of lx_mcsel (4/1/10, depth 14), each by k-induction with a cover task | 10 tasks passed (commit 90198e4) | `make formal` |
| Effective-iteration rule of lx_mcsel at eight ports (8/1/10, depth 14) | undecided, base case past the limit of 3,600 s (commit 664f70b) | `make formal-long` |
| 30 one-line RTL mutants of `dv/mutants.tsv` (deliberate test bugs, applied to copies) | 25 killed by their tests and 5 proved equivalent, m16, m25, m28 and m36 by eqy and m06 by a SymbiYosys miter (known issue), none waived, none surviving (commit 90198e4). m02, m12, m19, m21, m22 and m27 left the table when their lines were removed or rewritten, and m31 to m36 were drawn in their place | `make mutants` |
| Link protocol model with the quiet slots | 10,635,338 states, no error, in about four minutes | `make model` (outside CI) |
| Gate netlist of the whole top at 16/4/12, made by `make synth SYNTH_PORTS=16` from the RTL of commit 90198e4 | 2 passed and 0 failed, the reset check from X in Icarus and one top-level test with unicast and multicast traffic (the fanout-four mixed test, run at 16/4/12) | `make netlist-sim SYNTH_PORTS=16` (outside CI) |
| Whole top at 64/4/12 at 585.9375 MHz, slow corner, before placement | No failing endpoint, worst +54.6 ps (lx_mcib), 1,954,596 cells, with the units buffered by `repair_design` and linked under lx_top. Cell delays only (known issue) | `make synth-units` (outside CI) |
| Ten-cycle path at 64/4/10 at 488.28 MHz, slow corner, before placement | No failing endpoint, worst +131.5 ps (lx_mcib through lx_mcsel into lx_merge), 739,396 cells, with lx_mcib, lx_mcsel and lx_merge buffered by `repair_design` and linked and the other eight units as black boxes. Cell delays only (known issue) | `make synth-units-ten SYNTH_PORTS=64` (outside CI) |
| Layout at 16/4/12, unit by unit | Every net routed, no DRC or antenna violation and no negative setup or hold slack at either corner for lx_voq_hist, lx_slot, lx_voq_bank, lx_csr, lx_xcfg, lx_merge, lx_cred, lx_ucm, lx_mcsel, lx_mcib and lx_crx whole and for lx_ctx_port (table below). lx_ctx whole stopped in clock-tree synthesis (known issue) | `make pnr` (outside CI) |

The 20,000-slot runs of `make -C dv test-long` were made on the RTL of commit 07928e3, before the
stage strobes and configuration copies, and again on commit ebb07e4, whose design logic is that of
the current RTL. The second run gave the same figures (13 passed and 0 failed, with the known
issue failing as listed) in 2,427 s of wall time on four cores shared with other work. The
eight-port lx_mcsel proof last passed on commit 36435df, on the RTL before the stage strobes, in
1,739 s of wall time and 1,543 s of CPU time. On commit 664f70b, whose lx_mcsel is that of the
current RTL, its induction step passed, but its base case was stopped by the limit on a machine at
a load of 20 to 30. The reset check of the gate netlist requires every output to be known from the
second clock edge through reset, the VOQ clear and eight slots after it, and the top-level test on
the netlist must equal the model on every cycle.

Synthesis and timing use ASAP7 with the project's `syn/config.mk` and `syn/constraints.sdc`, at
the slow corner (WC) and 585.9375 MHz, or 488.28 MHz in a build with ten-cycle slots.
`syn/synth_timing.tcl` and `syn/link_timing.tcl` time the netlist before placement, with cell
delays only. Each netlist is first given port buffers and is then buffered and sized by the
pre-placement pass of `repair_design` for the SDC's limit of 32 loads per net, pin capacitance and
slew. The units are not placed first, because a floorplan and global placement of lx_mcib alone
took 13 minutes at 16 ports and the OpenSTA link reads netlists without parasitics. The reset
nets are left unbuffered and ideal, because their tree is built at placement.

### 3.1 Whole top at 64/4/12, by units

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
7.8 GB in OpenSTA. That time includes a second, identical Yosys run of every unit, which the
flow's make started under `make -j` before the Makefile ran the flow serially. The units are
listed in the table below, with the worst endpoint in each unit from any start.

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

### 3.2 Ten-cycle path at 64/4/10, by units

In a build with ten-cycle slots the pick of lx_mcsel and the merge share one cycle of 2,048 ps.
`make synth-units-ten SYNTH_PORTS=64` synthesizes and sizes lx_mcib, lx_mcsel and lx_merge alone
at 64/4/10 and links them under lx_top. The other eight units (lx_voq, lx_ctx, lx_ucm, lx_crx,
lx_cred, lx_xcfg, lx_csr and lx_slot) are left out as black boxes, so paths to and from them are
not timed in this build. The run below was made by the target itself (`make -j3`, three units at
a time, pinned to three cores of a shared machine) from a clean clone of commit 664f70b, whose
design RTL is the current one. The figures are those of `syn/units_report.py`.

The link has no failing endpoint at the slow corner. The ten worst paths, +131.5 ps to +136.7 ps,
all start at one request flop of lx_mcib (input 49), run through the pick of lx_mcsel and end on
the final matching flops of lx_merge. Reset recovery is +1,965.6 ps and removal +47.8 ps from the
reset synchronizer with an ideal reset net, which is the only net over the limit of 32 loads
(43,812 loads). The units are listed in the table below, with the worst endpoint in each unit
from any start.

| Unit at 64/4/10 | Cells | Port buffers | `repair_design` buffers | Flops | Worst slack alone (ps) | Worst slack linked (ps) | Worst path linked |
|---|---|---|---|---|---|---|---|
| lx_mcsel | 401,822 | 8,677 | 35,003 | 7,555 | +505.2 | +505.2 | effective rank to threshold |
| lx_mcib | 251,206 | 18,959 | 12,639 | 30,768 | +395.9 | +395.9 | HOL cell to request row |
| lx_merge | 86,363 | 10,235 | 6,620 | 5,481 | +849.9 | +131.5 | request row of lx_mcib through the pick of lx_mcsel to final matching |
| lx_top glue, reset synchronizer | 5 | | | 2 | | +1,909.3 | synchronizer |
| Linked | 739,396 | 92,133 (both kinds) | | 43,806 | | none fails | |

The run took 7,976 s (2 hours 13 minutes) of wall time. The longest unit was lx_mcsel, with
73 minutes of Yosys, 22 minutes of `repair_design` and 2.6 minutes for the link. The run was made
before the Makefile ran the flow serially, so every unit was synthesized twice (lx_mcsel's second
Yosys run took 33 minutes). Yosys peaked at 3.5 GB (lx_mcsel). The flow's logs give no peak memory
for the sizing runs and the link, so none is stated for them.

### 3.3 Whole top at 16/4/12

The whole top at 16/4/12 (`make synth SYNTH_PORTS=16`) on the RTL of commit 90198e4 is 206,438
cells as synthesized and 221,658 after 1,212 port buffers and 14,008 buffers of `repair_design`,
with 29,489 flops and 8 register-file tiles. No endpoint fails. The worst paths, +424.6 ps, run
from the HOL cell to the request row of lx_mcib. Reset recovery is +1,637.4 ps and removal
+38.0 ps, with the reset net ideal. The VOQ banks map to one 128 x 64 register-file tile each
(arrays over 1,024 bits). The synthesis took 27 minutes on three cores shared with `.ci/run`,
with a peak of 1.6 GB. On commits 0d1e7d7 and 27e7cbf the worst path, +499.9 ps, ran from the
running flop of lx_slot through the commit multiplexer of lx_csr back to lx_slot's configuration
prelaunch flop. On 90198e4 the worst path from lx_slot to lx_slot has +717.2 ps, and lx_slot no
longer limits CFG_LEAD a second time on that path.

### 3.4 Layout at 16/4/12

`make pnr` takes each unit at 16/4/12 through the flow from the one config and SDC. A unit of at
most 40,000 cells after synthesis is laid out whole. lx_voq (41,028 cells) is above that, so it
is laid out by its bank (lx_voq_bank, with its register-file tile) and its input history
(lx_voq_hist). The glue left out is lx_voq's own level, 57 cells (6.9 um2) in a synthesis of
lx_voq alone. Every run is checked by `scripts/pnr_check.py`, which fails on a missing report,
an unparsed line or any miss, a pin over the maximum slew or capacitance and a net over the
maximum fanout included. Setup and hold are checked at the slow (WC) and the fast (BC) corner at
585.9375 MHz, with separate minimum and maximum delays on every port. The fast library times the
XOR, XNOR and half-adder cells with arcs that the slow library lacks (OpenSTA warning STA-1111),
so at BC these cells keep a delay up to 26 ps longer than their own and hold slack reads high.
The check therefore asks for 30 ps of hold at BC, and the flow repairs hold to 40 ps.

The finished runs are listed in the table below. Run time is the sum of the flow's step logs,
synthesis included. Later commits tidy the design files without changing the logic of the top.
A Yosys equivalence check of each changed unit against its form at 50f3d35, at 8/1/10 and
13/2/11, found lx_csr (without its unused csr_all_cfg port), lx_ctx, lx_ctx_port, lx_crx,
lx_crx_lane, lx_mcib, lx_mcsel, lx_ucm, lx_voq and lx_xcfg equal. lx_slot and lx_merge dropped
limits that lx_csr already applies, so they are equal only behind lx_csr's limits, and their
layouts would lose those few cells. lx_cred changed only in comments and lint waivers. No layout
was run again.

| Unit at 16/4/12 | RTL commit | Cells, synthesis / final | Die (um2) | Setup WC / BC (ps) | Hold WC / BC (ps) | Run time | Peak memory |
|---|---|---|---|---|---|---|---|
| lx_voq_hist (one of 16) | 90b881d | 948 / 1,410 | 407 | +236.8 / +476.5 | +45.0 / +40.0 | 9 min | 1.7 GB |
| lx_slot | 90b881d | 2,002 / 3,336 | 711 | +331.0 / +795.8 | +42.5 / +38.3 | 10 min | 2.0 GB |
| lx_voq_bank (one of 8), with one register-file tile | 90b881d | 3,319 / 5,133 | 2,236 | +588.9 / +925.9 | +44.4 / +36.0 | 19 min | 4.0 GB |
| lx_csr | 664f70b | 6,054 / 9,230 | 1,900 | +332.5 / +525.2 | +49.5 / +38.2 | 57 min | 3.0 GB |
| lx_xcfg | 664f70b | 6,099 / 7,110 | 1,799 | +214.2 / +756.8 | +44.9 / +42.8 | 31 min | 4.1 GB |
| lx_merge (with the grant register) | a40c266 | 6,274 / 8,812 | 1,657 | +217.7 / +773.1 | +44.6 / +38.4 | 57 min | 7.4 GB |
| lx_cred | 664f70b | 10,598 / 14,730 | 3,052 | +477.8 / +877.0 | +66.7 / +37.8 | 48 min | 4.2 GB |
| lx_ucm | 90b881d | 13,234 / 16,385 | 3,175 | +133.2 / +735.1 | +50.6 / +39.2 | 113 min | 5.8 GB |
| lx_mcsel | a40c266 | 22,415 / 26,875 | 5,509 | +421.5 / +848.8 | +84.3 / +38.3 | 91 min | 7.5 GB |
| lx_mcib | 90b881d | 27,458 / 37,978 | 7,164 | +7.9 / +369.2 | +85.9 / +38.0 | 123 min | 9.2 GB |
| lx_ctx_port (one of 16) | 90b881d | 2,044 / 2,612 | 724 | +752.7 / +998.9 | +43.1 / +43.6 | 16 min | 2.0 GB |
| lx_crx_lane (one of 16) | 90b881d | 2,199 / 2,859 | 852 | +651.1 / +953.5 | +40.7 / +42.3 | 13 min | 2.1 GB |
| lx_crx | 50f3d35 | 36,229 / 49,210 | 11,040 | +543.5 / +903.7 | +86.6 / +37.0 | 124 min | 12.9 GB |

Every run in the table passes `scripts/pnr_check.py`, with every net routed, no router DRC or
antenna violation and no negative setup or hold slack at either corner. Every row except those
of 664f70b was run with `syn/config.mk` of commit a40c266, whose `repair_design` keeps a margin
of 20 % under the maximum slew and capacitance (SLEW_MARGIN and CAP_MARGIN). Without it lx_merge had
nine pins up to 6 % over the maximum slew of 320 ps after detailed routing, though none after
global routing, because the detailed routes load the nets more than the global-route estimate.
The rows of 664f70b ran before that margin and pass the slew, capacitance and fanout rule.
`syn/config.mk` sets 55 % utilization (40 % for lx_voq_bank, whose tile is taller than a
square core at 55 %), a placement density of 0.68, placement that is not timing driven and no
last-gasp repair.

lx_crx (36,229 cells) was laid out whole on the RTL of commit 50f3d35, whose design files equal
those of 90b881d. lx_ctx (33,260 cells in `make synth-unit-lx_ctx SYNTH_PORTS=16`) was started the
same way beside it and stopped in clock-tree synthesis. After the tree was built, hold repair
found 4,799 endpoints below the 40 ps margin (worst −170.1 ps at WC) and stopped when it reached
the resizer's limit on inserted buffers (RSZ-0060, 20 % of the instances) after 7,640 hold
buffers. The worst endpoint, bit 68 of the sequence echo of lx_ctx's own level, stayed at
−104.6 ps through the last 1,300 iterations. The failing paths run from input ports straight into
flops (that echo and the message entries of every port). The SDC gives each input a minimum delay
of 5 % of the period from the ideal clock edge, while after clock-tree synthesis the capturing
flop sees the insertion delay of the unit's own tree, so each such path must be padded by that
delay plus the margin. In the block the driving flops sit on the same tree. lx_crx needed 6,133
hold buffers for its 1,861 such endpoints and stayed within the limit. ORFS gives no setting for
the buffer limit, and a port budget that includes the insertion delay would change the SDC of
every row of the table, so neither was tried. lx_ctx_port, laid out alone, is clean, and
lx_ctx's own level (1,000 cells, 147.6 um2, with the shared grant ring, the timer and the start
strobes) is the part that has not been placed. lx_mcib meets setup at the slow corner with
+7.9 ps only.

#### 3.4.1 Flow speed

The runs of lx_merge, lx_ucm, lx_mcsel, lx_mcib and lx_crx above were made two at a time, each
pinned to four of the eight cores with `PNR_CORES=4`, with niced simulations on the same cores. The table
below gives wall and CPU minutes per 1,000 final cells for each step, read from the flow's step
logs.

| Step | lx_merge (8,812 cells), wall / CPU | lx_ucm (16,385), wall / CPU | lx_mcsel (26,875), wall / CPU | lx_mcib (37,978), wall / CPU | lx_crx (49,210), wall / CPU |
|---|---|---|---|---|---|
| Synthesis | 0.09 / 0.09 | 0.09 / 0.09 | 0.07 / 0.07 | 0.06 / 0.06 | 0.05 / 0.05 |
| Floorplan | 0.11 / 0.12 | 0.07 / 0.08 | 0.07 / 0.07 | 0.05 / 0.06 | 0.04 / 0.04 |
| Placement | 0.41 / 0.63 | 0.28 / 0.41 | 0.24 / 0.31 | 0.31 / 0.41 | 0.14 / 0.19 |
| CTS | 0.12 / 0.16 | 0.11 / 0.15 | 0.10 / 0.12 | 0.11 / 0.16 | 0.08 / 0.10 |
| Global route | 0.30 / 0.85 | 0.31 / 0.80 | 0.30 / 0.61 | 0.34 / 0.84 | 0.44 / 1.20 |
| Detailed route | 5.22 / 14.31 | 5.83 / 14.67 | 2.45 / 7.63 | 2.20 / 6.64 | 1.68 / 6.03 |
| Finish (fill, merge, report) | 0.16 / 0.17 | 0.20 / 0.23 | 0.15 / 0.17 | 0.17 / 0.19 | 0.09 / 0.11 |
| Whole run | 6.41 / 16.33 | 6.89 / 16.43 | 3.38 / 9.00 | 3.24 / 8.35 | 2.52 / 7.72 |

The routing demand of each unit and the speed that follows from it are given in the next table.

| Unit | Track usage after global routing | Violations after the first detailed-route pass | Router threads busy, of 4 | Cells an hour, whole run |
|---|---|---|---|---|
| lx_merge | 34.4 % | 5,027 | 2.74 | 9,360 |
| lx_ucm | 42.9 % | 9,148 | 2.52 | 8,710 |
| lx_mcsel | 27.3 % | 9,002 | 3.12 | 17,760 |
| lx_mcib | 23.7 % | 8,958 | 3.01 | 18,550 |
| lx_crx | 18.5 % | 8,676 | 3.58 | 23,800 |

Detailed routing sets the speed, with 68 % (lx_mcib) to 85 % (lx_ucm) of the wall time. Its CPU
time per cell follows the track usage of the unit. lx_mcsel and lx_mcib need 6.6 to 7.6 CPU
minutes per 1,000 cells, while the denser lx_merge and lx_ucm need about 14.5. The router keeps
2.5 to 3.1 of its four threads busy. Floorplan, placement, CTS and global routing together take
under 0.9 wall minutes per 1,000 cells, timing repair included.

The earlier runs of lx_csr, lx_xcfg and lx_merge, at 4.4 to 6.2 wall minutes per 1,000 cells,
had three threads on a machine at a load of 11 to 20 and got 1.2 to 2.5 cores in detailed
routing. The slowness came from those shared cores and from the routing demand of the dense
units, not from the repair settings or the iteration limit (the router is clean after five to
seven of its 64 iterations). With four cores of their own, the sparser units route at about
18,000 cells an hour and the dense ones at about 9,000, so a 30,000-cell unit takes about 1.7
hours on four cores. The sparsest unit, lx_crx at 18.5 % track usage, reached 23,800 cells an
hour with 3.6 router threads busy. The goal of about one hour for 30,000 cells is missed with four
cores. No
run had all eight cores, because two layouts ran side by side. `syn/config.mk` was not changed
for speed, and lower utilization and density (for example 45 % and 0.60), which would lower the
track usage of the dense units, were not run.

## 4 Known issues

This is not release 1.0. The release is held back by 64-port timing that is met only before
placement, the hazard of a CFG_LEAD rise under traffic, which can corrupt cells, and the layout of
lx_ctx at 16 ports, which stopped in clock-tree synthesis. The multicast target is missed as well.
Each is listed below.

Every known issue is one item of the list below, with its reason. The first three items are the
failing tests, which `dv/tests/cases/known_issues.list` also names, so that `make test` and
`make -C dv test-long` report them apart and do not fail on them.

- `mc_target_cell_delay_j8` fails, because the multicast target is missed. On the RTL at
  64/4/12 the mean cell delay at j = 8 is 1.21 times that of the model's pure WBA on the same
  arrivals over 3,000 slots, against the limit of 1.15. The study (`make -C dv study`) puts the
  ratio at 1.19 at pure WBA's 9.76 slots (load 0.748, WEIGHT_A 15, WEIGHT_F 1), and its grid over
  a / f (`make -C dv study-grid`) gives 1.19 to 1.41, lowest once a / f reaches four
  (specification, section 9.4).
- `mc_target_cell_delay_j8_long` fails for the same reason, with a ratio of 1.17 over
  20,000 slots on the RTL of commits 07928e3 and ebb07e4 (1.166 on the latter).
- `mc_target_hol_latency_j8` fails, because with HOL time alone (first HOL matching to retire)
  the mean never reaches ten slots at any load, so that reading of the target names no load.
- Timing at 64/4/12 is met before placement only. The linked top with every unit buffered by
  `repair_design` has no failing endpoint, but its worst path in lx_mcib has +54.6 ps with cell
  delays only, no wire parasitics and an ideal clock and reset, and no unit has been placed at
  64 ports.
- The ten-cycle build is timed at 64 ports only on the path of the pick and the merge, before
  placement (design review rows R12 to R14). `make synth-units-ten SYNTH_PORTS=64` links lx_mcib,
  lx_mcsel and lx_merge with no failing endpoint (worst +131.5 ps at 2,048 ps, cell delays only),
  but the other eight units are black boxes there, so paths between them and the path units are
  not timed at ten-cycle slots.
- The block is about 1.95 million cells at 64 ports by its units (`make synth-units`) and about
  222,000 cells at 16 ports (`make synth SYNTH_PORTS=16`), buffers included, against the estimate
  of about 700,000 cells at 64 ports in row R8 of the design review. The largest structures (the
  minimum trees and pairwise rank of lx_mcsel, the request flags of lx_voq, the grant message
  buffers of lx_ctx and the 64 x 64 masks of lx_ucm) were not reduced.
- lx_ctx (33,260 cells) is not laid out whole at 16/4/12. Its run of `make pnr PNR_UNITS=lx_ctx`
  stopped in clock-tree synthesis, because hold repair reached the resizer's limit on inserted
  buffers (RSZ-0060) after 7,640 hold buffers, with 4,799 failing endpoints at the start (worst
  −170.1 ps) and −104.6 ps left (section 3.4). This was the first attempt. Its sub-module
  lx_ctx_port is laid out clean, and lx_ctx's own level of 1,000 cells has not been placed.
- Layout (`make pnr`) runs at about 18,000 cells an hour on four cores for units of average
  density and about 9,000 for the dense lx_merge and lx_ucm (best 23,800, lx_crx), against the
  goal of about 30,000 cells an hour (one hour for a 30,000-cell unit). No run had all eight
  cores, and lower utilization and density were not run.
- A rise of CFG_LEAD by r cycles under traffic shortens the configuration word before it by r
  cycles, down to one (specification, section 12.1), so the crossbar can begin to switch in the
  last cycles of a data slot that carries cells. This goes against the requirement that the
  configuration be held through the guard time, and it can corrupt the cells sent at the end of
  that data slot. The block has no hardware guard, and the specification asks software to raise
  CFG_LEAD only while the crossbar is idle or in steps that leave the settling time it needs.
  `commit_every_cycle_slew_*` make such rises and check the shortened word against the model,
  but no test checks the guard time across a rise, because the requirements give no figure for
  it.
- The line cards of the harness time their requests from the grant words as they arrive, so every
  test uses a grant fiber of whole slots, and fibers with a fraction of a slot are not tested.
- Increments that a line card sends during the quiet slots after a reset are ignored and come
  back only through the refresh rotation, which takes up to PORTS x CLASSES slots.
- The VOQ bank proof and the CI proof of lx_mcsel run at four ports, below the shipped range.
  The lx_mcsel cover task runs at eight ports only. The eight-port lx_mcsel proof of
  `make formal-long` is undecided on the RTL with the stage strobes, because its base case ran past
  the limit of 3,600 s on a loaded machine (commit 664f70b). lx_voq_hist and the CRC check are
  outside the proofs. They are checked in simulation by the lx_voq and lx_crx testbenches and by
  the top-level tests (`make test`).
- Mutants m03, m08, m10 and m33 sit on lines whose text appears more than once in their files, so
  those rows are found by their line numbers alone, and an edit above them leaves them stale
  (`make mutants` then fails on the row).
- Mutant m06 is proved equivalent by a SymbiYosys miter, where the requirements name eqy or mcy.
  Its eqy form must leave the report, balance, credit and timebase registers of every output
  unmatched, and eqy's PDR engine had proved 61 of its 68 partitions after 7 minutes when it was
  stopped, while the miter proves it in about 35 s. The other four proved rows use eqy. The eqy
  proof of m36 shows lx_slot's distance output as 0 until the first running slot has loaded it,
  on the premise that lx_ctx reads it no earlier, which no proof checks.
- The two-core time of `.ci/run` was last measured on commit 5b8bffe (4,700 s on a loaded
  machine, section 6.1), before this release's four new tests, the two added lint and
  elaboration sets and the eqy proofs.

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
| `doc/` | specification, test plan and design review |
| `sw/lx_regs.h` | register header |
| `syn/` | ASAP7 flow configuration, constraints and the timing scripts of `make synth` and `make synth-units` |
| `model/` | Murphi model of the link protocol (`make model`, outside CI) |
| `formal/` | SymbiYosys proofs (`make formal`, `make formal-long`) and, under `formal/mutants/`, the mutant equivalence proofs (eqy files with their environments, and one SymbiYosys miter) |
| `scripts/` | lint waivers, the elaboration script and the mutant, coverage and layout-check scripts |
| `dv/scripts/` | SciPy match-size report |
| `.ci/` | `run`, the CI entry point |

## 6 Running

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

### 6.1 CI cost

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

On two cores the sum after comes to 50 minutes of CPU time per core, against 81 minutes before.
`.ci/run` was then timed restricted to two cores (`taskset -c 0,1`, clean clone, empty HOME), with
the other six cores of the machine running synthesis, layout and simulation, as the table below
shows. Every target passed in each of the three runs.

| Commit | Wall time | test | coverage | lint | mutants | elab | formal |
|---|---|---|---|---|---|---|---|
| 664f70b, before | 5,271 s | 4,906 s, 169 passed | 5,264 s | 5,104 s | 4,962 s, 25 killed, 5 proved | 1,837 s | 676 s, 10 passed |
| c14ae24, after | 3,138 s | 2,912 s, 175 passed | 3,133 s | 3,065 s | 2,150 s, 25 killed, 5 proved | 1,735 s | 726 s, 10 passed |
| 5b8bffe | 4,700 s | 4,500 s, 194 passed | 4,692 s | 4,618 s | 3,372 s, 25 killed, 5 proved | 2,886 s | 988 s, 10 passed |

The targets run side by side, so each time is that target's own span within the run. The run
of commit 5b8bffe, which adds the 16/4/12 build set and 19 tests, shared its two cores with two
layouts on all eight cores and was paused for nine minutes while memory was short, so its times
are not comparable with the two rows above it. The run of
commit 8c8c10f on a more heavily loaded machine had taken 6,480 s.

On all eight cores (clean clone, empty HOME) `.ci/run` of commit 90198e4 passed every target in
1,290 s, under the half hour that the requirements aim at. `make synth` and `make netlist-sim`
shared four of the cores for most of that time. The spans of the targets are given in the table
below.

| Commit | Wall time | test | coverage | lint | mutants | elab | formal |
|---|---|---|---|---|---|---|---|
| 90198e4, eight cores | 1,290 s | 1,286 s, 198 passed | 1,275 s | 1,139 s | 1,154 s, 25 killed, 5 proved | 980 s | 224 s, 10 passed |
