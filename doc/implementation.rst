==============================================
Landler-XBS Crossbar Scheduler: Implementation
==============================================

1 Flow
======

The block is synthesized, timed and laid out with the OpenROAD flow scripts on ASAP7. Every run
takes the one flow configuration ``syn/config.mk`` and the one SDC ``syn/constraints.sdc``. Setup
is timed at the slow corner (WC) at 585.9375 MHz, or at 488.28 MHz in a build with ten-cycle
slots, so that its slot also lasts 20.48 ns. None of these runs is part of CI. The make targets
and what each of them builds are listed in the table below.

=======================================  =======  ===========================================
Target                                   Build    Scope
=======================================  =======  ===========================================
``make synth``                           any      whole top, flat, timed before placement
``make synth-units``                     64/4/12  every unit alone, linked under lx_top
``make synth-units-ten SYNTH_PORTS=64``  64/4/10  lx_mcib, lx_mcsel and lx_merge, linked
``make pnr``                             16/4/12  every unit laid out alone, lx_voq also at 8/3/12
``make netlist-sim``                     any      the gate netlist that ``make synth`` leaves
=======================================  =======  ===========================================

Timing before placement is done by ``syn/synth_timing.tcl`` and ``syn/link_timing.tcl`` with
cell delays only. Each netlist is first given port buffers and is then buffered and sized by the
pre-placement pass of ``repair_design`` for the SDC's limit of 32 loads per net, pin capacitance
and slew. The units are not placed first, because a floorplan and global placement of lx_mcib
alone took 13 minutes at 16 ports and the OpenSTA link reads netlists without parasitics. The
reset nets are left unbuffered and ideal, because their tree is built at placement.

2 Wire Allowance
================

Timing before placement sees cell delays only. ``make synth``, ``make synth-units`` and
``make synth-units-ten`` therefore hold back 15 % of the period as setup clock uncertainty for
wires and clock skew, at every slot length. Each sets LX_WIRE_ALLOWANCE, on which the SDC applies
it. Layout runs time real wires and a real clock tree and keep their own figures without it. Hold
is not changed. The setup uncertainty of each run is given in the table below.

===========================================  ===========  ======================
Run                                          Period (ps)  Setup uncertainty (ps)
===========================================  ===========  ======================
``make synth`` at S = 11 to 16               1,706.67     256
``make synth-units`` at S = 11 to 16         1,706.67     256
``make synth-units-ten``, any run at S = 10  2,048        307.2
``make pnr``                                 1,706.67     0
===========================================  ===========  ======================

The figures of sections 3, 4 and 5 are measured with the allowance. Before the allowance the linked top at 64/4/12 had its worst slacks in lx_mcib (+54.6 ps),
lx_mcsel (+128.7 ps) and lx_ucm (+150.2 ps), all below 256 ps. Those paths were fixed in the RTL
(section 3.2), without any change to the clock or a timing exception.

3 Whole Top at 64/4/12 by Units
===============================

``make synth-units`` synthesizes every unit alone from the same config and SDC, buffers and sizes
it alone, synthesizes lx_top's own logic with the units as black boxes, links the netlists under
lx_top and times them as one in OpenSTA. Every path between units therefore sees its real drivers
and loads. Each unit's netlists carry a key made of the build, the unit's own sources, the shared
sources (lx_pkg and the wrappers) and the flow files, and a unit whose key is unchanged is reused.

3.1 Results
-----------

The run below is that of the target on the release RTL of commit 735f1ec, with the allowance of
section 2, from a clean build folder on a machine of eight cores. Every unit was synthesized and
sized again, because the rename of lx_pkg and the SDC of section 6.1 changed every key. The units
took about 30 minutes with seven jobs, lx_mcsel last, and the link and its timing about four
minutes when run again with every unit reused. The figures are those of ``syn/units_report.py``,
which states the allowance of the link as read back from the timer (256.0 ps). An earlier link, on the RTL of commit 8560210 and the
SDC before section 6.1, had its worst path at +10.8 ps, from the input-mask copies then kept in
lx_cred into the unicast grants of lx_ucm.

The whole top links with no failing endpoint at the slow corner. The ten worst paths, all at
+3.6 ps, run inside lx_ucm from the match valid copies through one grant iteration into the grant
flops. Reset recovery is +1,368.3 ps and removal +47.8 ps from the reset synchronizer with an
ideal reset net, which is the only net left over the limit of 32 loads (152,445 loads). Only
``rst_n`` into the synchronizer is a false path.

The size of each unit is given in the table below. The row of the whole top gives the buffers of
both kinds together.

===============================  =========  ============  =========================  =======  ======
Unit at 64/4/12                  Cells      Port buffers  ``repair_design`` buffers  Flops    Macros
===============================  =========  ============  =========================  =======  ======
lx_mcsel                         415,938    8,656         32,527                     12,235   0
lx_voq                           379,644    20,688        22,729                     68,051   32
lx_mcib                          303,638    18,959        17,928                     33,904   0
lx_ctx                           300,822    12,570        19,891                     47,919   0
lx_ucm                           276,843    17,991        15,966                     8,852    0
lx_crx                           214,381    12,575        13,054                     43,132   0
lx_merge                         86,730     10,227        6,542                      5,499    0
lx_cred                          44,956     1,666         2,747                      5,475    0
lx_xcfg                          38,160     601           2,985                      4,625    0
lx_csr                           16,067     1,762         736                        2,392    0
lx_slot                          6,635      872           255                        905      0
lx_top glue, reset synchronizer  5                                                   2        0
Whole top                        2,083,819  241,927                                  232,991  32
===============================  =========  ============  =========================  =======  ======

The worst endpoint in each unit, from any start, is given in the table below, both with the
allowance. "Alone" is register to register in the unit's own sizing run, without the port
budgets.

===============================  ================  =================  ==========================================
Unit at 64/4/12                  Slack alone (ps)  Slack linked (ps)  Worst path linked
===============================  ================  =================  ==========================================
lx_mcsel                         +213.8            +213.8             pair sums to threshold
lx_voq                           +368.6            +368.6             register-file read to nonzero flag
lx_mcib                          +269.9            +269.9             announce queue to missing-output count
lx_ctx                           +654.0            +526.3             final matching of lx_merge to message
                                                                      entry
lx_ucm                           +3.6              +3.6               match valid copy to unicast grant
lx_crx                           +656.0            +477.6             running of lx_slot to the QUIET_SLOTS
                                                                      copy
lx_merge                         +314.8            +164.9             start of lx_slot to the reserved data
                                                                      slot
lx_cred                          +452.3            +339.2             final matching to credit
lx_xcfg                          +263.3            +103.8             data slot of lx_slot to parity
lx_csr                           +223.5            +223.5             event counter carry
lx_slot                          +726.7            +291.5             running to configuration prelaunch
lx_top glue, reset synchronizer                    +1,311.9           synchronizer
Whole top                                          none fails
===============================  ================  =================  ==========================================

The whole top exceeds the cell estimate of row R8 of the Landler-XBS Crossbar Scheduler Design
Review, because the largest structures (the minimum trees and pairwise rank of lx_mcsel, the
request flags of lx_voq, the grant message buffers of lx_ctx and the 64 x 64 masks of lx_ucm) were
not reduced. Earlier links had 1,954,596 cells with buffers (commit cfbabd9) and 2,081,414 cells
(commit 8560210). With the input-mask copies and their capture strobes, lx_ucm gained 520 flops
and lx_cred lost 448. The worst path of the link is now inside lx_ucm, whose layout at 16/4/12
meets timing (section 12).

3.2 Paths fixed for the allowance
---------------------------------

The first runs with the allowance found the failing endpoints listed in the table below. Each was
fixed in the RTL, with no cycle at the ports of lx_top moved, the latency kept at three slots and
the unicast iterations kept at floor((S − 3)/2). Each unit was timed alone with
``make size-unit-UNIT SYNTH_PORTS=64`` (or ``make timing-unit-UNIT``) before and after its change.

==========  =======================================  ====================  =================================================
Unit        Path                                     Before the fix        Fix
==========  =======================================  ====================  =================================================
lx_mcib     HOL cell to weight and request row (c1)  −201.4 ps, 5,312      missing-output count formed at c0 beside the
                                                     endpoints with the    residue update and carried with queued cells, so
                                                     port budgets          c1 holds one narrow product and an add
