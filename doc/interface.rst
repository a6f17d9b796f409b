=======================================================
Landler-XBS Crossbar Scheduler: Interface Specification
=======================================================

1 Design
========

Landler-XBS is the central scheduler of a cell-switched optical crossbar with PORTS ports. Once
per slot it reads one request message from every control link, updates the request state of every
virtual output queue (VOQ), every egress credit and every multicast head-of-line (HOL) cell,
computes one matching that combines unicast and multicast, and sends one grant message on every
grant link and one configuration word on the crossbar configuration bus. In speedup-two mode
(section 20) the crossbar runs at twice the port rate, and each slot yields two matchings and two
configuration words. A build with two or four crossbar planes (section 21) drives one
configuration bus per plane, and each matching goes to one plane.

The build is set by four package parameters in ``lx_pkg``, given as the defines ``LX_PORTS``,
``LX_CLASSES``, ``LX_SLOT_CYCLES`` and ``LX_PLANES``. They are listed in the table below.

==============  =======  ==========  ===========================================
Parameter       Default  Range       Meaning
==============  =======  ==========  ===========================================
PORTS           64       8 to 64     ports, any value in the range
CLASSES         4        1 to 4      unicast traffic classes
SLOT_CYCLES     12       10 to 16    nominal slot length S in clock cycles
PLANES          1        1, 2 or 4   crossbar planes P (section 21)
==============  =======  ==========  ===========================================

At 585.9375 MHz and S = 12 a slot is 20.48 ns. The message formats are fixed at 64 ports
whatever PORTS is. In this document S stands for SLOT_CYCLES, W_G = 8 is the grant message length
in words and W_R = 6 the request message length. Numbers in the form 0x... are hexadecimal.

2 Ports
=======

The block has one clock domain. Its ports are given in the table below. All inputs other than
``rst_n`` and ``slot_sync_i`` are sampled on the rising edge of ``clk``. All outputs, the APB read
data, ready and error included, are driven from flops.

==================  =========  ==================  =================================================
Port                Direction  Width               Function
==================  =========  ==================  =================================================
clk                 in         1                   clock, 585.9375 MHz (488.28 MHz at S = 10)
rst_n               in         1                   asynchronous reset, active low
slot_sync_i         in         1                   slot sync pulse from the timing card, asynchronous
ctl_word_i          in         PORTS x 32          control link words, one word per cycle per link
gnt_word_o          out        PORTS x 32          grant link words, one word per cycle per link
xcfg_select_o       out        PLANES x PORTS x 6  input select of each crossbar output, per plane
xcfg_parity_o       out        PLANES x PORTS      parity of each select, per plane
xcfg_valid_o        out        PLANES              high in the launch cycle of a configuration word
                                                   of the plane
apb_psel_i          in         1                   APB4 select
apb_penable_i       in         1                   APB4 enable
apb_pwrite_i        in         1                   APB4 write
apb_paddr_i         in         12                  APB4 byte address
apb_pwdata_i        in         32                  APB4 write data
apb_pstrb_i         in         4                   APB4 write strobes
apb_pprot_i         in         3                   APB4 protection, ignored
apb_prdata_o        out        32                  APB4 read data
apb_pready_o        out        1                   APB4 ready
apb_pslverr_o       out        1                   APB4 error
irq_o               out        1                   interrupt, active high level
==================  =========  ==================  =================================================

Packed arrays are indexed by port, so link p is ``ctl_word_i[p]``. The configuration ports are
indexed by plane first, so ``xcfg_select_o[q][o]`` is the input that output o of plane q receives.
With PLANES = 1 the plane index has the single value 0, and the three ports have the widths of one
bus.

3 Clock and Reset
=================

``rst_n`` asserts asynchronously and is released through a two-flop synchronizer, so the internal
reset ends two cycles after ``rst_n`` is seen high. The block then clears the VOQ counter RAM in the
first 2·PORTS cycles after the internal reset. Until the clear ends (STATUS.INIT_BUSY is 1):

* ``apb_pready_o`` is low, so no APB transfer completes,
* every grant link sends idle words and every bit of ``xcfg_valid_o`` is low,
* control link words are ignored.

Every register returns to its reset value, the scheduler is stopped, and every port is awaiting
restart (section 5.7). There is one clock domain, so this is the only reset.

Let T be the first cycle in which INIT_BUSY is 0. ``apb_pready_o`` is also low in T, because it is
registered from the state of the cycle before, and transfers complete from T + 1 on with the wait
states of section 14.1. A write whose access phase starts in T therefore has one wait state, and a
read whose access phase starts in T has its usual one. A transfer whose access phase starts before
T, in the first cycle after the internal reset for example, is held and completes in T + 1, and a
read held in this way returns the register contents of cycle T.

INT_STATUS, the counters and ``irq_o`` are 0 after reset. No event is raised before b(0) (section
15.1), so ``irq_o`` stays 0 at least until then.

A reset in mid-traffic leaves grant messages of the previous run on their way to the line cards,
and request messages that line cards sent before applying them on their way back. The lanes ignore
every message in the first QUIET_SLOTS slots of the new run (section 5.7), so that none of these
messages can restart a port.

4 Slot Timebase
===============

4.1 Boundaries and slot numbers
-------------------------------

The timebase counts the cycle in slot c from 0 to len − 1, where len is the length of the current
slot. The cycle with c = 0 is the boundary of the slot, written b(n) for slot n. A slot is S cycles
long unless a re-sync slews it to S − 1 or S + 1 cycles (section 4.3).

The timebase runs from the end of reset: the first cycle after the internal reset has c = 0, and
while the scheduler is stopped every slot is S cycles long. While the scheduler is stopped its boundaries serve only
the commit of registers. The scheduler starts once CTRL.ENABLE is active and a sync pulse is seen
(section 4.2). The first slot of the running scheduler is slot 0, and slot numbers then increase by
exactly one per slot, modulo 65536, without gap or repeat. Matching M(m) is computed in slot m for
every m ≥ 0. The slot tag of a slot is its number modulo 256.

4.2 Sync capture
----------------

``slot_sync_i`` passes a two-flop synchronizer and a rising-edge detector. A pulse whose rising edge
is first sampled high at the clock edge that ends cycle t is seen in cycle t + 2 (SYNC_LATENCY). A
pulse should be high for at least two cycles. A pulse is on phase when it is seen in the last cycle
of a slot, so that the next cycle is a boundary.

While ENABLE is active and the scheduler has not started, the first pulse seen, in cycle T, aligns
the timebase: cycle T ends the current slot, whatever its length so far, and T + 1 is b(0), the
boundary of slot 0, from which the scheduler runs. A commit can take effect at the end of that
shortened slot like at any other boundary. STATUS.WAIT_SYNC is 1 while ENABLE is active and the
scheduler has not started, and 0 otherwise. Once started, the scheduler is never stopped again
except by reset. Clearing ENABLE later masks every port (section 7.3), which pauses matching while
the timebase, the messages and the configuration words go on.

4.3 Re-sync by slew
-------------------

While the scheduler runs, each seen pulse is measured. Let the pulse be seen at cycle in slot c of
a slot of length len, and p = (c + 1) modulo len. Its phase error is e = p if 2p < len, and
e = p − len otherwise, so an on-phase pulse has e = 0. A positive e means the timebase is early and
its slots must be lengthened, a negative e the reverse.

A pulse with \|e\| ≤ SYNC_CTRL.TOLERANCE is in tolerance and clears the out-of-tolerance count.
Any other pulse increments it. When the count reaches SYNC_CTRL.CONFIRM (0 acts as 1), a slew of
\|e\| slots is planned with that pulse's e, the count is cleared, STATUS.SLEWING is set and the
RESYNC event is raised. While SLEWING is 1, pulses are seen (section 4.4) but not measured.

Slot lengths are fixed eight slots ahead (LENGTH_PLAN). At each boundary b(n) the length of slot
n + 8 is decided: S + sign(e) while slew slots remain to be planned, S otherwise. A slew confirmed
during slot n therefore changes the lengths of slots n + 9 to n + 8 + \|e\|. SLEWING clears at the
end of the last slot of the slew. A commit during a slew takes effect as usual, and new SYNC_CTRL
values apply to the pulses measured after it. Each slewed slot runs every pipeline exactly once,
so a slew loses and repeats no slot.

4.4 Sync loss
-------------

While the scheduler runs, a count of slots without a pulse is kept. At each boundary it is cleared
if a pulse was seen in the slot that ends there, and incremented otherwise. When it is at or above
SYNC_CTRL.LOSS (0 acts as 1), STATUS.SYNC_LOST is set and the SYNC_LOSS event is raised once. The
timebase then free-runs at length S. The next seen pulse clears SYNC_LOST and is measured as in
section 4.3. A slew already planned goes on while sync is lost.

4.5 Latched values
------------------

A value latched at a boundary b is the active register value seen in cycle b, so a commit that
takes effect at b (section 14.2) applies to everything latched at b and later. The points at which
each value is latched are given in the table below.

=========================  ==========================================================
Value                      Latched
=========================  ==========================================================
ENABLE, port enables       at b(m), for matching M(m)
plane and lane enables     at b(m), for M(m) (section 21.2)
MC_J, WEIGHT_A, WEIGHT_F   at b(m), for M(m)
MC_SLOTS                   at b(m), for M(m)
CFG_DELAY                  at b(m), giving D(m) for M(m)
CFG_LEAD                   at b(x − 1), for the configuration word of data slot x, and
                           a rise later (sections 12.1 and 21.5)
LAUNCH_OFFSET              at b(m + 1), for the grant messages of M(m)
SYNC_CTRL                  at every boundary
MODE.SPEEDUP               at b(0), for the whole run (section 20.2)
=========================  ==========================================================

5 Control Links
===============

5.1 Framing
-----------

Each control link carries one 32-bit word per cycle. A request message is six consecutive words.
Word 0 is the start word, whose bits 31:16 are the start code 0xFB5A. Outside a message any word
without the start code is idle. The idle word that line cards send is 0x07070707. After a start
word the next five words belong to the message, whatever they hold, so a start code inside a
message is data.

A lane decodes only while the scheduler runs, from b(0) on. Words of a lane before b(0) and
during reset are ignored.

5.2 Request message layout
--------------------------

The fields of a request message are given in the table below. Reserved bits are sent as 0 and
ignored. Port fields are 6 bits and class fields 2 bits, whatever PORTS and CLASSES are.

=====  ======  =====================  ===========================================================
Word   Bits    Field                  Meaning
=====  ======  =====================  ===========================================================
0      31:16   start code             0xFB5A
0      15:8    seq                    request sequence number, incremented per message
0      7:0     ack_tag                slot tag of the last grant message the line card applied
1      31:26   inc0.port              output of increment 0
1      25:24   inc0.class             class of increment 0
1      23:20   inc0.count             cells added, 1 to 15; 0 means no increment
1      19:14   inc1.port              output of increment 1
1      13:12   inc1.class             class of increment 1
1      11:8    inc1.count             cells added, 1 to 15; 0 means no increment
1      7:0     credit.free            free cells in this port's egress buffer
2      31      refresh.valid          a refresh is present
2      30:25   refresh.port           output of the refreshed VOQ
2      24:23   refresh.class          class of the refreshed VOQ
2      22:11   refresh.count          line card's VOQ count after this message's increments
2      10:3    credit.tag             data-slot tag up to which credit.free counts arrivals
2      2       restart_ack            acknowledges a restart (section 5.7)
2      1:0     reserved
3      31:0    announce.bitmap 63:32  multicast destinations, output 63 in bit 31
4      31:0    announce.bitmap 31:0   multicast destinations, output 0 in bit 0
5      31      announce.valid         a multicast announce is present
5      30:27   announce.seq           multicast sequence number
5      26:25   announce.class         class of the multicast cell
5      24:16   reserved
5      15:0    crc                    CRC-16 of the message
=====  ======  =====================  ===========================================================