lx_mcsel    effective ranks to threshold (c6)        −127.3 ps, 43         pair sums registered at c5 and counted against
                                                     endpoints             128 − j, threshold copied per group of eight
                                                                           inputs, valid flags taken at c2
lx_ucm      grant source to unicast match            −105.8 ps, 286        grants registered one-hot per output, requests
                                                     endpoints             masked by their pointer before the class select,
                                                                           match-valid copies per group of arbiters
lx_cred to  input mask to unicast grant              −11.0 ps, 420         lx_cred keeps one copy of the input mask for each
lx_ucm                                               endpoints in the      group of eight grant arbiters
                                                     link
==========  =======================================  ====================  =================================================

The last fix came from the first full link with the allowance (commit 600971a), in which the
single mask flop of each input reached all 256 class requests of the grant arbiters through three
buffer levels. That path still has the worst slack of the link (section 3.1), the thinnest margin
of the block. The fixes of this section added about 127,000 cells, most of them in lx_ucm and
lx_mcib.

4 Ten-Cycle Path at 64/4/10
===========================

In a build with ten-cycle slots the final pick of lx_mcsel and the merge share c8, a cycle of
2,048 ps. ``make synth-units-ten SYNTH_PORTS=64`` synthesizes and sizes lx_mcib, lx_mcsel and
lx_merge alone at 64/4/10 and links them under lx_top, with the allowance of section 2
(307.2 ps). The other eight units (lx_voq, lx_ctx, lx_ucm, lx_crx, lx_cred, lx_xcfg, lx_csr and
lx_slot) are black boxes, so paths to and from them are not timed in this build. The runs below
were made by the target itself (``make -j3``) on a machine of eight cores, the first beside
simulation builds and the other two beside ``.ci/run``. The figures are those of
``syn/units_report.py``.

The three runs are given in the table below. In the first, every one of the ten worst paths ran
from a request flop of lx_mcib (input 3) through the OPI window, the 64-bit lowest-set search and
the select of lx_mcsel and the merge into the final matching flops of lx_merge, about 1,000 ps in
lx_mcsel and 800 ps in lx_merge. The first change registers the round-robin search on the OPI
window at the end of c7, with its one-hot candidate and a flag for a requester after the OPI, so
c8 keeps only the select between that candidate and the early pick, and the merge. In the second
run the c8 path passed, and the failing paths ran in c7 from the window rank flops of the
threshold stage through the lookup of T per input (about 340 ps), the prefix over the one-hot OPI
(about 610 ps), the AND with the request column and the 64-input OR into the requester-after flag
of every output. The second change registers the valid requester of each rank at c6 beside the
threshold, so c7 starts at flops with the select of the holder of T and the decode of its index
into the window (Landler-XBS Crossbar Scheduler Interface Specification, section 19.2). In the third
run no endpoint fails. ``make equiv EQUIV_REF=2c3cd08`` at 16/4/12 and 16/4/11, with the names
that moved paired by ``dv/tests/cases/equiv_lx_mcsel_window.map``, proves lx_mcsel unchanged for
S ≥ 11, and lx_merge has not changed since the first change.

==========  ====================  ===========  =================  ======================================
RTL commit  Change                Worst slack  Failing endpoints  Worst path
==========  ====================  ===========  =================  ======================================
523d596     none                  −99.5 ps     693                request flop of lx_mcib, pick of
                                                                  lx_mcsel, merge, ``merge_all_in_grant``
b5065ee     search at c7          −57.8 ps     221                window rank copy to
                                                                  ``requester_after_q`` in lx_mcsel
fa8a99d     holder of each rank   +361.1 ps    0                  ``threshold_q`` to
            at c6                                                 ``requester_after_q`` in lx_mcsel
==========  ====================  ===========  =================  ======================================

The units of the third run are listed in the table below, with the worst endpoint in each unit
from any start. The row of the link gives the buffers of both kinds together. Reset recovery is
+1,658.4 ps and removal +47.8 ps from the reset synchronizer with an ideal reset net, which is
the only net over the limit of 32 loads (51,731 loads). The run took 84 minutes.

===============================  =======  ============  =========================  ======  ================  =================
Unit at 64/4/10                  Cells    Port buffers  ``repair_design`` buffers  Flops   Slack alone (ps)  Slack linked (ps)
===============================  =======  ============  =========================  ======  ================  =================
lx_mcsel                         436,607  8,669         36,023                     11,793  +361.1            +361.1
lx_mcib                          303,638  18,959        17,928                     33,904  +560.0            +560.0
lx_merge                         121,792  14,938        4,355                      6,026   +413.5            +413.5
lx_top glue, reset synchronizer  5                                                 2                         +1,602.1
Linked                           862,042  100,872                                  51,725                    0 failing
===============================  =======  ============  =========================  ======  ================  =================

The ten-cycle build meets 488.28 MHz at 64/4/10 before placement, with the allowance, after two
changes to the RTL. It is not laid out, and the eight black-box units are not timed at S = 10.

5 Whole Top at 16/4/12
======================

``make synth SYNTH_PORTS=16`` synthesizes the whole top flat and times it with the allowance of
section 2. The run on the release RTL of commit 735f1ec, made in a clean build folder beside two
layouts, is summed up in the table below.

=========================  =================================================
Quantity                   Value
=========================  =================================================
Cells as synthesized       211,001
Port buffers               1,212
``repair_design`` buffers  15,133
Cells after buffering      227,346
Flops                      30,695
Register-file tiles        8 (one 128 x 64 tile for each VOQ bank)
Setup allowance            256 ps
Worst setup slack          +229.0 ps, missing-output count to request in lx_mcib
Reset recovery / removal   +1,381.4 ps / +38.0 ps, reset net ideal
Failing endpoints          none
Yosys run time             7.4 minutes, peak 0.9 GB
=========================  =================================================

Every array over 1,024 bits maps to register-file tiles. The worst endpoints of the other units
are in lx_csr (+290.6 ps, from the APB address into an event counter) and lx_slot (+346.0 ps,
from its running flop to the configuration prelaunch flop). lx_mcib is unchanged by the release
(section 6.4), but its worst path came out 83 ps tighter than in the run of commit d55752a, whose
worst path ran from lx_slot to the parity of lx_xcfg at +312.4 ps, because the flat synthesis
maps the renamed top differently. On commit 90198e4, before the allowance and the release changes,
the same run gave 221,658 cells, 29,489 flops and a worst slack of +424.6 ps in lx_mcib.

6 Layout at 16/4/12
===================

6.1 Method
----------

``make pnr`` takes each unit at 16/4/12 through the flow from the one config and SDC. A unit of
at most 40,000 cells after synthesis is laid out whole. lx_voq (41,028 cells) is above that, so
it is laid out by its bank (lx_voq_bank, with its register-file tile) and its input history
(lx_voq_hist) at 16/4/12, and then whole at the reduced build 8/3/12 (35,370 cells), so that its
own level (the RAM clear and the history strobes) and the wiring between its parts are laid out
as well. At 8/4/12 it has 42,240 cells, because at eight ports the bank RAM is under the
1,024 bits that map to a tile and is built of flops. lx_rst_sync, the reset synchronizer and the
only logic of lx_top's own level, is laid out with the units in a fixed core of 10 um by 10 um,
because a core sized by utilization would be narrower than one of its cells. The reduced build
is set by PNR_REDUCED_UNITS, PNR_REDUCED_PORTS and PNR_REDUCED_CLASSES. The layout of
lx_voq at 8/3/12 on commit b5c6ec4 is clean, with +48.0 ps of setup at WC and +33.7 ps of hold at
BC. After global routing it had −0.5 ps, on a path from the input ``slot_all_timebase`` through
the refresh compare of one lx_voq_hist into the read register of the flop RAM of a bank, which the
split layouts time only against the port budgets of each part.

Every run is checked by ``scripts/pnr_check.py``, which fails on a missing report, an unparsed
line or any miss, a pin over the maximum slew or capacitance and a net over the maximum fanout
included. Setup and hold are checked at the slow (WC) and the fast (BC) corner at 585.9375 MHz,
with separate minimum and maximum delays on every port. The fast library times the XOR, XNOR and
half-adder cells with arcs that the slow library lacks (OpenSTA warning STA-1111), so at BC these
cells keep a delay up to 26 ps longer than their own and hold slack reads high. The check
therefore asks for 30 ps of hold at BC, and the flow repairs hold to 40 ps.