5.3 CRC-16
----------

Both message types use CRC-16 with polynomial x^16 + x^12 + x^5 + 1 (0x1021), initial value
0xFFFF, no reflection and no final inversion. It covers every bit before the CRC field in word
order, bit 31 of each word first, which is the whole message but the low half of its last word.
The CRC of the ASCII string "123456789" under these rules is 0x29B1. A request message whose CRC
does not match is discarded and raises CRC_ERROR.

5.4 Cut-off and lane buffer
---------------------------

Each lane has a lane buffer of two messages. A CRC-good message whose last word is presented in
cycle t is placed in the lane buffer at the clock edge that ends cycle t + 1, and can leave it from
cycle t + 2. If at that edge the buffer holds two messages and none leaves at the same edge, the
message is discarded and LANE_DROP is raised. If it holds one message that does not leave at that
edge, the message is kept and LANE_SLIP is raised, because it will be applied one slot late.

At the edge that ends the last cycle of every slot, the oldest message of each lane leaves the
buffer and becomes the update of that lane for the next slot. A message whose last word arrives in
cycle t ≤ b(s + 1) − 3 (CRX_CUTOFF) into an empty buffer is therefore applied in slot s + 1. A slot
in which a lane receives no message drains one message. A lane with no message for a slot has an
empty update.

5.5 Sequence numbers
--------------------

Each lane keeps the expected sequence number, initially 0. A CRC-good message that is accepted
(not ignored under section 5.7) is checked: if its seq differs from the expected number, SEQ_GAP is
raised and the message is still used. The expected number becomes seq + 1 modulo 256. The check
is made when the message reaches the lane buffer, so a message later discarded by LANE_DROP is
also checked. The grant messages echo the seq of each port's latest applied message (section
13.2), which is 0 after reset.

5.6 Field checks
----------------

The fields of a message placed in the lane buffer are checked as listed below. A bad field is
discarded alone and the message raises FIELD_ERROR once, whatever number of fields is bad.

* An increment or refresh whose port is PORTS or more, or whose class is CLASSES or more.
* An announce whose class is CLASSES or more, or whose bitmap has no bit set below PORTS.
  Bitmap bits at PORTS or above are cleared in an announce that is kept.

An increment with count 0 and a refresh with valid 0 are absent, not bad.

5.7 Restart handshake
---------------------

After reset every port is awaiting restart and takes no part in matching, as input or output.
The grant messages of every matching in which the port is not yet live carry restart = 1.

The lanes are quiet in slots 0 to Q − 1 of the running scheduler, where Q is
RESTART_CTRL.QUIET_SLOTS latched at b(0). A CRC-good message whose last word is presented in a
quiet slot is ignored. Q = 0 gives no quiet slot.

From slot Q on, a lane that awaits restart ignores every message that does not carry
restart_ack = 1. The first CRC-good message with restart_ack = 1 whose last word is presented in
slot Q or later is the restart message of that port. It is placed in the lane buffer without a
sequence check, the expected sequence number becomes its seq + 1, and the lane stops awaiting
restart. Later messages are handled normally, and their restart_ack bit is ignored.

An ignored message is not placed in the lane buffer, is not checked and raises no event. It still
sets LANE_PHASE (section 5.8), so line card timing can be checked before any port is live. A
message with a bad CRC raises CRC_ERROR in a quiet slot as in any other.

When the restart message is applied in slot s (section 5.4), the port's multicast queue is emptied
and its expected multicast sequence number becomes 0 before the message's own announce is checked,
its credit report sets the credit of output p (section 7.1), and its increments and refresh are
applied as usual. The port is live from M(s + 1) on. A restart message is presented in slot Q or
later, so s ≥ Q + 1 and no port is live before M(Q + 2).

The quiet slots keep out acknowledgements that a line card sent before it applied the last grant
message of the previous run (section 3). Such a message can report a VOQ count and a free count
that an old grant has already used up, and taken as the restart message it would leave the port
with a request for a cell that was sent and a credit for a full egress buffer. Let R be the largest
number of cycles, over every port at its launch offset, from a boundary b(m + 1) to the last word of
the first request message that the line card completes after applying the grant message of M(m).
R includes the launch offset, the fiber delay both ways and the wait of the line card for its next
request. QUIET_SLOTS must be set so that QUIET_SLOTS·(S − 1) ≥ R. The reset value of 16 covers R up
to 16·(S − 1) cycles (176 at S = 12). A smaller value is safe only where b(0) always comes at least
R cycles after the reset.

5.8 Lane phase
--------------

LANE_PHASE[p] holds the cycle in slot at which the last word of the latest CRC-good message of lane
p was presented. Line cards are set up so that this phase is near the middle of the window from 0
to S − 4, so that a slew of one cycle per slot moves no message across the cut-off.

6 VOQ Request State
===================

6.1 Counters
------------

There is one 12-bit counter per input i, output o and class c, holding the cells waiting in that
VOQ as the block knows them. Counters are 0 after reset. In slot m the following are applied
together to each counter, from the update of lane i applied in slot m and the final matching of
M(m − 1):

* each increment of that VOQ adds its count,
* a unicast grant of M(m − 1) to that VOQ subtracts one,
* a refresh of that VOQ replaces the counter as in section 6.2, and then the increments and the
  grant above are not applied to it.

The result is computed exactly and then clamped to 0 to 4095. VOQ_CLAMP is raised once for each
(input, output) pair of which at least one counter was clamped in the slot.
The two increments of a message may name the same VOQ, and both are added.

6.2 Refresh
-----------

A refresh with count R and the message's ack tag A, applied in slot m, sets the counter to
R − G, where G is the number of unicast grants to that VOQ in the matchings M(x) with x after A and
at most m − 1 (slot tags compared modulo 256). Let d = (m − 1 − A) modulo 256. The block keeps the
unicast grants of the last 16 matchings, so the refresh is used when d ≤ 16 and discarded with
REFRESH_DROP otherwise. A discarded refresh leaves the counter to its increments and grant. A
result below zero is clamped to 0 and raises VOQ_CLAMP.

6.3 Requests
------------

Input i requests output o in class c for M(m) when that counter is nonzero after the updates of
slot m − 1 and, if M(m − 1) granted that VOQ, it was at least 2 before that grant. This equals
"the counter after the updates of slot m − 1 and the grant of M(m − 1) is nonzero".

7 Credits and Masks
===================

7.1 Egress credit
-----------------

Each output o has a credit of 8 bits, 0 after reset. The request message of port p carries the
free count F and tag T of egress buffer p, which is the credit report of output p.

Data slots are numbered like slots (section 12.1). The block keeps, per output, one bit for each of
the last 16 data slots, set when a matching that owns that data slot grants the output. Let H be
the highest data slot owned by M(m) or an earlier matching, or 0 if none. After M(m):

* if lane p's update applied in slot m holds a message, let d = (H − T) modulo 256. If d ≤ 15, the
  credit becomes F − (the number of grants to o in data slots after T up to H). If that is below
  zero, the credit becomes 0 and CREDIT_CLIP is raised. If d > 15 the report is discarded with
  CREDIT_DROP and the next rule applies.
* otherwise the credit falls by the number of grants to o in M(m), which is 0 or 1.

The credit seen by M(m + 1) is the credit after M(m). Every grant to an output takes one credit,
whether unicast or one copy of a multicast cell.

The history bounds the credit round trip. The tag of a report lags H by CFG_DELAY, the grant and
request fibers of port p and the wait of its line card, and d must stay at 15 or below. A port whose
every report arrives with d above 15 gives output p no credit back, and output p stops once its
credit is spent. This limit is tighter than that of the quiet slots (section 5.7) at the reset
value of QUIET_SLOTS.

7.2 Eligibility
---------------

For M(m), with values latched at b(m):

* input i is eligible when ENABLE is 1, IN_ENABLE[i] is 1 and port i is live,
* output o is eligible when ENABLE is 1, OUT_ENABLE[o] is 1, port o is live and its credit after
  M(m − 1) is at least 1.

Only eligible inputs and outputs take part in M(m), unicast or multicast.

7.3 Pause
---------

With ENABLE at 0 no input or output is eligible, so every matching is empty, while state updates,
messages and configuration words continue.

8 Multicast Input Blocks
========================

8.1 Queue and announces
-----------------------

Each input holds up to MC_QUEUE_DEPTH = 4 announced multicast cells, the HOL cell included, and an
expected multicast sequence number E, 0 after reset. The announce of the update applied in slot m
is taken at b(m + 1), together with the residue update of section 8.2 for M(m) and after it. It
is accepted when its seq equals E and the queue then holds fewer than 4 cells. An accepted announce
enters the queue with its bitmap and class and E becomes seq + 1 modulo 16. Any other announce is
discarded with ANNOUNCE_DROP.

8.2 HOL cell, residue and age
-----------------------------

The oldest queued cell is the HOL cell. Its residue is the set of outputs still to be served,
initially its bitmap. Its fanout is the popcount of its residue. Its age is the number of matchings
before the current one in which it was HOL, saturating at 1023.

After M(m), input i's residue left is residue & ~served & OUT_ENABLE, where served is the set of
outputs that the final matching of M(m) grants to input i as multicast and OUT_ENABLE is the value
latched for M(m). Outputs removed by OUT_ENABLE are pruned: the cell gives up those copies. An
output that is not live is not pruned, so a cell that names it waits until the port is live or
OUT_ENABLE removes it. Software clears OUT_ENABLE of a port that will not restart. If the residue
left is empty the cell retires with M(m). A retired cell leaves the queue, and the next queued cell,
if any, is HOL for M(m + 1) with age 0. A cell that stays HOL has age + 1 in M(m + 1). A cell
announced into an empty queue in slot m is HOL for M(m + 1) with age 0.

8.3 Weight
----------

The weight of an input with a HOL cell is w = a·age + f·(PORTS − fanout), with a = WEIGHT_A and
f = WEIGHT_F, from 0 to 15. It orders inputs as a·age − f·fanout does and is never negative.

9 Multicast Selection
=====================

9.1 Valid inputs and rank
-------------------------

For M(m) input i is valid when it is eligible, holds a HOL cell, and its residue has at least one
eligible output. Its request row is its residue restricted to eligible outputs. Invalid inputs take
no further part.

The rotating pointer rp is 0 for M(0) and advances by one modulo PORTS for every matching. Valid
input i beats valid input k when w(i) > w(k), or w(i) = w(k) and (i − rp) mod PORTS is less than
(k − rp) mod PORTS. The rank r(i) is the number of valid inputs that beat i, so ranks run from 0 to
V − 1 for V valid inputs. The class of a multicast cell takes no part in the rank.

9.2 Weighted stage
------------------

Valid input i is effective when it is the valid requester of least rank of at least one output, that
is, when it wins at least one output under pure weight-based arbitration. With j = MC_J (0 to 64,
larger values act as 64), the threshold T is the rank of the j-th effective input in rank order. T
is unlimited when fewer than j inputs are effective. When j is 0 the weighted stage grants no
output, so OPI is rp and the round-robin completion of section 9.3 grants every output. Each output
whose valid requester of least rank has a rank at most T is granted to that requester.