Every port keeps the budgets of the table below. In the block the flops of the neighbouring
units sit on the same tree as the unit's own, so layout runs time each port delay from the clock
as it arrives at one register of the unit (``-reference_pin``, the clock pin in the middle of the
sorted register names). That arrival follows the tree at each corner and with each parasitic
estimate, and it is zero while the clock is still ideal. ``make synth`` and ``make synth-units``
keep every clock ideal and time the ports from the clock edge.

===============  ==================================================
Port delay       Value
===============  ==================================================
Input, maximum   30 % of the period (512.0 ps)
Input, minimum   20 ps
Output, maximum  30 % of the period (512.0 ps)
Output, minimum  −20 ps, a 20 ps hold time at the receiving flop
Output load      4.0 fF, 20 um of signal wire and one BUFx2 input
===============  ==================================================

Every output is held to change no earlier than 20 ps after the clock, and every input is timed
for hold as if it changed that early, so the minimum budgets of two units that face each other
meet. The output load stands for the wire to the neighbouring unit, at the platform's 0.173 fF/um,
and every input is driven by a BUFx2.

Two ways of giving a virtual clock the insertion delay of the tree were tried first and failed,
as the table below shows. One source latency for every unit, 180 ps, lay between the BC
insertion delays of the two largest trees read after the clock-tree step (lx_mcib 147.4 to
184.3 ps and lx_crx 186.3 to 216.6 ps, on commit 4802166). The small units, whose own trees are
much faster, then had to pad every output for hold at BC. A latency taken for each unit from its
own tree after CTS followed the placement estimate of the tree, which came out 7 to 55 ps slower
at BC than the routed tree, so the outputs were padded too little. Both could give only one
latency for the two corners, while the tree is 1.5 to 2 times slower at WC than at BC.

=============================  ===========  ===============================================
Port clock                     Unit         Result
=============================  ===========  ===============================================
180 ps for every unit          lx_voq_hist  24.1 ps of hold at BC, against 30 ps asked for
180 ps for every unit          lx_slot      stopped in CTS at the resizer's buffer limit
                                            (RSZ-0060) after 608 hold buffers, 188
                                            endpoints failing by up to 74.8 ps
own tree after CTS, at BC      lx_voq_hist  clean, latency 61.9 ps
own tree after CTS, at BC      lx_slot      clean, latency 72.1 ps
own tree after CTS, at BC      lx_ucm       setup −9.7 ps at WC (an input into the grant
                                            arbiters), 28.4 ps of hold at BC (an output)
own tree after CTS, at BC      lx_ctx       1.5 ps of hold at BC (an output), every net
                                            routed, 335 hold buffers in CTS against 7,766
                                            with ideal port clocks
=============================  ===========  ===============================================

The runs of the table ran on commits 7cd88de and ea88bcd. ``scripts/pnr_check.py`` fails a run
whose final SDC leaves a port delay without the reference pin, and prints the insertion delay of
the finished tree at both corners. It also fails a run in which any port of the unit lacks one of
its budgets in the final SDC (a minimum and a maximum delay, and a driving cell or input
transition at an input or a load at an output), or in which the minimum input delay differs from
the negated minimum output delay. The runs of sections 6.2 and 6.5, and those of section 12 on
commits before ab9f9a1, were checked before this rule was added.

``syn/config.mk`` sets 55 % utilization (40 % for lx_voq_bank, whose tile is taller than a
square core at 55 %, and 46 % for lx_ucm, whose 3,465 pins at 16/4/12 need more edge than a square
core at 50 % gives at two tracks a pin), a placement density of 0.68, placement that is not timing driven and no
last-gasp repair. From commit a40c266 on, ``repair_design`` keeps a margin of 20 % under the
maximum slew and capacitance (SLEW_MARGIN and CAP_MARGIN). Without it lx_merge had nine pins up
to 6 % over the maximum slew of 320 ps after detailed routing, though none after global routing,
because the detailed routes load the nets more than the global-route estimate.

6.2 Results
-----------

The runs on the release RTL are listed in the table below. They took the port budgets of
section 6.1 with a minimum input delay of 85.3 ps (5 % of the period) and no output load, so their
hold figures at the inputs count 65.3 ps of arrival that the outputs of other units do not
promise. The units laid out again with the current budgets are given in section 12.
Run time is the sum of the flow's step logs, synthesis included, and the hold buffers are those
that the flow inserted after CTS and after global routing.

==================================  ================  =========  ===============  =============  ==============  =======  ========  =======  =====
Unit at 16/4/12                     Cells, synthesis  Die (um2)  Setup WC / BC    Hold WC / BC   BC insertion    Hold     Run time  Peak     Check
                                    / final                      (ps)             (ps)           (ps)            buffers            memory
==================================  ================  =========  ===============  =============  ==============  =======  ========  =======  =====
lx_crx                              36,354 / 43,819   11,206     +573.9 / +888.7  +67.3 / +34.2  125.5 to 149.1  527      59 min    11.6 GB  clean
lx_mcib                             34,002 / 42,571   8,889      +49.1 / +393.4   +82.6 / +37.1  106.2 to 133.9  1,146    54 min    10.8 GB  clean
lx_ctx                              33,784 / 39,024   9,492      +588.8 / +898.7  +95.9 / +34.3  107.5 to 133.4  201      47 min    10.9 GB  clean
lx_mcsel                            23,091 / 27,268   5,641      +364.5 / +793.9  +84.1 / +36.6  88.9 to 108.0   362      35 min    7.6 GB   clean
lx_ucm                              14,103 / 17,338   3,502      +3.1 / +653.8    +84.4 / +35.8  85.3 to 98.3    16       51 min    9.5 GB   clean
lx_cred                             10,631 / 13,559   3,070      +244.0 / +621.7  +76.6 / +35.7  68.7 to 83.8    232      19 min    4.6 GB   clean
lx_csr                              7,544 / 8,735     2,056      +31.9 / +381.4   +75.7 / +39.3  68.2 to 79.0    25       9 min     3.7 GB   clean
lx_merge (with the grant register)  5,913 / 8,188     1,636      +138.2 / +715.6  +77.9 / +36.0  68.4 to 81.8    167      48 min    6.2 GB   clean
lx_xcfg                             6,099 / 6,897     1,799      +53.1 / +668.5   +69.1 / +38.6  72.2 to 84.2    2        10 min    3.1 GB   clean
lx_voq_bank (one of 8)              3,898 / 4,786     2,236      +464.2 / +858.9  +72.4 / +36.1  71.3 to 90.4    136      6 min     2.8 GB   clean
lx_slot                             2,210 / 3,088     755        +480.3 / +871.0  +77.6 / +36.9  59.7 to 68.2    15       4 min     2.2 GB   clean
==================================  ================  =========  ===============  =============  ==============  =======  ========  =======  =====

Every row passes ``scripts/pnr_check.py``. lx_crx, lx_mcsel, lx_ucm, lx_cred and lx_slot were laid
out on commit 735f1ec, two runs at a time on four cores each beside lighter simulation and
synthesis jobs, because the release changed their logic (section 6.3). The other rows ran on
commits fbc8faa and 105d954, whose design files and SDC are the same, and ``make equiv`` shows each
of those units unchanged since then (section 6.4). lx_voq_hist was run clean on commit da150bd,
whose design files and SDC are also the same (setup +259.5 / +488.0 ps, hold +82.5 / +38.3 ps,
2.8 minutes), but its build was not kept, so it has no row. lx_ucm keeps the least setup margin at
WC, and lx_csr the next least.

6.3 Release Changes
-------------------

lx_ucm missed setup at WC in two attempts on the RTL before the release. The second, with the
final port budgets, failed by 36.1 ps on four endpoints (TNS −43.9 ps), every one on a path from
the input port that carried the mask-copy flops of lx_cred through the first grant and accept
iteration. The SDC leaves only 70 % of the cycle to such an input, although in the block it comes
straight from flops. The copies therefore moved into lx_ucm, which loads them from the next value
of the mask that lx_cred gives (``cred_ucm_in_mask_next``, an AND of three flops), so the port path
now ends at a flop and the path from the copies to the grants stays inside the unit. No cycle at
the ports of lx_top moved. lx_ucm then met timing at WC by +3.1 ps, and lx_cred shrank by the
copies.