This is the result of j iterations of the sequential weight-based arbiter in which the outputs
granted so far are masked out of the requests. Each iteration gives the heaviest input that still
has a free requested output all of its free requested outputs, so an input whose requested outputs
are all taken uses up no iteration. When j is at least the number of effective inputs the result is
pure weight-based arbitration. With multicast traffic only, j at least PORTS, WEIGHT_A at least 1
and every output that a cell names eligible, the age of a HOL cell in the matching that retires it
is at most PORTS − 1 + f·PORTS/a.

9.3 Round-robin completion
--------------------------

The output pointer index OPI is the input of rank T when T is a rank, and rp otherwise. Each
output left free by the weighted stage that some valid input requests is granted to the first
requesting valid input in the order OPI + 1, OPI + 2, ... modulo PORTS. Every output granted to
input i serves i's HOL cell. An input may be served by several outputs (fanout splitting).

9.4 Target metric
-----------------

The multicast target compares the block at j = 8 with pure weight-based arbitration (j = PORTS) at
the same WEIGHT_A and WEIGHT_F, under Bernoulli multicast arrivals with mean fanout four. Its
metric is the mean delay of a multicast cell from its arrival in the line card's FIFO to the
matching that retires it, and both runs include the block's own fixed latency. The reference load
is the highest load at which pure weight-based arbitration keeps this mean under ten slots, and at
that load the mean at j = 8 must stay within 15 % of it.

The reset values of WEIGHT_A and WEIGHT_F were chosen with ``make -C dv study-grid``, which runs the
reference model at 64 ports with multicast traffic only and no credit limit. For each pair the
reference load is found by bisection over four seeds of 20,000 slots. Both values of j are then run
at that load over eight further seeds of 40,000 slots, and both see the same arrivals. Scaling a
and f together scales every weight and leaves the matchings unchanged, so the grid holds one pair
for each ratio a / f. The results are given in the table below, where the error is the standard
error of the ratio over the eight seeds. The pure WBA mean can land just above ten slots because
the eight seeds differ from those of the bisection.

===  ===  =========  ==============  ==============  =====  =====
a    f    load       pure WBA delay  j = 8 delay     ratio  error
===  ===  =========  ==============  ==============  =====  =====
1    4    0.766      9.91 slots      13.99 slots     1.41   0.006
1    2    0.762      9.87 slots      13.53 slots     1.37   0.007
1    1    0.755      9.67 slots      12.48 slots     1.29   0.006
2    1    0.753      10.03 slots     12.47 slots     1.24   0.006
4    1    0.749      9.85 slots      11.71 slots     1.19   0.005
15   2    0.748      9.76 slots      11.63 slots     1.19   0.003
8    1    0.748      9.72 slots      11.63 slots     1.20   0.004
12   1    0.748      9.76 slots      11.60 slots     1.19   0.003
15   1    0.748      9.76 slots      11.60 slots     1.19   0.003
===  ===  =========  ==============  ==============  =====  =====

No pair reaches the 15 % target. The ratio falls as age gains weight over fanout and levels off
near 1.19 from a / f = 4 on. WEIGHT_A = 15 and WEIGHT_F = 1 are the reset values, because they give
the lowest ratio of the grid together with the tightest HOL bound. ``make -C dv study`` repeats the
measurement at the reset values alone, and the multicast target tests read its output.

10 Unicast Matching
===================

10.1 Iterations
---------------

The unicast matcher runs UC_ITERATIONS = floor((S − 3) / 2) iterations of prioritized
request-grant-accept, three at S = 10 and four at S = 12. Class CLASSES − 1 has the highest
priority and class 0 the lowest. Input i requests output o, when both are eligible and the input
has a request (section 6.3) to o in any class, at its highest requested class c(i, o). Only
inputs and outputs not yet matched take part in an iteration.

* Grant: each output picks the highest class among its requests, and among the inputs requesting
  it at that class the first in the order g[o][c], g[o][c] + 1, ... modulo PORTS.
* Accept: each input picks the highest class among its grants, and among the outputs granting it
  at that class the first in the order a[i][c], a[i][c] + 1, ... modulo PORTS. The pair is matched
  at that class.

10.2 Pointers
-------------

The grant pointers g[o][c] and accept pointers a[i][c] are 0 after reset. After M(m), for every
unicast pair (i, o) matched at class c in the first iteration that is in the final matching,
g[o][c] becomes (i + 1) mod PORTS and a[i][c] becomes (o + 1) mod PORTS. No other pointer moves.

11 Merge
========

11.1 Slot ratio
---------------

An accumulator, 0 at start, decides whether each matching is multicast-first. For M(m), let
s = acc + MC_SLOTS (0 to 16, larger values act as 16). M(m) is multicast-first when s ≥ 16, and
then acc becomes s − 16, otherwise acc becomes s. MC_SLOTS of every 16 matchings are therefore
multicast-first, spread evenly.

In a multicast-first matching every multicast grant stands, and a unicast pair stands only when
its input has no multicast grant and its output no multicast grant. In a unicast-first matching
every unicast pair stands, and a multicast grant to output o from input i stands only when input i
is not in a unicast pair and output o is not in a unicast pair.

11.2 Enables and data slots
---------------------------

The final matching holds no grant from an input that is not eligible or to an output that is not
eligible. Matching M(m) is meant for data slot m + 1 + D(m). It owns that data slot unless that
number is not above the highest data slot owned or reserved before M(m), which happens for d
matchings after CFG_DELAY falls by d and for the matchings meant for a reserved data slot. A
matching that owns no data slot is empty. It grants nothing, so it moves no pointer and takes no
credit, while the accumulator, rp, ages and the pruning of section 8.2 go on as for any matching.
Data slot numbers are compared modulo 65536: x is above y when (x − y) modulo 65536 is from 1 to
32767.

A CFG_LEAD rise that takes effect at a boundary b(c) after b(0) (section 12.1) reserves one data
slot, x0. It is c + 1 + D(c) when that data slot is above every data slot owned or reserved before
M(c), and otherwise the data slot just above the highest of them. No matching owns x0, so M(c) is empty, and
so is every later matching meant for x0 or below. The word of x0 carries an empty matching.

12 Configuration Bus
====================

12.1 Data slots and launch
--------------------------

Data slot x is the slot of the crossbar that begins at b(x). Its configuration word is launched in
cycle b(x) − L(x), where L(x) is the active lead latched at b(x − 1). The active lead follows
CFG_LEAD (0 to S − 2, larger values act as S − 2) as given below. One word is launched for every
data slot from 1 on. The word of data slot x carries the matching that owns x, or, if none does,
an empty matching, which is the case for d data slots after CFG_DELAY rises by d, for a reserved
data slot (section 11.2), and for data slots 1 to D(0).

In the launch cycle ``xcfg_valid_o`` is 1 and ``xcfg_select_o`` and ``xcfg_parity_o`` show the new
word. They hold it until the next launch. ``xcfg_valid_o`` is 0 in every other cycle. A word is
held from its launch to the next launch, so a word that carries cells is held for at least the
length of its slot (S, or S ± 1 in a slewed slot).

Let a commit take effect at b(c) and set CFG_LEAD to the value v, and let L(c) be the lead of the
word of data slot c. The active lead then changes as follows.

- When b(c) is b(0), or v is not above L(c), v is latched at b(c), so the word of c + 1 is the
  first to use it. A fall by r lengthens the word of c by r cycles.
- When b(c) comes after b(0) and v is above L(c), the commit is a rise by r = v − L(c). It
  reserves data slot x0 (section 11.2), and the old lead stays active through the word of x0. v is
  latched at b(x0), so the word of x0 + 1 is the first to use it. The word of x0 is held r cycles
  less than its slot, as little as one cycle, and it carries no cells.

The rise is pending at the boundaries b(c + 1) to b(x0). No commit takes effect while a rise is
pending (section 14.2), so rises apply one at a time and in order, and the lead that ends up
active is always the value that TIMING reads back. A commit that takes effect while the scheduler
has not started, or at b(0), reserves nothing. Here b(0) is the first boundary of the running
scheduler (section 4.1), and a slot number that wraps to 0 later does not make a boundary b(0).

12.2 Selects
------------

An input is idle in a word when it is granted no output in it. Output o matched to input i selects
i. An unmatched output selects its select of the previous word when that input is idle, and
otherwise the lowest-numbered idle input. An idle input always exists while an output is unmatched.
The selects are 0 after reset. Outputs at PORTS or above do not exist. The parity bit of each
output is the exclusive OR of its six select bits.

13 Grant Links
==============

13.1 Launch
-----------

Each grant link carries the idle word 0x07070707 except while a grant message is sent. The grant
message of M(m) for port p is sent as eight consecutive words, word 0 in cycle
b(m + 1) + 2 + k(p, m) (GRANT_LAUNCH_LATENCY = 2), where k(p, m) is the active launch offset of port
p latched at b(m + 1). Every port gets one grant message for every matching M(m), m ≥ 0.

The active offset follows LAUNCH_OFFSET[p] (0 to 2·S, larger values act as 2·S). It is computed
at every boundary b(m + 1) with m ≥ 0, and only there. When the register is at or above the
previous active offset, the active offset takes its value. When it is below, the active offset
falls by at most OFFSET_STEP = S − 1 − W_G per slot, so two messages of one port never overlap, a
shortened slot included. The previous active offset is 0 after reset, so the messages of M(0)
take the register value.

The launch rule keeps every grant message on its cycle, because it leaves the link of a port free
whenever the next message of that port is due. A message whose word 0 cycle comes while an earlier
message of its port is still on the link or still waiting, which the launch rule never allows, is
sent once, directly after the last word of the message before it, and raises LAUNCH_LATE
(section 15.1). The messages of one port are always sent in matching order.

13.2 Grant message layout
-------------------------

The fields of a grant message are given in the table below. Reserved bits are sent as 0.

=====  ======  ======================================================  ================================================================
Word   Bits    Field                                                   Meaning
=====  ======  ======================================================  ================================================================
0      31:16   start code                                              0xFB5C
0      15:8    slot_tag                                                slot tag of m
0      7:0     data_tag                                                (m + 1 + D(m)) modulo 256
1      31:24   echo_seq                                                seq of port p's latest request applied in slot m or earlier
1      23      restart                                                 port p is not live in M(m)
1      22      uc.valid                                                input p has a unicast grant
1      21:16   uc.port                                                 its output
1      15:14   uc.class                                                its class
1      13:8    offset                                                  k(p, m)
1      7:0     ds_delay                                                signed cycles from word 0 to b(m + 1 + D(m))
2      31      mc.grant                                                some output serves input p's HOL cell in M(m)
2      30      mc.retire                                               the HOL cell retires with M(m)
2      29      mc.hol                                                  input p had a HOL cell in M(m)
2      28:27   mc.class                                                class of that HOL cell
2      26:23   mc.hol_seq                                              sequence number of that HOL cell
2      22:19   mc.expected_seq                                         E after the announce of slot m is taken (section 8.1)
2      18:2    reserved
2      1:0     plane                                                   plane of matching 0 of M(m) (section 21.6), 0 with PLANES = 1
3      31:0    mc.served 63:32                                         outputs serving the HOL cell, output 63 in bit 31
4      31:0    mc.served 31:0
5      31:0    mc.residue 63:32 residue left after M(m) (section 8.2)
6      31:0    mc.residue 31:0
7      31:16   reserved
7      15:0    crc                                                     CRC-16 (section 5.3)
=====  ======  ======================================================  ================================================================

ds_delay is b(m + 1 + D(m)) − (b(m + 1) + 2 + k(p, m)), in two's complement. The slot lengths that
it needs are fixed in advance (section 4.3), so it is exact during a slew. When mc.hol is 0 the mc
fields other than expected_seq are 0. When uc.valid is 0, uc.port and uc.class are 0, and so are
uc_second.port and uc_second.class when uc_second.valid is 0 (section 20.9). Fields of a matching
that owns no data slot are filled in the same way, and it grants nothing. Bits 18:8 of word 2 are
used in speedup-two mode (section 20.9).

14 Registers
============

14.1 Access
-----------

The APB4 slave decodes PADDR 11:2. PADDR 1:0 and PPROT are ignored. Byte strobes apply to every
writable field. Reads of unmapped addresses return 0 with PSLVERR, writes to them are ignored with
PSLVERR. Writes to read-only registers are ignored without error.

PREADY, PRDATA and PSLVERR are registered. PREADY is high only in the cycle in which a transfer
completes. PRDATA is 0 in every cycle but the completion cycle of a read, and PSLVERR is 0 in every
cycle but the completion cycle of a transfer to an unmapped address. The completion cycle of each
kind of transfer is given in the table below, counting the first cycle of the access phase as 1.

======================================  ==========================================================
Transfer                                Completes in
======================================  ==========================================================
write                                   access cycle 1, no wait state
read                                    access cycle 2, one wait state
write held by a pending commit          the boundary cycle at which COMMIT_PENDING clears
                                        (section 14.2)
any transfer after reset                cycle T + 1 at the earliest (section 3)
======================================  ==========================================================

A read returns the register contents of its last wait state, the cycle before its completion
cycle. A write takes effect at the clock edge that ends its completion cycle. Section 15.2 gives
the outcome of an event that meets a write of its counter or status bit.

14.2 Staging and commit
-----------------------

Staged registers are written into a staging copy and read back from it. A write of 1 to COMMIT
bit 0 sets STATUS.COMMIT_PENDING. If the commit write completes in cycle t, every staged register
takes effect together at the first boundary b with b ≥ t + 2 at which no CFG_LEAD rise is pending,
and COMMIT_PENDING clears at that boundary. A rise that takes effect at b(c) and reserves x0 is
pending at b(c + 1) to b(x0) (section 12.1), so a commit written after it takes effect at
b(x0 + 1) at the earliest. In a build with PLANES of 2 or 4 a rise reserves T data slots and is
pending at b(c + 1) to b(x0 + T − 1) (section 21.5). While COMMIT_PENDING is 1, a write to a
staged register or to COMMIT is held with PREADY low until the boundary, so a later write never
joins an earlier commit. Reads, and writes of other registers, are not held.

14.3 Register map
-----------------

The registers are listed in the table below. "S" marks a staged register.

=======  ====================  ====  ======================================================
Offset   Name                  Type  Fields
=======  ====================  ====  ======================================================
0x000    ID                    RO    0x4C580100
0x004    BUILD                 RO    6:0 PORTS, 10:8 CLASSES, 20:16 SLOT_CYCLES,
                                     24 SPEEDUP_AVAILABLE, 26:25 PLANES_LOG2
0x008    CTRL                  RW S  0 ENABLE (0)
0x00C    COMMIT                WO    0 COMMIT, reads 0
0x010    STATUS                RO    0 COMMIT_PENDING, 1 RUNNING, 2 WAIT_SYNC, 3 SYNC_LOST,
                                     4 SLEWING, 5 INIT_BUSY
0x014    SLOT                  RO    15:0 current slot number (0 while stopped)
0x018    SYNC_CTRL             RW S  1:0 TOLERANCE (1), 11:8 CONFIRM (3), 23:16 LOSS (16)
0x01C    TIMING                RW S  2:0 CFG_DELAY (2), 11:8 CFG_LEAD (0)
0x020    MC_CTRL               RW S  6:0 MC_J (8), 11:8 WEIGHT_A (15), 15:12 WEIGHT_F (1),
                                     20:16 MC_SLOTS (8)
0x024    RESTART_CTRL          RW S  7:0 QUIET_SLOTS (16), latched at b(0) (section 5.7)
0x028    MODE                  RW    0 SPEEDUP (0), written only while stopped (section 20.2)
0x02C    PLANE_ENABLE          RW S  PLANES − 1:0 one bit per plane (all planes 1)
0x030    IN_ENABLE_LO          RW S  31:0 inputs 31 to 0 (all ports 1)
0x034    IN_ENABLE_HI          RW S  31:0 inputs 63 to 32 (all ports 1)
0x038    OUT_ENABLE_LO         RW S  31:0 outputs 31 to 0 (all ports 1)
0x03C    OUT_ENABLE_HI         RW S  31:0 outputs 63 to 32 (all ports 1)
0x040    INT_STATUS            W1C   12:0 one bit per event (section 15)
0x044    INT_ENABLE            RW    12:0 (0)
0x080    COUNTER[0..12]        RC    32-bit event counters, at 0x080 + 4·event
0x0C0    PLANE_GRANTS[q]       RC    32-bit grant counter of plane q, at 0x0C0 + 4·q
                                     (section 21.7)
0x100    LAUNCH_OFFSET[p]      RW S  5:0 offset of port p (0), at 0x100 + 4·p
0x200    LANE_PHASE[p]         RO    4:0 phase, 8 VALID, at 0x200 + 4·p
0x300    TX_LANE_ENABLE_LO[q]  RW S  31:0 inputs 31 to 0 into plane q, at 0x300 + 8·q
                                     (all ports 1)
0x304    TX_LANE_ENABLE_HI[q]  RW S  31:0 inputs 63 to 32 into plane q, at 0x304 + 8·q
                                     (all ports 1)
0x340    RX_LANE_ENABLE_LO[q]  RW S  31:0 outputs 31 to 0 from plane q, at 0x340 + 8·q
                                     (all ports 1)
0x344    RX_LANE_ENABLE_HI[q]  RW S  31:0 outputs 63 to 32 from plane q, at 0x344 + 8·q
                                     (all ports 1)
=======  ====================  ====  ======================================================

Reset values are in parentheses. Enable bits of ports at PORTS or above read 0 and cannot be set.
LAUNCH_OFFSET and LANE_PHASE of a port at PORTS or above are unmapped. Out-of-range values are
stored as written and act as the limits stated in this document: CFG_DELAY 0 acts as 1, CFG_LEAD
above S − 2 as S − 2 (above H − 2 as H − 2 in speedup mode with PLANES = 1), MC_J above 64 as 64,
MC_SLOTS above 16 as 16, LAUNCH_OFFSET above 2·S as 2·S, CONFIRM 0 as 1 and LOSS 0 as 1. A
counter ("RC") saturates at 0xFFFFFFFF. A read leaves it unchanged, and a write of any value with
at least one strobe set clears it (section 15.2).

PLANES_LOG2 is 0, 1 or 2 for one, two or four planes. PLANE_ENABLE, PLANE_GRANTS and the lane
enables exist only in builds with PLANES of 2 or 4, and only for the planes q below PLANES. Every
other address of these registers is unmapped, as are all of them in a build with one plane. Bits of
PLANE_ENABLE at PLANES or above read 0 and cannot be set. The plane and lane enables are staged
like the port enables, and section 21.2 gives what they do.

15 Counters and Interrupts
==========================

15.1 Events
-----------

Every event has a counter and an interrupt status bit. An event is counted once per lane, port or
pair it concerns, so one cycle can add several counts. The events are listed in the table below,
with the cycle E in which each count is raised. In it, t is the cycle in which the last word of the
request message is on ``ctl_word_i``, and m is the slot in which the lane update that holds the
field is applied (section 5.4).

======  ==============  ==============================================  =============================
Number  Event           Raised by                                       Raised in cycle E
======  ==============  ==============================================  =============================
0       CRC_ERROR       a request message with a bad CRC                t + 2
1       SEQ_GAP         a sequence number other than the expected one   t + 2
2       LANE_DROP       a message discarded because the lane buffer     t + 2
                        was full
3       LANE_SLIP       a message placed behind another in the lane     t + 2
                        buffer
4       FIELD_ERROR     a message with at least one bad field           t + 2
5       REFRESH_DROP    a refresh whose ack tag is older than the       b(m) + 1
                        history
6       VOQ_CLAMP       a VOQ (input, output) pair with a counter       b(m) + 2 + 2·k + (i mod 2),
                        clamped                                         input i, k below
7       CREDIT_DROP     a credit report whose tag is outside the        b(m + 1) + 1
                        history
8       CREDIT_CLIP     a credit report below the grants in flight      b(m + 1) + 1
9       ANNOUNCE_DROP   an announce out of order or to a full queue     b(m + 1) + 1
10      RESYNC          a slew planned                                  the cycle after the one in
                                                                        which the pulse that confirms
                                                                        the slew is seen (section 4.2)
11      SYNC_LOSS       sync lost                                       the boundary at which the
                                                                        count of slots without a
                                                                        pulse is first at or above
                                                                        LOSS (section 4.4)
12      LAUNCH_LATE     a grant message that starts after its launch    the cycle in which word 0 of
                        cycle (section 13.1)                            the message is on
                                                                        ``gnt_word_o``
======  ==============  ==============================================  =============================

The counters of one input's VOQs are updated one operation at a time, so a VOQ_CLAMP of the pair
(i, o) is raised with the last operation of input i in slot m that names output o. Its number k is
given in the table below. Only operations that are present count: a grant of M(m − 1), an
increment with a nonzero count that passed the field checks, and a refresh that is used.

===  ===================================
k    Operation of input i in slot m
===  ===================================
0    unicast grant of M(m − 1)
1    increment 0
2    increment 1
3    refresh used as in section 6.2
===  ===================================

Events are raised only while the scheduler runs, from b(0) on. Control link words, sync pulses
and APB transfers before b(0) raise none. LAUNCH_LATE stays 0 while the launch rule of
section 13.1 holds.

15.2 Counters, status and interrupt
-----------------------------------

A count raised in cycle E is added to its counter and sets its INT_STATUS bit a fixed number of
cycles later. A write to INT_STATUS clears each bit written 1, INT_ENABLE takes the written value,
and a write of any value with at least one strobe set to a counter clears it. ``irq_o`` in every
cycle is 1 exactly when INT_STATUS & INT_ENABLE was nonzero in the cycle before. The table below
gives the first cycle in which each change is seen, for an event raised in cycle E and for a
write that completes in cycle W (section 14.1).

=================================================================================  ===========
Change                                                                             First seen
=================================================================================  ===========
counter includes the count                                                         E + 3
INT_STATUS bit set                                                                 E + 3
``irq_o`` rises, when the bit is enabled and no enabled bit was set before         E + 4
counter cleared                                                                    W + 1
INT_STATUS bits cleared                                                            W + 1
INT_ENABLE changed                                                                 W + 1
``irq_o`` falls, when the write clears or masks the last enabled bit that is set   W + 2
=================================================================================  ===========

A read sees SYNC_LOST set and SLEWING cleared from the boundary at which they change, and SYNC_LOST
cleared and SLEWING set from the cycle after the one in which the pulse that clears or confirms them
is seen. LANE_PHASE shows the phase of a message from cycle t + 2 (section 15.1), the cycle of its
events.

A read returns the contents of its last wait state (section 14.1), so it includes a count exactly
when that wait state is at or after the cycle in which the count is first seen. Counts and status
bits are therefore exact in any read made once the block has had no event for a slot.