The other changes of the release are a rename of abbreviated identifiers of lx_pkg, flop names
with a stage suffix in lx_mcsel, named widths in lx_csr, lx_xcfg and lx_ram_1r1w, and comments.
Three units changed logic as well and were laid out again. lx_crx_lane resets four flops that steer
its message checks, lx_slot keeps copies of only the configuration fields that it reads, and
lx_mcsel no longer limits MC_J, which lx_csr already limits.

6.4 Equivalence of the Kept Rows
--------------------------------

``make equiv EQUIV_REF=COMMIT`` reads each unit from the RTL of a commit and from the working tree
at 16/4/12, with the defines, slang options and macro black boxes of the flow, and proves the two
equal with the Yosys passes ``equiv_make``, ``equiv_simple`` and ``equiv_induct``. Internal wires
that differ only by a ``_q`` suffix are paired before the proof. A unit that is not proved gets a
bounded search for a counterexample, and only a proved unit passes. On the RTL of commit 735f1ec
against that of 6ff2771, whose design files equal those of fbc8faa, the target proved every
equivalence of lx_voq_hist (213), lx_voq_bank (1,498), lx_csr (3,755), lx_xcfg (1,461), lx_merge
(3,032), lx_mcib (14,056) and lx_ctx (12,782) in 91 s on three jobs. lx_mcsel and lx_crx were not
proved, as their logic changed (section 6.3).

After its layout, lx_slot took the fields of its configuration copy through one function instead
of two lists. ``make equiv EQUIV_REF=735f1ec`` proved lx_slot unchanged (831 of 831), so its row
of section 6.2 stands.

6.5 Earlier Runs
----------------

The layouts of the RTL before the release changes, with every port timed from the ideal clock
edge, are listed in the table below. They no longer count for the release, because the port
budgets and most units have changed since. Run time is the sum of the flow's step logs,
synthesis included. Every row except those of commit 664f70b was run with ``syn/config.mk`` of
commit a40c266. The rows of 664f70b ran before the slew and capacitance margin and pass the slew,
capacitance and fanout rule as well.

=====================================  ==========  ================  =========  ===============  =============  ========  ===========
Unit at 16/4/12                        RTL commit  Cells, synthesis  Die (um2)  Setup WC / BC    Hold WC / BC   Run time  Peak memory
                                                   / final                      (ps)             (ps)
=====================================  ==========  ================  =========  ===============  =============  ========  ===========
lx_voq_hist (one of 16)                90b881d     948 / 1,410       407        +236.8 / +476.5  +45.0 / +40.0  9 min     1.7 GB
lx_slot                                90b881d     2,002 / 3,336     711        +331.0 / +795.8  +42.5 / +38.3  10 min    2.0 GB
lx_voq_bank (one of 8), with its tile  90b881d     3,319 / 5,133     2,236      +588.9 / +925.9  +44.4 / +36.0  19 min    4.0 GB
lx_csr                                 664f70b     6,054 / 9,230     1,900      +332.5 / +525.2  +49.5 / +38.2  57 min    3.0 GB
lx_xcfg                                664f70b     6,099 / 7,110     1,799      +214.2 / +756.8  +44.9 / +42.8  31 min    4.1 GB
lx_merge (with the grant register)     a40c266     6,274 / 8,812     1,657      +217.7 / +773.1  +44.6 / +38.4  57 min    7.4 GB
lx_cred                                664f70b     10,598 / 14,730   3,052      +477.8 / +877.0  +66.7 / +37.8  48 min    4.2 GB
lx_ucm                                 90b881d     13,234 / 16,385   3,175      +133.2 / +735.1  +50.6 / +39.2  113 min   5.8 GB
lx_mcsel                               a40c266     22,415 / 26,875   5,509      +421.5 / +848.8  +84.3 / +38.3  91 min    7.5 GB
lx_mcib                                90b881d     27,458 / 37,978   7,164      +7.9 / +369.2    +85.9 / +38.0  123 min   9.2 GB
lx_ctx_port (one of 16)                90b881d     2,044 / 2,612     724        +752.7 / +998.9  +43.1 / +43.6  16 min    2.0 GB
lx_crx_lane (one of 16)                90b881d     2,199 / 2,859     852        +651.1 / +953.5  +40.7 / +42.3  13 min    2.1 GB
lx_crx                                 50f3d35     36,229 / 49,210   11,040     +543.5 / +903.7  +86.6 / +37.0  124 min   12.9 GB
=====================================  ==========  ================  =========  ===============  =============  ========  ===========

Every run in the table passes ``scripts/pnr_check.py``, with every net routed, no router DRC or
antenna violation and no negative setup or hold slack at either corner. lx_mcib meets setup at
the slow corner with +7.9 ps only. lx_crx was laid out whole on the RTL of commit 50f3d35, whose
design files equal those of 90b881d.

Later commits tidy the design files without changing the logic of the top. A Yosys equivalence
check of each changed unit against its form at 50f3d35, at 8/1/10 and 13/2/11, found lx_csr
(without its unused csr_all_cfg port), lx_ctx, lx_ctx_port, lx_crx, lx_crx_lane, lx_mcib,
lx_mcsel, lx_ucm, lx_voq and lx_xcfg equal. lx_slot and lx_merge dropped limits that lx_csr
already applies, so they are equal only behind the limits of lx_csr, and their layouts would lose
those few cells. lx_cred changed only in comments and lint waivers. No layout was run again.

7 Flow Speed
============

The runs of lx_merge, lx_ucm, lx_mcsel, lx_mcib and lx_crx in section 6.5 were made two at a
time, each pinned to four of the eight cores with ``PNR_CORES=4``, with niced simulations on the
same cores. The table below gives the wall and CPU minutes per 1,000 final cells of each step,
read from the flow's step logs.

============================  ============  ============  ============  ============  ============
Step, wall / CPU              lx_merge      lx_ucm        lx_mcsel      lx_mcib       lx_crx
                              8,812 cells   16,385 cells  26,875 cells  37,978 cells  49,210 cells
============================  ============  ============  ============  ============  ============
Synthesis                     0.09 / 0.09   0.09 / 0.09   0.07 / 0.07   0.06 / 0.06   0.05 / 0.05
Floorplan                     0.11 / 0.12   0.07 / 0.08   0.07 / 0.07   0.05 / 0.06   0.04 / 0.04
Placement                     0.41 / 0.63   0.28 / 0.41   0.24 / 0.31   0.31 / 0.41   0.14 / 0.19
CTS                           0.12 / 0.16   0.11 / 0.15   0.10 / 0.12   0.11 / 0.16   0.08 / 0.10
Global route                  0.30 / 0.85   0.31 / 0.80   0.30 / 0.61   0.34 / 0.84   0.44 / 1.20
Detailed route                5.22 / 14.31  5.83 / 14.67  2.45 / 7.63   2.20 / 6.64   1.68 / 6.03
Finish (fill, merge, report)  0.16 / 0.17   0.20 / 0.23   0.15 / 0.17   0.17 / 0.19   0.09 / 0.11
Whole run                     6.41 / 16.33  6.89 / 16.43  3.38 / 9.00   3.24 / 8.35   2.52 / 7.72
============================  ============  ============  ============  ============  ============

The routing demand of each unit and the speed that follows from it are given in the table below.

========  ========================  ==========================  ====================  ==============
Unit      Track usage after global  Violations after the first  Router threads busy,  Cells an hour,
          routing                   detailed-route pass         of 4                  whole run
========  ========================  ==========================  ====================  ==============
lx_merge  34.4 %                    5,027                       2.74                  9,360
lx_ucm    42.9 %                    9,148                       2.52                  8,710
lx_mcsel  27.3 %                    9,002                       3.12                  17,760
lx_mcib   23.7 %                    8,958                       3.01                  18,550
lx_crx    18.5 %                    8,676                       3.58                  23,800
========  ========================  ==========================  ====================  ==============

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
18,000 cells an hour and the dense ones at about 9,000, so a 30,000-cell unit takes about
1.7 hours on four cores. The sparsest unit, lx_crx at 18.5 % track usage, reached 23,800 cells
an hour with 3.6 router threads busy. The goal of about one hour for 30,000 cells is missed with
four cores. No run had all eight cores, because two layouts ran side by side. ``syn/config.mk``
was not changed for speed, and lower utilization and density (for example 45 % and 0.60), which
would lower the track usage of the dense units, were not run.