A count that would first be seen in the cycle after a write's completion cycle meets that write.
It sets its INT_STATUS bit whatever value a write of INT_STATUS has, and it is lost when the write
clears its counter. Every other count is either seen before the write takes effect, and cleared
with it, or after it.

The plane grant counters of a build with PLANES of 2 or 4 (section 21.7) follow the counter rows
of the table above and the rule for a count that meets a write. They have no INT_STATUS bit and
never raise ``irq_o``.

16 Errors
=========

The errors and what the block does with each are listed in the table below.

==========================================  ==================================================
Error                                       Action
==========================================  ==================================================
CRC failure                                 message discarded, CRC_ERROR
Sequence gap                                message used, SEQ_GAP
Third message in the lane buffer            message discarded, LANE_DROP
Port or class out of range, empty bitmap    that field discarded, FIELD_ERROR
Refresh ack tag older than the history      refresh discarded, REFRESH_DROP
Counter below 0 or above 4095               clamped, VOQ_CLAMP
Credit report below the grants in flight    credit 0, CREDIT_CLIP
Credit report tag outside the history       report discarded, CREDIT_DROP
Announce out of order or queue full         announce discarded, ANNOUNCE_DROP
Sync pulse out of tolerance                 slew after CONFIRM pulses, RESYNC
No sync pulse for LOSS slots                free-running, SYNC_LOST, SYNC_LOSS
==========================================  ==================================================

17 Requests That Meet on One Resource
=====================================

Where two requests can meet on one resource in one slot, the outcome is fixed as listed below.

* Increments, a refresh and a grant decrement on one VOQ: section 6.1. The refresh wins, less the
  grants after its ack tag, and the result is clamped once.
* A credit report and a grant on one output: the report accounts for the grant (section 7.1).
* Two messages of one lane in one slot: the second is applied one slot after the first. LANE_SLIP
  is raised when the second is placed while the first is still in the lane buffer (section 5.4), so
  not when the second ends after the cut-off and the first leaves at that edge. A third is discarded
  with LANE_DROP. A slot with no message drains one.
* An announce to a full queue: discarded with ANNOUNCE_DROP, and E does not advance, so the line
  card sends it again.
* An announce and the retire of the HOL cell in one slot: the retire is made first, so the freed
  place can take the announce.
* A commit during a slew: the commit takes effect at its boundary and the slew goes on.
* A commit and a write of a staged register: the write waits (section 14.2).
* A commit while a CFG_LEAD rise is pending: the commit waits until b(x0 + 1) at the earliest, and
  COMMIT_PENDING stays 1 until it takes effect (sections 12.1 and 14.2).
* A CFG_LEAD rise and a CFG_DELAY fall in one commit, or a rise after a fall: the reserved data
  slot lies above every data slot that the earlier matchings own (section 11.2).
* A restart message and a later message of the same lane in one slot: both enter the lane buffer
  in order; the second is handled normally.
* Unicast and multicast on one input or output: section 11.1.
* Plane and lane enables against turns, CFG_DELAY and CFG_LEAD changes in a build with PLANES of 2
  or 4: section 21.10.

18 Line-Card Protocol
=====================

The block relies on the following behaviour of line cards, which the testbench models.

* Timing. A line card takes the block's boundaries from its grant link. Word 0 of a grant message
  arrives 2 + k cycles after b(m + 1) plus the fiber delay, and the message carries k, so the
  line card subtracts k and its request timing does not move when an offset changes. It uses
  ds_delay to time its cells for data slot m + 1 + D(m), which stays exact during a slew.
* Requests. One message per slot, with seq incremented per message, completing near the middle of
  the cut-off window (section 5.8). Every message carries a credit report and, in rotation, a
  refresh of one VOQ.
* Multicast. Announces are sent in sequence order with go-back-N on mc.expected_seq. A lost grant
  message is healed from mc.residue, because the line card sends the outputs that it did not serve
  again as a new cell.
* Restart. A line card that sees restart = 1 empties its request state (not its queues), numbers
  its HOL multicast cell 0 and sends restart_ack = 1, with that announce, in every message until a
  grant message with restart = 0 arrives. Only the first such message is the restart message, so
  repeated acknowledgements cannot deliver a cell twice.
* Retired cells. When mc.hol is 0, the cells numbered below mc.expected_seq − 1 have retired. Cell
  mc.expected_seq − 1 counts as retired only once an earlier grant message showed the same
  mc.expected_seq, because an announce taken into an empty queue at b(m + 1) is already counted in
  the grant message of M(m) but was not yet HOL in M(m).
* Order. Multicast cells of one input reach each output in announce order as long as no grant
  message of that input is lost and no copy is pruned. A copy announced again after a lost grant
  message can reach its output after a later cell.
* Planes. In a build with PLANES of 2 or 4 a line card also follows section 21.8.

19 Unit Interfaces
==================

19.1 Units
----------

The units and what each drives are listed in the table below. Struct types are defined in
``lx_pkg``.

==========  ================================================================================
Unit        Drives
==========  ================================================================================
lx_slot     lx_timebase_t, D(m), turn of each matching, active offsets, ds_delay base,
            configuration launch strobe, sync status and events
lx_crx      one lx_update_t per lane for the current slot, live ports, lane phases, lane
            events
lx_voq      request matrix (voq_row_t per input), init busy, VOQ events
lx_cred     input and output eligibility masks, per matching with planes, credit events
lx_mcib     lx_mc_request_t per input to lx_mcsel, lx_mc_status_t per input to lx_ctx,
            announce events
lx_mcsel    one-hot multicast grant of each output
lx_ucm      lx_uc_match_t per input
lx_merge    final matching: lx_match_info_t, lx_in_grant_t per input, lx_out_grant_t per output,
            idle input vector
lx_xcfg     configuration buses, one per plane
lx_ctx      grant links
lx_csr      lx_cfg_t (active values), APB read data, counters, plane grant counters, interrupt
==========  ================================================================================

19.2 Slot schedule
------------------

Every unit keys its stages to the cycle in slot c of ``lx_timebase_t``. A slot can be as short as
S − 1 cycles, so the loop from one final matching to the next ends by cycle S − 2. No path of this
loop needs more than one cycle, and none is timed as a multicycle or false path. The work of each
cycle is given in the table below, where U = UC_ITERATIONS (section 10.1).

==============  ================================================================================
Cycle           Work
==============  ================================================================================
last cycle      lane buffers release the updates of the next slot (registered at the edge ending
                it)
c0              final matching of M(m − 1) and updates of slot m are visible; VOQ request capture
                with the correction of section 6.3; credit update; residue, fanout count, age,
                retire and promote; pointer update; first VOQ RAM read of slot m
c1              eligibility masks visible; unicast grant 1; multicast valid and weight
c2              unicast accept 1; multicast pairwise compare
c3 to c7        multicast rank (c3), least-rank requester of each output (c4, c5), effective ranks
                (c5), threshold (c6), OPI, weighted stage and early pick (c7), and at S = 10 the
                holder of each rank (c6) and the round-robin search (c7)
c3 to c(2·U)    further unicast iterations, grant at odd and accept at even cycles
c8              multicast round-robin completion and final pick (c9 where S ≥ 12, the final
                pick alone at S = 10)
c(S − 2)        merge; final matching of M(m) registered at the edge ending this cycle
c0 to c8        VOQ RAM read-modify-writes of slot m (c0 to c10 where S ≥ 12), flags valid by
                the edge ending c(S − 2)
==============  ================================================================================

Where S ≥ 11 the multicast grant is registered at the end of c8 and the merge reads flops only.
Where S ≥ 12 the selection with capacity of section 20.6 takes the spare cycle before the merge,
so from the roots on every stage of ``lx_mcsel`` loads one cycle later, in both modes. At S = 10
the merge falls in c8, so the round-robin search on the OPI window is registered at the end of c7,
and only the select between its candidate and the early pick shares c8 with the merge. The window
is then not registered. The valid requester that holds each rank is registered at c6 beside the
threshold, so c7 selects the holder of T and forms the window from its index. The cycle
at whose ending edge each register of the loop loads is given in the table below for every slot
length. Grant and accept registers of ``lx_ucm`` load in every odd and every even cycle of their
range, and the unicast match is also cleared at c0.

==============================================  ========  ========  =========  =========  =========  =========  =========
Register                                        S = 10    S = 11    S = 12     S = 13     S = 14     S = 15     S = 16
==============================================  ========  ========  =========  =========  =========  =========  =========
lx_voq request matrix                           c0        c0        c0         c0         c0         c0         c0
lx_voq RAM writes and request levels            c1 to c8  c1 to c8  c1 to c10  c1 to c10  c1 to c10  c1 to c10  c1 to c10
lx_cred credits and eligibility masks           c0        c0        c0         c0         c0         c0         c0
lx_cred report window, count and balance        c1 to c3  c1 to c3  c1 to c3   c1 to c3   c1 to c3   c1 to c3   c1 to c3
lx_mcib HOL cell, fanout count and age term     c0        c0        c0         c0         c0         c0         c0
lx_mcib valid, request row and weight           c1        c1        c1         c1         c1         c1         c1
lx_mcsel rp, j                                  c0        c0        c0         c0         c0         c0         c0
lx_mcsel rp thermometers                        c1        c1        c1         c1         c1         c1         c1
lx_mcsel pairwise compare, valid flags          c2        c2        c2         c2         c2         c2         c2
lx_mcsel rank                                   c3        c3        c3         c3         c3         c3         c3
lx_mcsel lower levels of the minimum trees      c4        c4        c4         c4         c4         c4         c4
lx_mcsel roots                                  c5        c5        c5         c5         c5         c5         c5
lx_mcsel effective ranks and pair sums          c5        c5        c6         c6         c6         c6         c6
lx_mcsel threshold, weighted ranks              c6        c6        c7         c7         c7         c7         c7
lx_mcsel holder of each rank                    c6        none      none       none       none       none       none
lx_mcsel OPI window                             none      c7        c8         c8         c8         c8         c8
lx_mcsel weighted flag, early pick              c7        c7        c8         c8         c8         c8         c8
lx_mcsel round-robin candidate                  c7        none      none       none       none       none       none
lx_mcsel multicast grant                        none      c8        c9         c9         c9         c9         c9
lx_ucm pointers                                 c0        c0        c0         c0         c0         c0         c0
lx_ucm grants                                   c1 to c5  c1 to c7  c1 to c7   c1 to c9   c1 to c9   c1 to c11  c1 to c11
lx_ucm accepts, unicast match, taken outputs    c2 to c6  c2 to c8  c2 to c8   c2 to c10  c2 to c10  c2 to c12  c2 to c12
lx_merge slot ratio accumulator                 c0        c0        c0         c0         c0         c0         c0
lx_merge data slot, ownership, reserved slot    c1        c1        c1         c1         c1         c1         c1
lx_merge copies of the eligibility masks        c1        c1        c1         c1         c1         c1         c1
lx_merge final matching                         c8        c9        c10        c11        c12        c13        c14
==============================================  ========  ========  =========  =========  =========  =========  =========

In speedup mode ``lx_ucm`` runs M(m,0) in the first ceil(U / 2) iterations and M(m,1) in the
rest, on the cycles of the table, so the match of sub-slot 0 is final at the edge ending
c(2·ceil(U / 2)) and that of sub-slot 1 at the edge ending c(2·U). The second-least rank trees
of ``lx_mcsel`` load with the minimum trees, and in S ≥ 12 builds the early pick gives way to the
round-robin candidates at c8.

The default build and every build with S ≥ 11 are timed at 585.9375 MHz. A build with S = 10 is
timed at 488.28 MHz (a 2,048 ps period), so that its slot of ten cycles also lasts 20.48 ns. The
path from the round-robin candidate and early pick flops of ``lx_mcsel`` through the final pick and
the merge to the final matching register then has one such period.

The final matching of M(m) is valid from the cycle after its merge until the merge of M(m + 1).
The update of a lane for slot m is valid from b(m) until the last cycle of slot m. The
eligibility masks for M(m) are valid from c1 of slot m to the end of the slot.

19.3 Unit ports
---------------

Every unit has ``clk`` and ``rst_n`` (the synchronized internal reset). Signal names follow
source_destination_meaning, with ``all`` where a signal goes to several units. The ports between
units are listed in the table below, by driving unit. A "start" value is valid in the boundary
cycle in which ``start`` is 1.

=========  ==========================  =============================  ==========================================
Unit       Port                        Type                           Meaning and timing
=========  ==========================  =============================  ==========================================
lx_slot    slot_all_timebase           lx_timebase_t                  running, start, last, cycle, slot
lx_slot    slot_all_ahead              lx_timebase_t                  the same fields for the next cycle
lx_slot    slot_all_delay              logic [DELAY_W-1:0]            D(m) in slot m, latched at b(m)
lx_slot    slot_all_turn_ahead         lx_turn_t                      turn of the matching computed in the slot of the next cycle, changes in the last cycle of slot m − 1
lx_slot    slot_all_turn               lx_turn_t                      turn of M(m), registered, through slot m
lx_slot    slot_ctx_offset             offset_t [PORTS]               k(p, m), valid in the start cycle b(m + 1)
lx_slot    slot_ctx_ds_cycles          logic [7:0]                    b(m + 1 + D(m)) − b(m + 1), start of b(m + 1)
lx_slot    slot_xcfg_prelaunch         logic                          1 in the cycle before a configuration launch
lx_slot    slot_xcfg_data_slot         slot_t                         data slot of that launch, with prelaunch
lx_slot    slot_csr_wait_sync          logic                          STATUS.WAIT_SYNC
lx_slot    slot_csr_sync_lost          logic                          STATUS.SYNC_LOST
lx_slot    slot_csr_slewing            logic                          STATUS.SLEWING
lx_slot    slot_csr_resync_event       logic                          one cycle per planned slew
lx_slot    slot_csr_sync_loss_event    logic                          one cycle when sync is lost
lx_crx     crx_all_update              lx_update_t [PORTS]            update of slot m, from b(m) to its last cycle
lx_crx     crx_all_live                port_vec_t                     ports live in M(m), during slot m
lx_crx     crx_csr_phase               cycle_t [PORTS]                LANE_PHASE values
lx_crx     crx_csr_phase_valid         port_vec_t                     LANE_PHASE VALID bits
lx_crx     crx_csr_event               logic [4:0][PORTS-1:0]         CRC_ERROR to FIELD_ERROR, per lane
lx_voq     voq_ucm_request             voq_row_t [PORTS]              requests of M(m), from c1 to the slot end
lx_voq     voq_ucm_request_second      voq_row_t [PORTS]              counts of two or more after M(m − 1), same timing
lx_voq     voq_csr_init_busy           logic                          RAM clear running
lx_voq     voq_csr_event               logic [1:0][PORTS-1:0]         REFRESH_DROP, VOQ_CLAMP, one bit per source
lx_cred    cred_all_in_mask            port_vec_t                     eligible inputs of M(m), c1 to slot end
lx_cred    cred_ucm_in_mask_next       port_vec_t                     the value that cred_all_in_mask loads, in c0
lx_cred    cred_all_out_mask           port_vec_t                     eligible outputs of M(m), c1 to slot end
lx_cred    cred_all_out_mask_second    port_vec_t                     outputs eligible in sub-slot 1, same timing
lx_cred    cred_all_in_match           port_vec_t [2]                 inputs of each matching of M(m), c1 to slot end
lx_cred    cred_ucm_in_match_next      port_vec_t [2]                 the value that cred_all_in_match loads, in c0
lx_cred    cred_all_out_match          port_vec_t [2]                 outputs of each matching of M(m), c1 to slot end
lx_cred    cred_csr_event              logic [1:0][PORTS-1:0]         CREDIT_DROP, CREDIT_CLIP per output
lx_mcib    mcib_mcsel_request          lx_mc_request_t [PORTS]        from c2 to c(S − 2)
lx_mcib    mcib_ctx_status             lx_mc_status_t [PORTS]         status of M(m), start cycle b(m + 1)
lx_mcib    mcib_csr_event              port_vec_t                     ANNOUNCE_DROP per input
lx_mcsel   mcsel_merge_grant           port_vec_t [2][PORTS]          one-hot input per sub-slot and output, from c10 (c9 at S = 11, c8 at S = 10) to c(S − 2)
lx_ucm     ucm_merge_match             lx_uc_match_t [2][PORTS]       unicast pair per sub-slot and input, in c(S − 2)
lx_ucm     ucm_merge_taken             port_vec_t [2]                 outputs of those pairs per sub-slot, same timing
lx_merge   merge_all_info              lx_match_info_t                final matching and its turn, from c(S − 1) to next merge
lx_merge   merge_all_in_grant          lx_in_grant_t [PORTS]          final grants per input, same timing
lx_merge   merge_all_out_grant         lx_out_grant_t [2][PORTS]      final grant per sub-slot and output, same timing
lx_merge   merge_all_idle              port_vec_t [2]                 inputs granted nothing in each sub-slot, same timing
lx_merge   merge_all_live              port_vec_t                     ports live in this matching, same timing
lx_merge   merge_csr_reserved          slot_t                         last data slot reserved by the last CFG_LEAD rise, from c2 of its slot
lx_ctx     ctx_csr_event               port_vec_t                     LAUNCH_LATE per port, cycle E of section 15.1
lx_csr     csr_all_cfg_ahead           lx_cfg_t                       active registers of the next cycle
lx_csr     csr_merge_rise_ahead        logic                          1 in the last cycle before a boundary that takes a rise
=========  ==========================  =============================  ==========================================

Sub-slot 1 of every matching port is empty in normal mode, and its idle vector then holds every
input. ``lx_in_grant_t`` carries the union served set, the two multicast sub-slot bits and one
unicast pair per sub-slot. The final matching registers hold an empty matching with ``valid`` 0
until M(0) is merged. The last data slot that a CFG_LEAD rise reserves is x0, or x0 + T − 1 in a
build with PLANES of 2 or 4 (section 21.5).

In a build with PLANES of 2 or 4, a sub-slot index of these ports is the matching index k of
section 21.1. ``lx_turn_t`` holds plane(k) and a working bit for each matching, and working[k] is
1 when matching k has an enabled plane. ``slot_all_turn_ahead`` is formed in the last cycle of
slot m − 1 from ``slot_all_ahead`` and ``csr_all_cfg_ahead``, which then show b(m) and the values
latched at it, and ``slot_all_turn`` is its register. A unit reads the turn from these two ports
while M(m) is computed, and from the field ``turn`` of ``merge_all_info`` afterwards. The match
ports of ``lx_cred`` carry the masks of section 21.3, and with PLANES of 2 or 4 the masks of the
same timing are their aggregates: ``cred_all_in_mask``, ``cred_ucm_in_mask_next`` and
``cred_all_out_mask`` are the OR over the matchings, and ``cred_all_out_mask_second`` is the AND
with K = 2 and 0 with K = 1. ``lx_csr`` also takes ``merge_all_info`` and ``merge_all_out_grant``
for the plane grant counters. With PLANES = 1 both matchings use plane 0 and the match ports carry
the masks of sections 7.2 and 20.3.

Consumers that need a value latched at b(m) while they work on M(m) in slot m + 1 keep their own
copy, because the active registers may change at b(m + 1). The event vectors of ``lx_csr`` count
one per set bit per cycle.

19.4 Stage strobes and configuration copies
-------------------------------------------

At 64 ports the timebase and the active configuration reach tens of thousands of flops, so no
unit forms a flop enable from ``slot_all_timebase``, and ``lx_csr`` gives the active registers
only as ``csr_all_cfg_ahead``. Each unit decodes its stage strobes from ``slot_all_ahead`` into
flops of its own (``lx_stage_strobe``), and loads every configuration field it uses into a
register of its own from ``csr_all_cfg_ahead`` in every cycle. A local strobe therefore equals, in
every cycle, the decode of ``slot_all_timebase`` that it replaces, and a local copy equals the
field of the active register, so no cycle at the ports moves and every value is still the one
latched at the boundary that section 4.5 gives. The slot number may still be read from
``slot_all_timebase`` as data.

Where one strobe or field enables or feeds more than a few thousand flops at 64 ports, the unit
keeps one copy per group of STROBE_GROUP (8) ports. Synthesis is kept from merging the copies.

The ahead view is exact in running, start, cycle and slot. Its ``last`` holds only when the next
cycle runs, because the sync pulse that starts the scheduler cuts the stopped slot short without
notice (section 4.2), so a strobe of ``last`` is always gated by ``running``. ``lx_csr`` keeps its
commit on ``slot_all_timebase.last``, because a commit must also apply while the scheduler is
stopped. The first cycle after reset shows the reset state of the timebase (running 0, start 1,
cycle 0, last 0, slot 0) and the reset configuration, and every local strobe and copy resets to
the value that its source has in that state.

20 Speedup-Two Mode
===================

20.1 Sub-slots
--------------

In speedup-two mode the crossbar runs at twice the port rate. Every data slot is split into two
sub-slots, and every matching M(m) is a pair of matchings, M(m,0) and M(m,1), one for each
sub-slot of the data slot that M(m) owns. Each sub-slot is a full crossbar configuration. An output
receives at most one input in a sub-slot, and an input sends at most one cell in a sub-slot, either
one unicast cell or its multicast HOL cell to a set of outputs. An output can therefore receive two
cells per slot into its egress buffer, and the egress credits pace them.

Both matchings of slot m are computed in slot m from the same state, which includes every grant of
both matchings of M(m − 1), and both are registered at the merge in c(S − 2). The request-to-grant
latency stays three slots, to the earliest grant in either sub-slot. Control links, request
messages, lane buffers, CRC, sequence and restart handling, the slot timebase, the grant message
timing and every error action are the same in both modes. Every rule of sections 4 to 19 holds in
speedup mode except where this section changes it, and a rule stated for "the matching" holds per
sub-slot.

A build with PLANES of 2 or 4 has no sub-slots. The two matchings of a slot go to two planes at the
same time, each word is held for whole slots, and section 21 gives the rules that change. They are
the eligibility of sections 20.3 and 20.5, which also takes the lanes of each plane, the placement
of section 20.7, which then applies in every slot, the configuration bus and lead limit of sections
20.2 and 20.8, and the meaning of the grant message fields of section 20.9. Wherever this section
says sub-slot k, a planes build reads matching k.

20.2 Mode selection
-------------------

The mode is set by MODE.SPEEDUP (register MODE at 0x028, bit 0, reset 0), which is not staged. A
write of MODE completes with no wait state, is never held by COMMIT_PENDING and never raises
PSLVERR. Bit 0 takes PSTRB[0] as any field, and bits 31:1 read 0. A write while
STATUS.RUNNING is 1 is ignored without error, so MODE always reads back the acting mode. The mode
of a run is the value of MODE in cycle b(0): a write that completes in the cycle before b(0) sets
the mode of the run, and a write that completes in b(0) or later is ignored. The scheduler stops
only by reset, which returns MODE to 0.