The runs of commit fbc8faa in section 6.2 were made the same way, two at a time on four cores
each, with no other load beyond short timing scripts. They are two to three times faster. lx_ctx
took 47.2 minutes for 39,024 final cells (49,600 cells an hour), and on the RTL of that commit
lx_crx took 45.5 minutes for 42,090 (55,500 an hour), lx_mcib 53.7 minutes for 42,571 (47,600 an
hour) and the dense lx_ucm 28.5 minutes for 16,604 (35,000 an hour), so the goal of one hour for
30,000 cells is met by these units. The runs of commit 735f1ec shared the machine with simulation,
a 16-port synthesis and equivalence checks, and took longer (lx_crx 58.8 minutes for 43,819 cells,
lx_ucm 51.1 minutes for 17,338). The runs of section 6.5 carried thousands more hold buffers on
the input paths than the port budgets of section 6.1 leave. The step times of the new runs were
not broken down as in the tables above.

8 Gate Netlist Checks
=====================

``make netlist-sim`` runs the reset check from X in Icarus and two top-level tests on the netlist
that ``make synth`` leaves, one in normal mode and, where S ≥ 12, one in speedup-two mode. Its method and results are given in section 6 of the Landler-XBS
Crossbar Scheduler Test Plan.

9 CI Cost
=========

9.1 Build Changes
-----------------

Most of the CPU time of CI goes to the C++ compiles of the Verilated harness, above all at
64 ports. Four changes make CI cheaper without dropping a build set, test, proof, mutant or
coverage set, and without changing what a check compares.

- Verilator cuts every generated function at 2,000 statements (``--output-split-cfuncs``) in the
  harness and coverage builds, because the time and memory of the compiler grow faster than the
  size of a function. The 64/4/12 harness then compiles in 895 CPU seconds instead of 3,072, with
  1.8 GB per compile job instead of 5.2 GB (``make -C dv build`` at 64/4/12, two jobs). Its
  19 tests ran 470 s against 475 s and gave the same output digests (each run by
  ``dv/tb/run_test.sh``, as ``make test`` runs it).
- The harness builds of ``make test``, ``make coverage`` and ``make mutants`` share one ccache
  under ``build/ccache``. Only one harness file takes the build set, so the other twelve and the
  Verilator runtime are compiled once for every set and target.
- Mutant builds keep the generated files apart and name the design files relative to the design
  folder, so a one-line change recompiles only the files that it touches (one or two of 21 in 11
  of the 15 top-level rows). The unit testbenches name their design files the same way.
  Top-level rows skip the separate compile check, because their own build reports a failed
  build.
- ``.ci/run`` gives mutants, coverage and lint at least two jobs, because on two cores they are
  the targets left at the end.

The CPU time (user and system) of each target before and after these changes is given in the
table below. The figures before for test, mutants, lint, elab and formal were taken from the
two-core ``.ci/run`` of commit 664f70b (5,271 s wall) as the CPU time of the process tree of each
target. Its test figure includes a 64-port compile job that was stopped for lack of memory on the
shared machine and run again. Coverage before was measured on commit 664f70b with the same
options as after. Every figure after was measured with the make target named, at most two jobs,
from an empty cache, on the same shared machine.

===========================================================  ==============  =============  ===============================================
Target                                                       Before (CPU s)  After (CPU s)  Run after
===========================================================  ==============  =============  ===============================================
``make test`` (169 passed, 0 failed)                         5,640           2,970          ``make test JOBS=2 COMPILE_JOBS=1 TEST_JOBS=2``
``make mutants`` (25 killed, 5 proved)                       2,120           1,101          ``make mutants MUTANT_JOBS=2``
``make coverage`` (99.8 % lines, 99.3 % branches, 31 of 31)  696             664            ``make coverage COV_JOBS=2 COV_COMPILE_JOBS=1``
``make lint``                                                501             not changed
``make elab`` and ``make formal``                            755             not changed
Sum                                                          9,712           5,991
===========================================================  ==============  =============  ===============================================

On two cores the sum after comes to 50 minutes of CPU time per core, against 81 minutes before.

9.2 Wall Time
-------------

``.ci/run`` was timed restricted to two cores (``taskset -c 0,1``, clean clone, empty HOME), with
the other six cores of the machine running synthesis, layout and simulation. Every target passed
in each of the runs, which are listed in the table below. The targets run side by side, so
each time is that target's own span within the run.

===============  =========  ===================  ========  =======  ============================  =======  ================
Commit           Wall time  test                 coverage  lint     mutants                       elab     formal
===============  =========  ===================  ========  =======  ============================  =======  ================
664f70b, before  5,271 s    4,906 s, 169 passed  5,264 s   5,104 s  4,962 s, 25 killed, 5 proved  1,837 s  676 s, 10 passed
c14ae24, after   3,138 s    2,912 s, 175 passed  3,133 s   3,065 s  2,150 s, 25 killed, 5 proved  1,735 s  726 s, 10 passed
5b8bffe          4,700 s    4,500 s, 194 passed  4,692 s   4,618 s  3,372 s, 25 killed, 5 proved  2,886 s  988 s, 10 passed
d55752a          2,319 s    2,209 s, 223 passed  2,319 s   2,221 s  1,549 s, 26 killed, 4 proved  1,188 s  572 s, 10 passed
===============  =========  ===================  ========  =======  ============================  =======  ================

The run of commit 5b8bffe, which adds the 16/4/12 build set and 19 tests, shared its two cores
with two layouts on all eight cores and was paused for nine minutes while memory was short, so
its times are not comparable with the two rows above it. The run of commit 8c8c10f on a more
heavily loaded machine had taken 6,480 s. The run of commit d55752a shared the machine with a
16-port synthesis and the gate netlist checks on the other six cores for its first 20 minutes.

On all eight cores (clean clone, empty HOME) ``.ci/run`` of commit 90198e4 passed every target in
1,290 s, under the half hour that CI aims at. ``make synth`` and ``make netlist-sim`` shared four
of the cores for most of that time. The run of commit 6b4de81 passed every target in 630 s, with
the 64-port sizing run of lx_ucm (three threads) beside it, and the run of commit 56e1f7c in
560 s, with one niced simulation build beside it. The run of commit af11c37, the release RTL, passed
every target in 533 s on an otherwise idle machine. With speedup-two mode, the run of commit
1da3dac passed every target in 1,204 s, and the run of commit a66a6cf in 1,543 s, with a 64-port
synthesis of lx_merge (one thread) beside it and, for its first six minutes, the sizing run of
lx_mcsel (three threads), which the kernel then stopped for lack of memory. The spans of the targets of four of the runs are given in
the table below.

====================  =========  ===================  ========  =======  ============================  =====  ================
Commit                Wall time  test                 coverage  lint     mutants                       elab   formal
====================  =========  ===================  ========  =======  ============================  =====  ================
90198e4, eight cores  1,290 s    1,286 s, 198 passed  1,275 s   1,139 s  1,154 s, 25 killed, 5 proved  980 s  224 s, 10 passed
6b4de81, eight cores  630 s      573 s, 223 passed    630 s     585 s    521 s, 26 killed, 4 proved    347 s  117 s, 10 passed
af11c37, eight cores  533 s      488 s, 253 passed    527 s     488 s    433 s, 26 killed, 4 proved    292 s  87 s, 10 passed
a66a6cf, eight cores  1,543 s    1,492 s, 515 passed  1,532 s   1,520 s  935 s, 34 killed, 4 proved    936 s  293 s, 18 passed
====================  =========  ===================  ========  =======  ============================  =====  ================

With the four planes sets, the first ``.ci/run`` on eight cores was stopped after the kernel
killed a Verilator process of 3.8 GB for lack of memory: the 64-port lint, elaboration and harness
builds of three targets ran at once. Builds of 48 ports or more now hold one of two large-build
slots (``scripts/heavy.sh``, ``HEAVY_SLOTS``), and their harness compiles run on at most two jobs
(``HEAVY_JOBS``). The run of commit df315cc then passed every target in 2,252 s on an otherwise
idle machine, with test 1,499 s (572 passed), coverage 1,581 s, lint 2,252 s, mutants 1,138 s
(43 killed, 4 proved, 2 waived), elab 1,985 s and formal 309 s (20 passed). Lint ends last, because
its three 64-port builds wait for the slots. CI on two cores was not run with the planes sets. The run of
commit 1039cfa, beside the 64-port ten-cycle synthesis of section 4 (three threads), passed every
target in 3,999 s, with test 3,030 s (577 passed), coverage 3,516 s, lint 3,457 s, mutants
2,299 s (43 killed, 4 proved, 2 waived), elab 3,998 s and formal 687 s (20 passed). The run of
commit d65f5b8, on an otherwise idle machine, passed every target in 1,863 s, with test 1,354 s
(730 passed), coverage 1,440 s, lint 1,858 s, mutants 1,107 s (42 killed, 5 proved, 2 waived),
elab 1,863 s and formal 331 s (20 passed), about a minute over the half hour that CI aims at.
The run of commit 11a4d92, which differs from d65f5b8 in the plane count cycle of the reference
model and in text, on an otherwise idle machine, passed every target in 2,258 s, with test 1,620 s
(730 passed), coverage 1,751 s, lint 2,258 s, mutants 1,267 s (42 killed, 5 proved, 2 waived),
elab 1,762 s and formal 366 s (20 passed). Why it took 395 s longer than the run of d65f5b8 was
not traced.

9.3 Runs Outside CI
-------------------

The 20,000-slot runs of ``make -C dv test-long`` took 2,427 s of wall time on commit ebb07e4, on
four cores shared with other work. On commit 105d954 they took 4.5 minutes on four cores, with
their builds made by an earlier run. On commit 735f1ec they took about 45 minutes with two niced
jobs, builds and the WBA study included, beside layouts and a 64-port synthesis. Their results, and the result and time of the eight-port
lx_mcsel proof of ``make formal-long``, are given in sections 2 and 5 of the Landler-XBS Crossbar
Scheduler Test Plan. The link protocol model of ``make model`` takes about four minutes. The times
of synthesis and layout are given with their runs in sections 3 to 7.

10 Speedup-Two Mode
===================

Every synthesis and layout figure of sections 3 to 6 is that of the release design, without
speedup-two mode. The mode changes lx_csr, lx_cred, lx_voq, lx_ucm, lx_mcsel, lx_merge, lx_xcfg
and lx_ctx, and lx_mcib only through the wider grant record that it reads. This section gives the
runs made with the mode built in. The new logic that they time is listed below.

* lx_merge places the multicast grants of a unicast-first slot into the sub-slots in the merge
  cycle, about 21 gate levels against 14 before, counted in the RTL and not by a timing run.
* lx_mcsel keeps the least and the second-least rank per output and picks up to two round-robin
  requesters. From the roots on, its stages load one cycle later at S ≥ 12, in both modes.
* lx_ucm masks the requests of M(m,1) with the grants of M(m,0) in front of its grant arbiters,
  a path that had the least margin of the block.
* lx_merge reads the multicast-first bit of the slot ratio in every port's placement and conflict
  logic.
* lx_cred subtracts up to two grants per data slot and selects among three balances, on a path
  that had +339 ps.
* lx_voq keeps a level of three bits per counter and runs ten bank operations per slot.

10.1 Units at 64/4/12
---------------------

Each unit was synthesized and sized alone at 64/4/12 with the allowance of section 2, as
``make synth-units`` does before its link. lx_ucm ran on the RTL of commit 1544304 and the other
units on that of commit 31a4a2b. The later RTL of lx_cred, lx_merge, lx_voq_bank and lx_xcfg
differed from it by names and comments only at commit 0644bdb, and ``make equiv`` proved each of
those units equivalent at 16/4/12 and 8/1/10. The planes builds and the ten-cycle changes of
lx_mcsel and lx_slot came later, and no unit but lx_ucm was sized at 64/4/12 on the current RTL.
The figures are given in the table below beside those of the release (section 3.1). "Alone" is
register to register in the unit's own sizing run, and ``make size-unit-UNIT`` fails when it is
negative.

========  ========================  =====================  ===========================
Unit      Cells, release / mode     Flops, release / mode  Slack alone (ps), release /
                                                           mode
========  ========================  =====================  ===========================
lx_mcsel  415,938 / 930,741         12,235 / 23,892        +213.8 / +169.5
lx_voq    379,644 / 683,143         68,051 / 111,763       +368.6 / +204.7
lx_ucm    276,843 / 773,390         8,852 / 23,960         +3.6 / +182.8
lx_ctx    300,822 / 317,841         47,919 / 50,735        +654.0 / +645.3
lx_mcib   303,638 / 303,638         33,904 / 33,904        +269.9 / +269.9
lx_crx    214,381 / 214,381         43,132 / 43,132        +656.0 / +656.0
lx_merge  86,730 / not finished     5,499 / not finished   +314.8 / not finished
lx_cred   44,956 / 59,222           5,475 / 8,171          +452.3 / +477.7
lx_xcfg   38,160 / 64,736           4,625 / 8,730          +263.3 / +204.9
lx_csr    16,067 / 16,357           2,392 / 2,395          +223.5 / +212.4
lx_slot   6,635 / 6,711             905 / 905              +726.7 / +744.6
========  ========================  =====================  ===========================

Without lx_merge, the ten units grow from 1,997,084 to 3,370,160 cells. lx_mcsel more than doubles,
because each output keeps a second-least rank and a second round-robin pick, and lx_voq gains the
three-bit level of every counter and the fifth bank operation. lx_ucm nearly triples, most of it in
the encoder per class of its 128 arbiters (below). lx_mcib and lx_crx come out cell for cell as in
the release.

The synthesis of lx_merge did not finish. Its technology mapping in ABC ran as one flat job for
two hours (about 1 GB) and was then stopped, so that the layouts of section 10.3 could run, and an
earlier start had been stopped after an hour in the same step. The whole top with the mode is
therefore not linked at 64/4/12, and no path between units is timed at that size.

The arbiters of lx_ucm (``lx_ucm_arbiter``) run one round-robin encoder per class, and the highest
requesting class selects among the four picks, so the class select does not come ahead of the
encoder. This matters in the accept iteration, which ORs the picks of every input into the taken
outputs in the same cycle, because at odd S the last accept is the cycle before the merge and
lx_merge reads those flops there. The unit meets the clock alone with +182.8 ps in 773,390 cells,
from an accept pointer through an accept arbiter and the OR of the picks into a taken output flop.
Timed again on the sized netlist of that run, with the ideal reset and without port delays as
``syn/synth_timing.tcl`` times a unit, the worst path into a grant record has +380.7 ps and no
endpoint fails. The encoders per class add 374,788 cells at 64 ports to the 398,602 of commit
33a45e5, whose single encoder per arbiter missed by 149.1 ps on that path.
``make equiv EQUIV_REF=33a45e5`` proves lx_ucm unchanged at 16/4/12 and 8/1/10 (12,915 and 1,430
equivalences).

lx_merge has since taken a copy of its multicast-first bit per port group and a copy of the port
masks of lx_cred (section 10.3), and its 64-port synthesis was not run again.

10.2 Whole Top at 16/4/12
-------------------------

``make synth SYNTH_PORTS=16`` on commit 0644bdb, the RTL of the layouts of lx_ucm and lx_merge in
section 10.3, took 1,689 s beside two layouts and left no failing endpoint at the slow corner. Its
worst setup slack is +235.9 ps, inside lx_mcib, from a missing-HOL flag to a request flop.
``make netlist-sim SYNTH_PORTS=16`` on that netlist passed the reset check and one test in each
mode (Landler-XBS Crossbar Scheduler Test Plan, section 6). The earlier run on commit cc012fc,
before the last three changes of lx_ucm and the change of lx_merge, took 1,090 s with a worst slack
of +156.1 ps.

10.3 Layout at 16/4/12
----------------------

The units with the mode were laid out by ``make pnr`` at 16/4/12 with the method and port budgets
of section 6.1, with the minimum input delay of 85.3 ps and no output load of section 6.2, two
runs at a time on four cores each, and the results are given in the table
below. The instances are the flow's count after routing, without fill cells, run time is the sum
of the flow's step logs, and peak memory is the largest of their figures. lx_ucm and lx_merge have
a row for each of their two layouts.