The mode exists in builds with S ≥ 12, and BUILD bit 24 (SPEEDUP_AVAILABLE) is 1 in them. In
builds with S < 12 MODE reads 0 and cannot be set, because the VOQ bank operations and the longer
multicast selection do not fit their slots. Normal mode is the same in every build, cycle for
cycle.

While the mode is active in a build with PLANES = 1, CFG_LEAD acts as at most H − 2, where
H = floor(S / 2), because the word of sub-slot 1 is launched H cycles after the word of sub-slot 0
and must follow the merge. A planes build keeps the limit of S − 2 in both modes. TIMING
still reads back the value written. The rise and fall rules of section 12.1 compare the values that
act.

20.3 Eligibility and credits
----------------------------

For M(m), input eligibility is that of section 7.2 in both sub-slots. Output o is eligible in
sub-slot 0 as in section 7.2, with a credit after M(m − 1) of at least 1, and in sub-slot 1 when it
is also eligible in sub-slot 0 and its credit after M(m − 1) is at least 2.

Every grant in either sub-slot takes one credit, so an output granted in both sub-slots of M(m)
takes two. The credit history of section 7.1 keeps, per output and data slot, the number of grants
(0, 1 or 2) of the matching that owns it, and a report sets the credit to F less the sum of those
numbers over the data slots after T up to H. Without a report the credit falls by the number of
grants to o in M(m). An output is therefore never granted more cells than its credit, and the merge
needs no credit count.

20.4 VOQ state and requests
---------------------------

Each input can get one unicast grant per sub-slot, to one VOQ or to two. In slot m every counter
subtracts every unicast grant of M(m − 1) to its VOQ, one or two, and otherwise takes the updates
of section 6.1. A refresh subtracts, as G of section 6.2, every unicast grant to its VOQ in both
sub-slots of the matchings after its ack tag.

Let n be the counter after the updates of slot m − 1, less the unicast grants of M(m − 1) to that
VOQ, and let g be 1 when M(m,0) grants that VOQ and 0 otherwise. Input i requests output o in class
c in M(m,0) when n ≥ 1, and in M(m,1) when n − g ≥ 1. A VOQ that holds two cells can therefore be
granted in both sub-slots, and a VOQ that holds one cell only once. In normal mode the requests
are those of section 6.3.

The operations of one input in slot m are those of section 15.1 with a fifth, numbered k = 4, for
the unicast grant of sub-slot 1 when it names another output than the grant of sub-slot 0. The
operation k = 0 applies every grant of M(m − 1) to the output of sub-slot 0's grant, or of sub-slot
1's grant when sub-slot 0 has none. VOQ_CLAMP of an operation k is raised in cycle
b(m) + 2 + 2·k + (i mod 2).

20.5 Unicast matching
---------------------

The UC_ITERATIONS iterations of the slot are split between the two matchings. M(m,0) runs the
first ceil(UC_ITERATIONS / 2) iterations with the requests and eligibility of sub-slot 0, and
M(m,1) runs the rest with those of sub-slot 1, two and two at S = 12. M(m,1) starts with every
input and output unmatched again. Each iteration follows section 10.1, so strict class priority
holds in each sub-slot. A grant of M(m,0) that the merge drops still counts as taken in the
requests of M(m,1).

Each sub-slot has its own grant pointers g[k][o][c] and accept pointers a[k][i][c], 0 after
reset. The pointers of sub-slot k move as in section 10.2, for the unicast pairs of M(m,k) that
were matched in the first iteration of M(m,k) and stand in the final matching. In normal mode the
pointers of sub-slot 1 never move.

20.6 Multicast selection with capacity
--------------------------------------

Valid inputs, their request rows, weights and ranks follow section 9.1, with the outputs eligible
in sub-slot 0. The capacity cap(o) of output o is the number of sub-slots in which it is eligible.

Valid input i is effective when it is among the cap(o) valid requesters of least rank of at least
one output o. The threshold T is formed from the effective inputs as in section 9.2, and each
output grants its cap(o) valid requesters of least rank whose rank is at most T. This is the result
of j iterations of the sequential arbiter in which the heaviest remaining input takes one place at
every requested output that has a place left. With j at least the number of effective inputs it is
pure weight-based arbitration with capacity, so the HOL bound holds.

OPI follows section 9.3. Each output then fills its places left with the first requesting valid
inputs, in the order OPI + 1, OPI + 2, ... modulo PORTS, that it has not already granted. An
output's grants fill sub-slot 0 first: the weighted grant of least rank, then the weighted grant of
second-least rank, then the round-robin grants in their order. An input served by outputs in both
sub-slots sends its HOL cell in each of them, to disjoint sets of outputs. In normal mode every
capacity is 1 and the selection is that of section 9.

The served set of section 8.2 is the union of the outputs that serve the input in either sub-slot
of the final matching. The residue shrinks by it once per slot, and the cell retires as in section
8.2.

20.7 Merge
----------

The slot ratio of section 11.1 decides whether M(m) is multicast-first or unicast-first, for both
sub-slots together.

In a multicast-first matching every multicast grant keeps its sub-slot, and the unicast pair
(i, o) of M(m,k) stands only when input i and output o have no multicast grant in sub-slot k.

In a unicast-first matching every unicast pair stands. The multicast grants of each output o are
then placed. Let a be the grant that the selection put into sub-slot 0 and b the one in sub-slot
1, if any. Grant x from input i can take sub-slot k when o is eligible in k and neither o nor i has
a unicast pair in k. The first feasible placement of the list below is taken, and a grant left out
of it is dropped.

#. a in sub-slot 0 and b in sub-slot 1
#. a in sub-slot 1 and b in sub-slot 0
#. a alone in sub-slot 0
#. a alone in sub-slot 1
#. b alone in sub-slot 0
#. b alone in sub-slot 1

The placements of each output are independent, because one input can send its HOL cell to several
outputs in one sub-slot. In a build with PLANES of 2 or 4 the list places the multicast grants of
multicast-first slots too (section 21.3). Section 11.2 applies to both sub-slots: a matching that
owns no data slot is empty in both, and a reserved data slot carries two empty words.

20.8 Configuration bus
----------------------

This section holds for builds with PLANES = 1. Section 21.5 gives the buses of a planes build.

Data slot x carries two configuration words. The word of sub-slot 0 is launched in cycle
b(x) − L(x), as in section 12.1, and the word of sub-slot 1 exactly H cycles later, in cycle
b(x) + H − L(x). ``xcfg_valid_o`` is 1 in both launch cycles. Each word is held until the next
launch, so a slewed slot lengthens or shortens the word of sub-slot 1.

Word k carries the grants of sub-slot k of the matching that owns x. A data slot that no matching
owns carries two empty words. The selects of section 12.2 apply to each word, and the previous
word of the word of sub-slot 1 is the word of sub-slot 0 of the same data slot.

20.9 Grant message
------------------

Every port still gets one grant message per slot, with the layout and timing of section 13. The
unicast field of word 1 is the grant of sub-slot 0, mc.served is the union over both sub-slots,
mc.grant is 1 when that union is not empty and mc.residue is the residue left after the slot. The
bits of word 2 that speedup mode uses are given in the table below. They are 0 in normal mode.

=====  ======  ================  ==============================================================
Word   Bits    Field             Meaning
=====  ======  ================  ==============================================================
2      18      uc_second.valid   input p has a unicast grant in sub-slot 1
2      17:12   uc_second.port    its output
2      11:10   uc_second.class   its class
2      9       mc.subslot1       input p sends its HOL cell in sub-slot 1
2      8       mc.subslot0       input p sends its HOL cell in sub-slot 0
2      7:2     reserved
=====  ======  ================  ==============================================================

A line card sends in sub-slot k the unicast cell of the grant of sub-slot k, or its HOL cell when
the multicast bit of sub-slot k is 1. The crossbar copies the HOL cell to every output whose word k
selects port p.

21 Crossbar Planes
==================

A fabric can be built of P parallel crossbar planes, where P is the build parameter PLANES. Each
port then has one lane to each plane, a transmit lane from its line card into the plane and a
receive lane from the plane to its egress buffer, and a cell crosses the fabric whole on one lane.
The lanes run at K/P of the port rate, so each plane holds a configuration for several slots, and
the fabric keeps running when a plane or a lane is out of service. This section holds for builds
with PLANES of 2 or 4. The rules of sections 4 to 20 hold in them except where this section
changes them, and a rule stated for a configuration word holds per plane. A build with PLANES = 1 is
the block of sections 1 to 20.

21.1 Turns
----------

Each slot still yields K matchings, K = 1 in normal mode and K = 2 in speedup-two mode, computed as
sections 4 to 11 and 20 give. Matching k of M(m) goes to one plane, plane(k), and its word is held
there for T = P / K slots. In this section T is this turn length, not the threshold of section 9.2.
K, and with it T, is fixed for the run at b(0) by MODE.SPEEDUP (section 20.2), so K is 1 in
builds without speedup mode. A planes build with K = 2 has no sub-slots, and both matchings of a
slot are carried at the same time on two planes. The turn lengths are given in the table below.

======  ===  ===
PLANES  K    T
======  ===  ===
2       1    2
2       2    1
4       1    4
4       2    2
======  ===  ===

Data slot x belongs to turn group g(x) = x mod T and has turn number n(x) = floor(x / T). The planes
of turn group g are K·g to K·g + K − 1. Matching M(m) is meant for data slot x = m + 1 + D(m)
(section 11.2), and its turn, the plane of each of its matchings, is formed from x, the mode and
PLANE_ENABLE latched at b(m). With K = 2 the pair rotation is r(x) = n[0] XOR n[4], where n[b] is
bit b of n(x). The turn rule is given in the table below, with g = g(x) and r = r(x).

===  ===================================================  ================  ===================
K    Condition                                            Matching 0        Matching 1
===  ===================================================  ================  ===================
1    none                                                 plane g           none
2    plane 2g + r is enabled, or 2g + 1 − r is disabled   plane 2g + r      plane 2g + 1 − r
2    plane 2g + r is disabled and 2g + 1 − r is enabled   plane 2g + 1 − r  plane 2g + r, empty
===  ===================================================  ================  ===================

A matching whose plane is disabled is empty. A turn with one working plane is a K = 2 turn in which
exactly one plane of the pair is enabled, so matching 0 goes to the enabled plane and matching 1 is
empty. The turn of a matching that owns no data slot is formed in the same way from the data slot
that it is meant for, and it is seen only in the grant message (section 21.6).

Matching 0 has the first pick and carries more grants than matching 1. The rotation gives each
plane of a pair matching 0 in 16 of every 32 turns, and bit 4 of n keeps the rotation from
following the 16-turn cycle of the slot ratio (section 21.4).

21.2 Plane and lane enables
---------------------------

The registers that take planes and lanes out of service are given in the table below. Each
direction of a lane has its own enable, because the two fibers of a lane fail apart.

===================  ====  =====================================================  =========================
Register             Bit   Meaning when set                                       Used by
===================  ====  =====================================================  =========================
PLANE_ENABLE         q     plane q is in service                                  every matching on plane q
TX_LANE_ENABLE[q]    i     the lane from line card i into plane q is in service   input i
RX_LANE_ENABLE[q]    o     the lane from plane q to egress o is in service        output o
===================  ====  =====================================================  =========================