============  ==========  =========  ==========  ===============  =============  ========  =======  ======
Unit          RTL commit  Instances  Core (um2)  Setup WC / BC    Hold WC / BC   Run time  Peak     Check
                                                 (ps)             (ps)                     memory
============  ==========  =========  ==========  ===============  =============  ========  =======  ======
lx_mcsel      d89c834     49,523     9,110       +271.7 / +726.3  +80.7 / +37.9  79 min    13.6 GB  clean
lx_ucm        8b25b93     32,999     6,439       +105.3 / +705.9  +79.5 / +39.0  45 min    16.3 GB  clean
lx_ucm        f44dad4     33,696     5,971       −42.1 / +629.8   +70.5 / +38.5  61 min    10.0 GB  fails
lx_cred       f44dad4     17,891     3,740       +92.6 / +625.5   +73.7 / +34.7  23 min    5.8 GB   clean
lx_merge      fbfcc39     16,479     2,665       −125.2 / +591.0  +80.4 / +36.2  56 min    11.7 GB  fails
lx_merge      d89c834     17,573     2,896       −233.9 / +570.0  +80.1 / +35.1  70 min    6.7 GB   fails
lx_xcfg       f44dad4     11,517     2,530       +2.6 / +654.7    +77.3 / +38.2  18 min    4.5 GB   clean
lx_csr        f44dad4     8,877      1,715       +24.3 / +377.3   +76.4 / +39.4  13 min    3.6 GB   clean
lx_voq_bank   f44dad4     7,150      2,484       +229.2 / +754.3  +79.3 / +37.7  11 min    3.4 GB   clean
lx_slot       f44dad4     2,877      507         +492.6 / +875.9  +76.3 / +37.9  5 min     2.0 GB   clean
lx_voq_hist   f44dad4     2,241      448         +124.5 / +426.2  +85.8 / +38.7  4 min     2.0 GB   clean
============  ==========  =========  ==========  ===============  =============  ========  =======  ======

Commit f44dad4 has the RTL of commit a66a6cf. Later commits renamed constants and rewrote the
mode copies of lx_cred and lx_xcfg, and ``make equiv EQUIV_REF=f44dad4`` on commit 0644bdb proves
lx_cred, lx_xcfg, lx_csr, lx_voq_bank, lx_voq_hist and lx_slot unchanged, so their rows stood
until the layouts of section 12. In
the same way ``make equiv EQUIV_REF=d89c834`` proves the lx_mcsel of commit 0644bdb unchanged,
after the renames of its selection trees. lx_mcsel, with 42,835 cells after synthesis against
23,091 in the release, ran beside the first layout of lx_merge, the smaller unit, because the
flow's note on memory puts two units of its size over the machine's 23 GB.

The first layout of lx_ucm missed setup at WC by 42.1 ps (total 112.6 ps). Its worst path started
at the input ``voq_ucm_request_second`` with the input budget of section 6.1, passed the M(m,1)
mask and a grant arbiter of weak, heavily loaded cells and ended in a grant flop. The M(m,1) mask
now reads two flops per request. Each input keeps, one-hot by output, the VOQ that M(m,0) granted
when that VOQ has no second cell, and it reads the second request at the M(m,0) accept, from the
class of the accepted grant. lx_voq holds that request from c1 to the slot end, so the value read
at the accept is the one that the M(m,1) grants read before, and no port cycle moves. With less
logic the unit no longer had room on the edges of a square core at 55 % for its 3,328 pins at two
tracks a pin (322.5 um of perimeter needed, 319.5 um given), so the second layout of lx_ucm
was floorplanned at 50 % (46 % now, section 6.1). The second layout is clean, with +105.3 ps at WC.

The first layout of lx_merge missed setup at WC by 233.9 ps. Its worst path ran from the
multicast-first bit of the slot ratio through ten buffers in a row, each driving ten loads, that
``repair_design`` had built to carry the bit to about a thousand gates of the placement logic, into
a flop of the final matching. The allowed matrix now ANDs an output term and an input term, each of
which reads the bit once per port, and each group of eight ports reads its own kept copy of the
bit. The second layout missed setup at WC by 125.2 ps, with a total negative slack of 10,181.8 ps.
Its worst path starts at the input ``cred_all_in_mask`` with the input budget of 512 ps, spreads
the mask bit over the eligible pairs through four buffers (about 440 ps) and passes about twelve
gates of the placement and idle logic into an idle flop. In the block the masks come from flops of
lx_cred and hold from c1 to the slot end, so the path does not start late there, but the layout
times the unit with its port budget. Every other check of ``scripts/pnr_check.py`` passes on both
runs.

Commit ab9f9a1 makes the change that lx_ucm made for its input mask in the release (section 6.3).
In builds without planes lx_merge now copies the port masks of lx_cred into flops of its own in
c1, as builds with planes already did with the per-matching masks, so the path from the input
port ends at a flop and the fanout over the eligible pairs starts inside the unit. The masks hold
from c1 to the slot end, so the merge reads the same values as before. Both layouts of lx_merge in
the table above ran before this copy, and its layout with the copy missed setup at WC by 113.5 ps
on a path from the unicast match input, which section 12.1 removes.

lx_ctx was not laid out with the mode in these runs. The sources of lx_mcib and lx_crx are those
of the release, and their 64-port synthesis with the mode (section 10.1) comes out cell for cell
as in the release. ``make equiv`` cannot compare them with the release, because the configuration
record and the grant record at their ports grew with the mode, so their layouts were not run
again here. All three were laid out with the mode and the current budgets in section 12. The clean
run with the least margin in the table above was that of lx_xcfg, with +2.6 ps at WC.

11 Crossbar Planes
==================

The planes builds (PLANES of 2 or 4) change lx_slot, lx_csr, lx_cred, lx_mcib, lx_ucm, lx_merge,
lx_xcfg and lx_ctx. With PLANES = 1 the new logic sits in generate branches that are not built,
and the P = 1 ports of every unit and of the top keep their widths. The new logic on the timed
paths is listed below.

* lx_slot forms the turn of the next matching from the ahead views of the slot number and the
  configuration, through an add of the delay, the turn rule and a select on the last cycle of the
  slot. Its consumers register it.
* lx_cred selects the lane enables of each matching's plane one cycle ahead into flops, so its
  masks stay an AND of flops.
* lx_mcib keeps a copy of the plane and lane enables and a reach row per input, PORTS² flops,
  latched at each boundary.
* lx_merge places the multicast grants of every slot of a K = 2 planes build by the list of the
  specification, section 20.7, one output per kept module (``lx_merge_place``), and reads its own
  copies of the per-matching masks, loaded in c1, and of the working bits and the mode per port
  group.
* lx_xcfg selects one of three words per plane ahead of the idle lookup.

11.1 Elaboration
----------------

``make elab`` elaborates the four planes sets beside the others. The kept flop counts of
``scripts/elab.tcl`` add the plane and lane copies of lx_mcib (P · (1 + 2 · PORTS) bits), two
working bits per port group in lx_merge, and, in builds with the mode, one mode copy per port
group in lx_merge, which the planes change added in every such build. The runs of
``make elab-SET`` on commit b212a9a, each alone beside other builds, are given in the table below.

=========  ==========  ===========
Set        Time        Peak memory
=========  ==========  ===========
8_1_10_2   4 s         0.1 GB
16_4_12_2  18 s        0.3 GB
24_4_16_4  76 s        0.7 GB
64_4_12_4  411 s       2.7 GB
=========  ==========  ===========

11.2 Synthesis
--------------

lx_merge was sized alone at 32/4/12 before placement with ``make size-unit-lx_merge
SYNTH_PORTS=32`` and ``SYNTH_PLANES``, on the RTL of the planes branch before integration. Whether
the second P = 4 run already held the copies of the per-matching masks that lx_merge loads in c1
was not recorded, so those copies count as untimed. With
one output's placement in its own kept module, each run finishes in about three minutes, where
the flat speedup merge had stalled in ABC for hours at 64 ports. Setup is missed in every run, as
the table below gives. The worst paths start at input ports, which carry the input budget of
512 ps, while in the block they are flops of lx_ucm and lx_cred, so a linked run is needed to
tell how much of the miss the budget makes.