All three are staged, reset to all ones, and latched at b(m) for M(m). A commit that takes effect
at b(c) therefore applies to M(c) and the matchings after it, which own data slot c + 1 + D(c) and
the data slots after it unless CFG_DELAY has just fallen (section 21.10). The words already
computed for earlier data slots are launched and held as computed. A cell granted before the commit
is carried even on a plane or lane that the commit disables, and no data slot that M(c) or a later
matching owns carries a grant on a disabled plane or lane.

Input i reaches output o when some enabled plane q has both bit i of TX_LANE_ENABLE[q] and bit o of
RX_LANE_ENABLE[q] set. The reach matrix is formed from the active registers once per commit, at
the boundary at which the commit takes effect, so the reach of M(m) follows the values latched at
b(m). It restricts the residue update of section 8.2, and the residue left after M(m) is
residue & ~served & OUT_ENABLE & reach(i), where reach(i) holds the outputs that input i reaches.
Residue bits of outputs that the input does not reach are therefore pruned from the first matching
of the commit on, as those of a disabled output are. Without this pruning, a residue that holds
only such outputs would leave its input invalid for good, and its cell would never retire. With
every plane disabled no input reaches any output, so every HOL cell retires with the first matching
in which it is HOL. Unicast VOQs between ports that do not reach each other keep their counts and
receive no grant.

21.3 Matchings
--------------

Let q = plane(k) be the plane of matching k of M(m). The eligibility of sections 7.2 and 20.3
becomes the following for matching k.

* Input i takes part in matching k when it is eligible under section 7.2, plane q is enabled and
  bit i of TX_LANE_ENABLE[q] is set.
* Output o takes part in matching k when it meets the conditions of section 7.2 other than the
  credit, plane q is enabled, bit o of RX_LANE_ENABLE[q] is set, and its credit after M(m − 1) is at
  least one more than the number of earlier matchings of the slot in which o takes part.

With K = 1 only matching 0 exists. With K = 2 a receive lane that is down on the plane of matching
0 does not cost its output the credit place in matching 1, and with all planes and lanes enabled
these are the rules of sections 7.2 and 20.3. Each grant in either matching takes one credit
(section 20.3). The final matching holds no grant of matching k from an input or to an output that
does not take part in matching k.

With K = 1 the unicast matcher works as in normal mode, with the inputs and outputs of matching 0.
With K = 2, M(m,0) and M(m,1) run the iterations of section 20.5 with the inputs and outputs of
matchings 0 and 1. In a turn with one working plane all iterations of the slot run for M(m,0),
as in normal mode, and M(m,1) is empty. The requests of M(m,1) follow section 20.4 and the
pointers section 20.5, so the pointers of matching k move only for pairs of M(m,k), whichever plane
matching k goes to.

Multicast selection follows section 9 with K = 1 and section 20.6 with K = 2. An input is valid
when it takes part in a matching of the slot, holds a HOL cell, and its residue has an output that
takes part in a matching of the slot. Its request row is its residue restricted to such outputs,
and cap(o) is the number of matchings in which output o takes part.

With K = 1 the merge of section 11 applies to matching 0. With K = 2 the multicast grants of each
output o are placed by the list of section 20.7 in each slot, multicast-first or unicast-first.
Grant x from input i can take matching k when both o and i take part in matching k and, in a
unicast-first slot only, neither o nor i has a unicast pair in matching k. In a multicast-first
slot no unicast pair counts in the placement, and the unicast pair (i, o) of M(m,k) then stands
only when neither i nor o has a multicast grant in matching k. In a unicast-first slot every
unicast pair stands. A grant that fits no matching is dropped, and its output stays in the residue
of the input. With all planes and lanes enabled, each grant of a multicast-first slot keeps the
matching that the selection gave it, as in section 20.7.

21.4 Slot ratio
---------------

The accumulator of section 11.1 steps only for the matchings M(m) with m mod T = 0, with the
MC_SLOTS latched for that matching. M(m + 1) to M(m + T − 1) take its decision and leave the
accumulator unchanged. While CFG_DELAY is constant, the T matchings that share a decision cover
each turn group once, so each plane gets MC_SLOTS multicast-first turns in 16 of its own turns.
Stepped in each slot, the accumulator would put all multicast-first matchings on one plane
whenever T divides its period, and disabling that plane would take away the multicast share. With
T = 1 the accumulator steps for each matching, as in section 11.1. A matching that is empty or
owns no data slot takes its decision like any other.

21.5 Configuration buses
------------------------

A planes build has one configuration bus per plane. Bus q is ``xcfg_select_o[q]``,
``xcfg_parity_o[q]`` and ``xcfg_valid_o[q]``, and the rules of section 12 hold per plane and data
slot. Data slot x launches new words in cycle b(x) − L(x) on the planes of its turn group, and only
on them. When M(m) owns x, the plane of matching k takes the word of M(m,k), and both words of a
K = 2 turn are launched in the same cycle. The word is empty where that matching is empty, and on
every plane of the group when no matching owns x. A disabled plane still takes a word in each of
its turns, and the word is empty.

``xcfg_valid_o[q]`` is 1 only in the launch cycles of plane q. The selects and parity of a plane
change only in those cycles and hold through all other cycles, slewed slots and lead changes
included, so each word is held until the next launch on its plane, T data slots later. A word that
carries cells is held for at least the length of the T slots from b(x) to b(x + T).

The selects of section 12.2 are formed per plane, and the previous word of a plane is the last word
launched on it. An output that takes no input in the new word, one whose receive lane on that plane
is disabled included, selects its previous select on that plane when that input is idle in the new
word, and the lowest idle input otherwise. An empty word therefore repeats the selects of the
previous word of its plane.

The words of a data slot come from the matching that owns it, so a matching that owns no data slot
launches no word. After a CFG_DELAY fall the matchings that own no data slot therefore leave every
plane with the words already computed for the data slots that earlier matchings own. After a rise
by d, the d data slots of the gap launch empty words on the planes of their turn groups, and so do
data slots 1 to D(0).

CFG_LEAD acts from 0 to S − 2 in both modes, and larger values act as S − 2. A fall by r lengthens
by r cycles the last word of each plane launched with the old lead. A rise by r that takes effect
at b(c) after b(0) reserves T consecutive data slots, x0 to x0 + T − 1, one of each turn group,
with x0 found as in section 11.2. With T > 1 the last word of a plane before the new lead can
belong to any turn group, so each plane needs one reserved word to absorb the rise. No matching
owns a reserved data slot, so each matching meant for x0 + T − 1 or below is empty, and each
reserved data slot launches empty words with the old lead. The new lead is latched at
b(x0 + T − 1), and the word of x0 + T is the first to use it. Each reserved word is therefore held
r cycles less than its T slots, and the words that carry cells are held whole. The rise is pending
at the boundaries b(c + 1) to b(x0 + T − 1), so a commit written after it takes effect at b(x0 + T)
at the earliest. With T = 1 these are the rules of sections 11.2 and 12.1.

21.6 Grant message
------------------

Bits 1:0 of word 2 give plane(0), the plane of matching 0 of M(m), and bit 1 is 0 with PLANES = 2.
With K = 2 matching 1 goes to the other plane of the pair, whose number is plane(0) with bit 0
inverted, so a line card needs no copy of the turn rule. The field is filled for each matching,
also for one that is empty or owns no data slot. The fields of section 20.9 keep their layout. The
unicast field of word 1 and mc.subslot0 belong to matching 0, and uc_second and mc.subslot1 to
matching 1. With K = 1 only matching 0 exists, and the fields of section 20.9 are 0 as in normal
mode.

21.7 Plane grant counters
-------------------------

PLANE_GRANTS[q] counts the cells that plane q carries. For each matching M(m) that owns a data
slot, each output granted in matching k, by a unicast pair or as one copy of a multicast cell, adds
one to the counter of plane(k). An empty matching adds nothing, so neither a matching that owns no
data slot nor the matching of a disabled plane is counted. The count of M(m) is raised in cycle
E = b(m) + S − 1, the first cycle in which the final matching of M(m) is visible, and the counter
includes it from E + 3 on (section 15.2). One matching can add up to PORTS to one counter.

21.8 Line cards
---------------

In a planes build a line card has one transmit and one receive lane per plane and behaves as
follows, besides section 18.

* Cells. The cell of matching k of a grant message is sent on the transmit lane into plane(k) for T
  slots, from b(x) to b(x + T), where x is the data slot of the message and ds_delay gives b(x). A
  unicast grant sends the cell of its VOQ, and a multicast bit sends the HOL cell, which the plane
  copies to every output whose word on that plane selects the port.
* Lanes. An input starts at most K cells per slot, one on each plane of the turn, and each lane
  carries one cell at a time, because a plane has a turn only once in T slots. An output receives
  at most K cells that start in one slot, and the credits of sections 7.1 and 20.3 pace them.
* Order. Two grants of one VOQ in one slot send the older cell on the plane of matching 0. The
  egress reorders the cells it receives by data slot and then by matching, which restores the order
  in which each VOQ sent its cells.

21.9 Bounds
-----------

The HOL bound of the requirements and the request-to-earliest-grant latency of three slots are
stated with all planes and lanes enabled. A disabled plane or lane removes turns from the ports
that use it, so these ports can wait longer. The turns of a disabled plane are lost capacity,
because the lanes of the other planes are busy with their own turns.

21.10 Requests that meet on one resource
----------------------------------------

Where two requests can meet on one resource in a planes build, the outcome is fixed as listed
below. The commits named are those of plane and lane enables, taking effect at b(c).

* A commit and a word already computed for an earlier data slot: the word is launched and held for
  its whole turn as computed, and the new values govern M(c) and the matchings after it (section
  21.2).
* A commit that takes effect with a CFG_DELAY fall by d, or at most d − 1 slots after it: the data
  slots from c + 1 + D(c) on that matchings before M(c) already own keep their words, which can
  carry grants on a plane or lane that the commit disables. The new values govern the first data
  slot that M(c) or a later matching owns and the data slots after it.
* A commit with a CFG_DELAY rise: the data slots of the gap launch empty words on the planes of
  their turn groups.
* A commit while a CFG_LEAD rise is pending: the commit waits until b(x0 + T) at the earliest, and
  COMMIT_PENDING stays 1 until it takes effect (section 14.2).
* A commit with a CFG_LEAD rise: both apply to M(c). The reserved data slots launch empty words on
  the planes of their turn groups, disabled planes included, and the new values govern the data
  slots from x0 + T on.
* One plane of a pair disabled with K = 2: matching 0 goes to the plane left enabled and runs all
  unicast iterations of the slot, and matching 1 is empty. The rotation does not depend on the
  enables, so a plane enabled again takes matching 0 in its own turns from the first data slot that
  the commit governs.
* All planes of a turn group disabled: the matchings of its data slots and their words are empty,
  while the slot ratio, rp, ages and pruning go on as for any empty matching (section 11.2).
* A lane of one port disabled on one plane: the port keeps taking part in the matchings of its other
  planes, and its output keeps its credit place there (section 21.3).
* An input and an output that share no enabled plane with both lanes enabled: the output is pruned
  from the residue of the input, and their unicast VOQs get no grant (section 21.2).
* A multicast grant and a unicast pair on one input or output in one matching: section 21.3.
* Two grants of one VOQ in one slot: the older cell goes on the plane of matching 0 (section 21.8).
* A slew during a turn: a word held through a slewed slot is lengthened or shortened with it, on
  any plane, and no bus changes outside its launch cycles.
* A count of PLANE_GRANTS and a write that clears its counter: section 15.2.