=====================================  =======  ===========  ===================================================
Build at 32/4/12                       Cells    Worst slack  Worst path
=====================================  =======  ===========  ===================================================
P = 4, first version                   43,020   −906 ps      mask, unicast OR, placement, multicast OR, conflict
P = 4, with the copies of 6e67225      60,795   −404 ps      ``ucm_merge_match``, placement, ``merge_all_idle``
P = 1, speedup mode built in           47,461   −565 ps      ``cred_all_in_mask`` to ``merge_all_idle``
=====================================  =======  ===========  ===================================================

The P = 1 run was made before lx_merge took its copy of the port masks of lx_cred (section 10.3).
That copy now ends the path from ``cred_all_in_mask`` at a flop, and the run was not repeated.

No unit was synthesized at 64 ports with planes, ``make synth-units`` was not run with
``SYNTH_PLANES``, and no unit was laid out with planes, so the closure runs of the planes builds
are still open. ``make netlist-sim`` has no planes test.

12 Layout with the Current Port Budgets
=======================================

Every unit was laid out again by ``make pnr`` at 16/4/12 with the port budgets of section 6.1, in
which the minimum input delay equals what every output promises (20 ps) and every output drives
4.0 fF. lx_slot also carries the change of its sync loss rule (Landler-XBS Crossbar Scheduler
Interface Specification, section 4.4). Each run is given with its RTL commit in the table below.
Commit 2c3cd08 differs from 69deb3a in the RTL only in the ten-cycle branches of lx_mcsel and
lx_merge, commit df92dc2 from 2c3cd08 in the floorplan of lx_ucm, and commit ab9f9a1 from df92dc2
in the copy of the port masks in lx_merge (section 10.3). The instances are the flow's count
after routing, without fill cells, and the hold buffers are those that the flow inserted after CTS
and after global routing.

============  ==========  =========  ==========  ===============  =============  ============  ========  =======  ======
Unit          RTL commit  Instances  Core (um2)  Setup WC / BC    Hold WC / BC   Hold buffers  Run time  Peak     Check
                                                 (ps)             (ps)                                   memory
============  ==========  =========  ==========  ===============  =============  ============  ========  =======  ======
lx_mcsel      ab9f9a1     48,433     9,099       +255.5 / +753.9  +74.7 / +38.1  103           55 min    13.6 GB  clean
lx_ucm        1544304     47,296     9,564       +405.5 / +841.9  +74.3 / +38.0  306           36 min    13.8 GB  clean
lx_crx        ab9f9a1     43,569     10,334      +579.0 / +900.3  +69.1 / +35.3  285           35 min    12.6 GB  clean
lx_mcib       2c3cd08     42,801     8,108       +25.2 / +378.5   +57.0 / +34.8  1,386         108 min   10.5 GB  clean
lx_ctx        ab9f9a1     42,666     9,416       +506.6 / +882.0  +72.0 / +38.0  642           62 min    12.9 GB  clean
lx_cred       2c3cd08     18,446     3,707       +20.0 / +583.9   +56.2 / +35.1  824           59 min    5.6 GB   clean
lx_merge      3e207ce     15,731     2,527       +58.3 / +666.7   +61.3 / +33.4  411           93 min    13.5 GB  clean
lx_xcfg       2c3cd08     11,473     2,511       +20.5 / +641.6   +66.2 / +39.8  12            29 min    4.3 GB   clean
lx_csr        69deb3a     9,590      1,740       +39.9 / +385.3   +67.5 / +38.9  567           24 min    7.6 GB   clean
lx_voq_bank   69deb3a     7,280      2,484       +229.3 / +754.2  +69.0 / +35.0  163           21 min    3.3 GB   clean
lx_slot       69deb3a     3,129      496         +496.0 / +621.6  +66.8 / +38.2  268           8 min     2.0 GB   clean
lx_voq_hist   69deb3a     2,264      448         +109.3 / +419.7  +63.8 / +36.5  45            6 min     1.9 GB   clean
============  ==========  =========  ==========  ===============  =============  ============  ========  =======  ======

The runs on 69deb3a and 2c3cd08 were made two at a time on four cores each, beside small
simulation builds. On ab9f9a1 lx_ucm and lx_merge ran side by side on four cores each, and lx_mcsel,
lx_ctx and lx_crx one after another on eight cores, each with the next unit's synthesis and
placement beside it. Where two
detailed routings would have met, the later one was stopped until the earlier finished, which adds
11 minutes to the run time of lx_ctx and 3 minutes to that of lx_crx. Every row passes
``scripts/pnr_check.py``, and the rows on ab9f9a1 and 3e207ce pass it with the port budget rule of section 6.1, which the
earlier rows predate. The row of lx_merge on 3e207ce ran with the setup margin of section 12.1, beside
a layout of lx_ucm on three cores, each detailed routing held until the other's had finished, so
its run time and peak memory are not comparable with the other rows. Commit
3e207ce differs from the commits after it in the RTL only in comments and one line break. The row
of lx_ucm on 1544304, with one encoder per class in its arbiters (section 10.1), ran alone on six
cores, beside small simulation builds. The RTL of every other unit is that of its row, but for
comments, so no other layout was run again after that change.

The lower minimum input delay shows in the hold buffers. lx_mcib took 1,386 against 1,146 in its
release layout of section 6.2 and lx_csr 567 against 25, and lx_mcib, lx_cred and lx_xcfg keep
20 to 25 ps of setup at WC. Where the hold buffers stand was not read. Every unit keeps at least
33.4 ps of hold at BC (lx_merge, 34.8 ps in lx_mcib before it), against the 30 ps that the check
asks for.

12.1 lx_merge and lx_ucm
------------------------

On commit ab9f9a1 lx_merge missed setup at WC by 113.5 ps (total negative slack 4,354.2 ps over
65 endpoints), and a run of the same design on commit 3698a4b gave the same −113.5 ps. Its worst
path started at the input ``ucm_merge_match`` with the input budget of 512 ps and ran through an
index compare per pair, an OR over every input for each output (the unicast targets), the
multicast allowed matrix and the placement of one output into an idle flop, about 1,250 ps of
logic. The unicast match is final only in the merge cycle at S = 11, 13 and 15 (specification,
section 19.2), so it cannot be copied into lx_merge as the masks are.

Commit 3e207ce keeps the outputs of the accepted unicast pairs in lx_ucm, one-hot per matching
and loaded and cleared with the match (``ucm_merge_taken``), and lx_ucm's own free-output term
reads these flops instead of decoding the match. lx_merge opens an input or output to multicast
in a unicast-first matching from the match valid bit and the taken flops, without the masks.
lx_ucm pairs eligible ports only, so the final matching does not change, and the top-level tests
and the lx_merge proofs pass (test plan, sections 2 and 5.2). Timed alone before placement at 16/4/12 with
the allowance of section 2 (``make timing-unit-lx_merge SYNTH_PORTS=16``), lx_merge went from
−337.0 ps to −2.0 ps. Its first layout kept +12.2 ps after global routing, and its detailed
routing was stopped by the kernel for lack of memory beside that of lx_ucm. lx_ucm, whose grant
path from the input ``voq_ucm_request`` missed in the first layout of the mode (section 10.3),
kept +3.0 ps after global routing and ended at −38.9 ps after detailed routing.

``syn/config.mk`` therefore has the resizer repair setup in these two units to a margin of
100 ps (SETUP_SLACK_MARGIN) instead of 0. This over-repairs and relaxes nothing. With it
lx_merge kept +90.9 ps after global routing, and its layout is clean (table above, +58.3 ps at
WC). lx_merge was not synthesized at 64 ports after this change. lx_ucm, with one encoder per
class in its arbiters, needed no setup repair after CTS or global routing and ends at +405.5 ps
at WC.

The minimum input delay is met at the port only up to the delay of the BUFx2 that drives every
input in the SDC, which OpenSTA adds to the 20 ps. On the worst input hold path of lx_ctx at BC
that cell adds 4.1 ps (``mcib_ctx_status``, 2.4 fF), so an input is timed as changing about 4 ps
later than the driving output promises. Every unit keeps more than that above the 30 ps that the
check asks for at BC, and the budgets were not changed, because a change would call for every
layout again.
