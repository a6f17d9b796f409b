-- =============================================================================
-- lx_link.m : request and grant link protocol of one port
-- =============================================================================

-- ---- Scope ------------------------------------------------------------------
-- One line card drives input 0 and owns the egress buffer of output 0. Output 1
-- belongs to a port whose line card is not modelled, so its eligibility (live
-- and credit) is chosen freely in every slot. Unicast uses the one VOQ from
-- input 0 to output 0 in class 0. Each slot step applies at most one request
-- message, computes M(m) and sends its grant message. Section numbers refer to
-- the interface specification.
--
-- Left out, because no rule of the link depends on them: the request sequence
-- number and echo_seq (they only raise SEQ_GAP), CRC (a corrupt message is a
-- lost one), classes, age and weight (one input never competes), CFG_DELAY
-- changes (D stays 1, so every matching owns its data slot), lane phase and
-- slews, and tag aliasing modulo 256. The grant residue field is not stored,
-- because the line card finds the missing copies from its own announce.
--
-- The crossbar is abstracted. A copy is delivered when the line card applies
-- the grant message that serves it, and it enters the egress buffer at once,
-- which only makes the buffer check stricter. Data slots granted before a
-- reset whose configuration words were never launched are not modelled.

-- ---- Reductions -------------------------------------------------------------
-- The multicast queue holds 2 cells instead of MC_QUEUE_DEPTH = 4, and numbers
-- run modulo 4 instead of 16 with a window of 2. Two cells are the fewest that
-- put a cell behind the HOL and let a retire meet an announce, and modulo 4
-- still wraps every fourth announce. The credit history keeps 4 data slots
-- (d <= 3) and the unicast grant history 2 matchings (d <= 2), instead of 16.
-- Tags travel as ages that saturate at AGE_LIMIT, beyond both histories.
--
-- Cut to stay under five minutes: the egress buffer holds 1 cell, the grant
-- link holds 1 message (the line card applies or loses each grant message
-- before the next boundary), one reset follows power-up, OUT_ENABLE pruning is
-- off and progress is not checked. One quiet slot stands for QUIET_SLOTS,
-- because their number only matters through the round-trip assumption below.
-- The default run has about 10.6 million states and takes about five minutes
-- of processor time on two threads. Before the quiet slots were modelled,
-- these larger runs also found no error: PRUNING true (18.1 million states),
-- UC_LIMIT 0 with EGRESS_SIZE 2 (4.7 million), and CHECK_PROGRESS true at
-- UC_LIMIT 0 (1.4 million) and at MULTICAST false with EGRESS_SIZE 2 and
-- UC_LIMIT 2 (0.24 million). They were not run again.

-- ---- Decisions where the specification is silent ----------------------------
-- The line card keeps at most WINDOW announced cells ahead of the oldest cell
-- it has not seen retire, so numbers never alias.
-- A grant message with mc.hol = 0 shows every cell below mc.expected_seq - 1
-- retired. Cell mc.expected_seq - 1 may have been taken after M(m), so it
-- counts as retired only once an earlier grant message showed the same
-- mc.expected_seq.
-- Copies that the line card never sent are announced again as a new cell,
-- after every cell already announced and ahead of cells never announced, so no
-- announced number changes meaning.
-- On restart = 1 the line card drops the increments it has not sent and
-- renumbers its queue from 0, each cell with the outputs it has not sent.
-- A credit report counts every arrival up to the data slot of the last grant
-- message applied, so T = ack_tag + 1 + D.
-- QUIET_START: the lanes ignore every message in the first QUIET_SLOTS slots
-- after b(0) (sections 3 and 5.7). A message is stale when the line card sent
-- it before it applied or lost the last grant message of the previous run.
-- QUIET_SLOTS is assumed to cover the link round trip, so the last quiet slot
-- cannot pass while a stale message is still on the request link. Messages
-- that arrive in a quiet slot are ignored in any number. b(0) is taken only
-- once the grant link is empty, which drops no trace, because no slot can run
-- before that.

-- ---- Unexpected messages ----------------------------------------------------
-- The block has a defined outcome for every request message in every state,
-- so only the line card can receive a message it does not expect: a grant with
-- restart = 1 that serves the port, a HOL cell, retire or expected number
-- beyond the cells it announced, an output served that the HOL announce did not
-- carry, a copy served twice, or a unicast grant to an empty VOQ.

-- ---- Counterexamples --------------------------------------------------------
-- 1. Reading mc.hol = 0 as "every cell below mc.expected_seq has retired".
--    Cell A is announced as 0 in the message applied in slot m. M(m) sees an
--    empty queue and A is taken after it, so the grant of M(m) carries
--    mc.hol = 0 and mc.expected_seq = 1. The line card drops A and announces
--    its copies again as cell 1. M(m + 1) then serves A as HOL cell 0, which
--    the line card no longer holds, and cell 1 would deliver A a second time.
--    The rule above avoids it. Proposed for section 18: state that rule, or
--    add a grant bit showing that the announce of slot m was taken.
-- 2. STRICT_ORDER true: order per output. Cells A and B, both to output 1,
--    are taken as 0 and 1. M(x) serves A and retires it, and its grant message
--    is lost. M(x + 1) serves B. From that grant message the line card learns
--    that A retired unsent, sends B and announces A again behind it. Output 1
--    receives B before A.
--    Proposed for section 18: multicast order per output is kept only while no
--    grant message of that input is lost and no copy is pruned.
-- 3. QUIET_START false: stale restart acknowledgement. The port restarts with
--    VOQ 1 and M(2) grants that cell. The scheduler is reset before the grant
--    message arrives and b(0) follows at once. The line card, still
--    acknowledging, sends restart_ack with refresh 1 and credit free 1, then
--    applies the old grant and sends the cell. The new run takes the stale
--    message as its restart message and sets VOQ 1 and credit 1 for a line card
--    with no cell and a full egress buffer. Fixed in sections 3 and 5.7 by the
--    quiet slots of RESTART_CTRL.QUIET_SLOTS, which QUIET_START models.

const
  QUEUE_DEPTH    : 2;
  SEQ_RANGE      : 4;
  WINDOW         : 2;
  UC_HISTORY     : 2;
  HISTORY        : 4;
  AGE_LIMIT      : 3;
  EGRESS_SIZE    : 1;
  UC_LIMIT       : 1;
  ENTRY_LIMIT    : 2;
  REQUEST_DEPTH  : 2;
  RESET_LIMIT    : 1;
  MULTICAST      : true;
  PRUNING        : false;
  QUIET_START    : true;
  QUIET_SLOTS    : 1;
  STRICT_ORDER   : false;
  CHECK_PROGRESS : false;

type
  OutputT      : 0..1;
  BitmapT      : array [OutputT] of boolean;
  SeqT         : 0..SEQ_RANGE - 1;
  AgeT         : 0..AGE_LIMIT;
  QueueT       : 0..QUEUE_DEPTH;
  EntryT       : 0..ENTRY_LIMIT - 1;
  EntryFillT   : 0..ENTRY_LIMIT;
  UcT          : 0..UC_LIMIT;
  EgressT      : 0..EGRESS_SIZE;
  RequestSlotT : 0..REQUEST_DEPTH - 1;
  RequestFillT : 0..REQUEST_DEPTH;
  QuietT       : 0..QUIET_SLOTS;

  -- ack_age is m - 1 - ack_tag for the slot m that applies the message
  RequestT : record
    restart_ack   : boolean;
    increment     : UcT;
    refresh       : boolean;
    refresh_count : UcT;
    credit_free   : EgressT;
    ack_age       : AgeT;
    announce      : boolean;
    announce_seq  : SeqT;
    announce_map  : BitmapT;
    stale         : boolean;
  end;

  GrantT : record
    restart     : boolean;
    uc_valid    : boolean;
    mc_hol      : boolean;
    mc_retire   : boolean;
    mc_hol_seq  : SeqT;
    mc_expected : SeqT;
    mc_served   : BitmapT;
  end;

  RequestLinkT : record
    fill    : RequestFillT;
    message : array [RequestSlotT] of RequestT;
  end;

  -- previous_run marks a grant message of the run before the last reset
  GrantLinkT : record
    full         : boolean;
    previous_run : boolean;
    message      : GrantT;
  end;

  BlockT : record
    running     : boolean;
    quiet       : QuietT;
    awaiting    : boolean;
    live        : boolean;
    expected    : SeqT;
    fill        : QueueT;
    queue       : array [0..QUEUE_DEPTH - 1] of BitmapT;
    voq         : UcT;
    uc_history  : array [0..UC_HISTORY - 1] of boolean;
    out_history : array [0..HISTORY - 2] of boolean;
    credit      : EgressT;
    out1_enable : boolean;
  end;

  -- One announce of a cell, in announce order, with the copies already sent
  AnnounceT : record
    map   : BitmapT;
    sent  : BitmapT;
    again : boolean;
  end;

  LineCardT : record
    ack_mode      : boolean;
    ack_age       : AgeT;
    uc_count      : UcT;
    egress        : EgressT;
    fill          : EntryFillT;
    entry         : array [EntryT] of AnnounceT;
    first_seq     : SeqT;
    last_expected : SeqT;
    next          : EntryFillT;
    high          : EntryFillT;
  end;

var
  block    : BlockT;
  card     : LineCardT;
  requests : RequestLinkT;
  grants   : GrantLinkT;
  resets   : 0..RESET_LIMIT;

-- ---- Helpers ----------------------------------------------------------------
function Any(map : BitmapT) : boolean;
begin
  return map[0] | map[1];
end;

function SeqPlus(seq : SeqT; step : 0..SEQ_RANGE) : SeqT;
begin
  return (seq + step) % SEQ_RANGE;
end;

function SeqDistance(origin : SeqT; target : SeqT) : SeqT;
begin
  return (target + SEQ_RANGE - origin) % SEQ_RANGE;
end;

function Older(age : AgeT) : AgeT;
begin
  if age < AGE_LIMIT then
    return age + 1;
  end;
  return AGE_LIMIT;
end;

procedure DropRequest(position : RequestSlotT);
begin
  for s : RequestSlotT do
    if s >= position & s + 1 < requests.fill then
      requests.message[s] := requests.message[s + 1];
    end;
  end;
  undefine requests.message[requests.fill - 1];
  requests.fill := requests.fill - 1;
end;

procedure DropGrant();
begin
  undefine grants.message;
  grants.full         := false;
  grants.previous_run := false;
end;

function StaleBehindFirst() : boolean;
begin
  for s : RequestSlotT do
    if s > 0 & s < requests.fill then
      if requests.message[s].stale then
        return true;
      end;
    end;
  end;
  return false;
end;

-- ---- Scheduler --------------------------------------------------------------
procedure BlockReset();
begin
  undefine block;
  block.running     := false;
  block.quiet       := 0;
  block.awaiting    := true;
  block.live        := false;
  block.expected    := 0;
  block.fill        := 0;
  block.voq         := 0;
  block.credit      := 0;
  block.out1_enable := true;
  for k : 0..UC_HISTORY - 1 do
    block.uc_history[k] := false;
  end;
  for k : 0..HISTORY - 2 do
    block.out_history[k] := false;
  end;
end;

procedure Slot(mc_first : boolean; out1_ready : boolean);
var
  update     : RequestT;
  have       : boolean;
  restart    : boolean;
  was_live   : boolean;
  out_ok     : BitmapT;
  uc_request : boolean;
  mc_request : boolean;
  uc_grant   : boolean;
  served     : BitmapT;
  hol        : boolean;
  hol_seq    : SeqT;
  retire     : boolean;
  left       : BitmapT;
  granted    : 0..HISTORY;
  counter    : -HISTORY..UC_LIMIT * 2 + 1;
  report     : -HISTORY..EGRESS_SIZE;
  distance   : 0..AGE_LIMIT + 1;
  grant      : GrantT;
  quiet      : boolean;
begin
  -- lane ignores the update of a quiet slot
  quiet := block.quiet > 0;
  if quiet then
    if requests.fill > 0 then
      DropRequest(0);
    end;
    block.quiet := block.quiet - 1;
  end;

  -- lane ignores messages while awaiting restart
  while requests.fill > 0 & !quiet & block.awaiting & !requests.message[0].restart_ack do
    DropRequest(0);
  end;

  -- update of slot m
  have    := requests.fill > 0 & !quiet;
  restart := false;
  if have then
    update := requests.message[0];
    DropRequest(0);
    if block.awaiting then
      block.awaiting := false;
      restart        := true;
    end;
  end;

  -- eligibility of M(m)
  out_ok[0] := block.live & block.credit >= 1;
  out_ok[1] := block.out1_enable & out1_ready;

  -- unicast request after M(m - 1)
  uc_request := block.live & out_ok[0] & block.voq >= 1
                & !(block.voq = 1 & block.uc_history[0]);

  -- multicast request row
  hol        := block.fill > 0;
  mc_request := false;
  for o : OutputT do
    served[o]  := hol & block.live & out_ok[o] & block.queue[0][o];
    mc_request := mc_request | served[o];
  end;

  -- merge
  uc_grant := uc_request & !(mc_request & mc_first);
  for o : OutputT do
    served[o] := served[o] & !uc_grant;
  end;

  -- residue left, prune and retire
  retire := false;
  if hol then
    hol_seq := (block.expected + SEQ_RANGE - block.fill) % SEQ_RANGE;
    left[0] := block.queue[0][0] & !served[0];
    left[1] := block.queue[0][1] & !served[1] & block.out1_enable;
    retire  := !Any(left);
    if retire then
      if block.fill = 2 then
        block.queue[0] := block.queue[1];
      end;
      undefine block.queue[block.fill - 1];
      block.fill := block.fill - 1;
    else
      block.queue[0] := left;
    end;
  end;

  -- restart empties the queue before the announce
  if restart & QUIET_START then
    assert card.ack_mode "restart message from a line card that left acknowledging";
  end;
  if restart then
    undefine block.queue;
    block.fill     := 0;
    block.expected := 0;
  end;

  -- announce taken after the residue update
  if have & update.announce then
    if update.announce_seq = block.expected & block.fill < QUEUE_DEPTH
       & Any(update.announce_map) then
      block.queue[block.fill] := update.announce_map;
      block.fill              := block.fill + 1;
      block.expected          := SeqPlus(block.expected, 1);
    end;
  end;

  -- VOQ counter of slot m
  if have & update.refresh & update.ack_age <= UC_HISTORY then
    granted := 0;
    for k : 0..UC_HISTORY - 1 do
      if k < update.ack_age & block.uc_history[k] then
        granted := granted + 1;
      end;
    end;
    counter := update.refresh_count - granted;
  else
    counter := block.voq;
    if have then
      counter := counter + update.increment;
    end;
    if block.uc_history[0] then
      counter := counter - 1;
    end;
  end;
  assert counter >= 0 "VOQ_CLAMP from a correct line card";
  assert counter <= UC_LIMIT "VOQ counter above the cells of the line card";
  block.voq := counter;

  -- grant histories, M(m) at index 0
  for k := UC_HISTORY - 1 to 0 by -1 do
    if k > 0 then
      block.uc_history[k] := block.uc_history[k - 1];
    else
      block.uc_history[k] := uc_grant;
    end;
  end;
  for k := HISTORY - 2 to 0 by -1 do
    if k > 0 then
      block.out_history[k] := block.out_history[k - 1];
    else
      block.out_history[k] := uc_grant | served[0];
    end;
  end;

  -- credit of output 0 after M(m), d = H - T = ack_age + 1
  distance := 0;
  if have then
    distance := update.ack_age + 1;
  end;
  if have & distance < HISTORY then
    granted := 0;
    for k : 0..HISTORY - 2 do
      if k < distance & block.out_history[k] then
        granted := granted + 1;
      end;
    end;
    report := update.credit_free - granted;
    assert report >= 0 "CREDIT_CLIP from a correct line card";
    block.credit := report;
  elsif block.out_history[0] then
    block.credit := block.credit - 1;
  end;

  -- live from M(s + 1)
  was_live := block.live;
  if restart then
    block.live := true;
  end;

  -- every tag in flight ages by one slot
  for s : RequestSlotT do
    if s < requests.fill then
      requests.message[s].ack_age := Older(requests.message[s].ack_age);
    end;
  end;
  card.ack_age := Older(card.ack_age);

  -- grant message of M(m)
  undefine grant;
  grant.restart     := !was_live;
  grant.uc_valid    := uc_grant;
  grant.mc_hol      := hol;
  grant.mc_expected := block.expected;
  if hol then
    grant.mc_retire  := retire;
    grant.mc_hol_seq := hol_seq;
    grant.mc_served  := served;
  end;
  grants.message := grant;
  grants.full    := true;
end;

-- ---- Line card --------------------------------------------------------------
procedure Arrive();
begin
  assert card.egress < EGRESS_SIZE "egress buffer overflow";
  card.egress := card.egress + 1;
end;

procedure InsertEntry(position : EntryFillT; map : BitmapT; again : boolean);
begin
  assert card.fill < ENTRY_LIMIT & position <= card.fill "announce list overflow";
  for e := ENTRY_LIMIT - 1 to 1 by -1 do
    if e > position & e <= card.fill then
      card.entry[e] := card.entry[e - 1];
    end;
  end;
  card.entry[position].map     := map;
  card.entry[position].sent[0] := false;
  card.entry[position].sent[1] := false;
  card.entry[position].again   := again & STRICT_ORDER;
  card.fill                    := card.fill + 1;
end;

-- The cell of the first entry has left the block's queue
procedure RetireFirst(var inserted : EntryFillT);
var
  missing : BitmapT;
begin
  for o : OutputT do
    missing[o] := card.entry[0].map[o] & !card.entry[0].sent[o];
  end;
  for e : EntryT do
    if e + 1 < card.fill then
      card.entry[e] := card.entry[e + 1];
    end;
  end;
  undefine card.entry[card.fill - 1];
  card.fill := card.fill - 1;
  if card.next > 0 then
    card.next := card.next - 1;
  end;
  assert card.high > 0 "retire of a cell never announced";
  card.high := card.high - 1;

  -- copies served in a lost grant go out again as a new cell
  if Any(missing) then
    InsertEntry(card.high + inserted, missing, true);
    inserted := inserted + 1;
  end;
end;

-- With QUIET_START every number is kept relative to the first entry, which
-- folds the four rotations of one state into one.
procedure Renumber(count : SeqT);
begin
  if QUIET_START then
    block.expected     := SeqDistance(count, block.expected);
    card.last_expected := SeqDistance(count, card.last_expected);
    for s : RequestSlotT do
      if s < requests.fill then
        if requests.message[s].announce then
          requests.message[s].announce_seq
            := SeqDistance(count, requests.message[s].announce_seq);
        end;
      end;
    end;
  else
    card.first_seq := SeqPlus(card.first_seq, count);
  end;
end;

procedure Deliver(served : BitmapT);
begin
  for o : OutputT do
    if served[o] then
      assert card.entry[0].map[o] "served output not announced";
      assert !card.entry[0].sent[o] "copy delivered twice";
      if STRICT_ORDER & !card.entry[0].again then
        for e : EntryT do
          if e > 0 & e < card.fill then
            assert !(card.entry[e].again & card.entry[e].map[o] & !card.entry[e].sent[o])
              "copy overtakes an older cell of the same input";
          end;
        end;
      end;
      card.entry[0].sent[o] := true;
      if o = 0 then
        Arrive();
      end;
    end;
  end;
end;

-- Renumber from 0, each cell with the copies it has not sent
procedure EnterAckMode();
var
  kept : EntryFillT;
begin
  card.ack_mode := true;
  kept          := 0;
  for e : EntryT do
    if e < card.fill then
      for o : OutputT do
        card.entry[e].map[o]  := card.entry[e].map[o] & !card.entry[e].sent[o];
        card.entry[e].sent[o] := false;
      end;
      if Any(card.entry[e].map) then
        card.entry[kept] := card.entry[e];
        kept             := kept + 1;
      end;
    end;
  end;
  for e : EntryT do
    if e >= kept & e < card.fill then
      undefine card.entry[e];
    end;
  end;
  card.fill          := kept;
  card.first_seq     := 0;
  card.last_expected := 0;
  card.next          := 0;
  card.high          := 0;

  -- the block awaits restart with E = 0, now also the first entry's number
  if QUIET_START then
    assert block.awaiting "line card renumbers while the port is live";
    block.expected := 0;
  end;
end;

procedure ApplyGrant(grant : GrantT);
var
  retired  : SeqT;
  inserted : EntryFillT;
  count    : SeqT;
  position : SeqT;
begin
  card.ack_age := 0;

  -- restart handshake
  if grant.restart then
    assert !grant.uc_valid & !grant.mc_hol "grant to a port that is not live";
    if card.ack_mode then
      card.last_expected := grant.mc_expected;
    else
      EnterAckMode();
    end;
    return;
  end;
  card.ack_mode := false;

  -- unicast cell
  if grant.uc_valid then
    assert card.uc_count > 0 "unicast grant to an empty VOQ";
    card.uc_count := card.uc_count - 1;
    Arrive();
  end;

  -- cells retired while grant messages were lost
  if grant.mc_hol then
    retired := SeqDistance(card.first_seq, grant.mc_hol_seq);
  else
    retired := SeqDistance(card.first_seq, grant.mc_expected);
    if grant.mc_expected != card.last_expected & retired > 0 then
      retired := retired - 1;
    end;
  end;
  card.last_expected := grant.mc_expected;
  assert retired <= card.high "retire of a cell never announced";
  inserted := 0;
  for k : SeqT do
    if k < retired then
      RetireFirst(inserted);
    end;
  end;
  count := retired;

  -- HOL cell of M(m)
  if grant.mc_hol then
    assert card.high > 0 "HOL cell never announced";
    Deliver(grant.mc_served);
    if grant.mc_retire then
      RetireFirst(inserted);
      count := count + 1;
    end;
  end;

  -- go-back-N
  position := SeqDistance(SeqPlus(card.first_seq, count), grant.mc_expected);
  assert position <= card.high "expected number beyond the announced cells";
  card.next := position;
  Renumber(count);
end;

procedure SendRequest(new_cell : boolean; refresh : boolean);
var
  message : RequestT;
begin
  undefine message;
  message.restart_ack := card.ack_mode;
  message.increment   := 0;
  if new_cell then
    card.uc_count     := card.uc_count + 1;
    message.increment := 1;
  end;
  message.refresh     := refresh;
  if refresh then
    message.refresh_count := card.uc_count;
  end;
  message.credit_free := EGRESS_SIZE - card.egress;
  message.ack_age     := card.ack_age;
  message.announce    := false;
  message.stale       := QUIET_START & grants.full & grants.previous_run;

  -- HOL cell as number 0 while acknowledging, else the next in the window
  if card.ack_mode then
    if card.fill > 0 then
      message.announce     := true;
      message.announce_seq := 0;
      message.announce_map := card.entry[0].map;
      card.next            := 1;
      card.high            := 1;
    end;
  elsif card.next < card.fill & card.next < WINDOW then
    message.announce     := true;
    message.announce_seq := SeqPlus(card.first_seq, card.next);
    message.announce_map := card.entry[card.next].map;
    card.next            := card.next + 1;
    if card.high < card.next then
      card.high := card.next;
    end;
  end;

  requests.message[requests.fill] := message;
  requests.fill                   := requests.fill + 1;
end;

-- ---- Start ------------------------------------------------------------------
startstate "power-up"
begin
  BlockReset();
  block.running := true;
  undefine card;
  card.ack_mode      := false;
  card.ack_age       := AGE_LIMIT;
  card.uc_count      := 0;
  card.egress        := 0;
  card.fill          := 0;
  card.first_seq     := 0;
  card.last_expected := 0;
  card.next          := 0;
  card.high          := 0;
  undefine requests;
  requests.fill := 0;
  undefine grants;
  grants.full         := false;
  grants.previous_run := false;
  resets              := 0;
end;

-- ---- Scheduler rules --------------------------------------------------------
ruleset mc_first : boolean; out1_ready : boolean do
  rule "slot"
    block.running & !grants.full & !(block.quiet = 1 & StaleBehindFirst())
  ==>
  begin
    Slot(mc_first, out1_ready);
  end;
end;

rule "commit of OUT_ENABLE for output 1"
  PRUNING & block.running
==>
begin
  block.out1_enable := !block.out1_enable;
end;

-- A message on the request link at the reset was sent before it, so it arrives
-- before b(0) or in a quiet slot and is ignored either way. Dropping it here
-- saves states.
rule "scheduler reset"
  resets < RESET_LIMIT
==>
begin
  resets := resets + 1;
  BlockReset();
  grants.previous_run := grants.full;
  undefine requests;
  requests.fill := 0;
end;

rule "words ignored before b(0)"
  !block.running & requests.fill > 0
==>
begin
  DropRequest(0);
end;

rule "message ignored in a quiet slot"
  block.running & block.quiet > 0 & requests.fill > 0
==>
begin
  DropRequest(0);
end;

-- A tag of the previous run lands anywhere against the new slot numbers
ruleset stale_in_history : boolean do
  rule "b(0) after reset"
    !block.running & !grants.full
  ==>
  begin
    block.running := true;
    block.quiet   := QUIET_START ? QUIET_SLOTS : 0;
    card.ack_age  := stale_in_history ? 0 : AGE_LIMIT;
  end;
end;

-- ---- Link rules -------------------------------------------------------------
ruleset s : RequestSlotT do
  rule "request message lost"
    s < requests.fill
  ==>
  begin
    DropRequest(s);
  end;
end;

rule "grant message lost"
  grants.full
==>
begin
  DropGrant();
end;

-- ---- Line-card rules --------------------------------------------------------
-- A unicast cell is counted in the message sent right after it arrives
ruleset new_cell : boolean; refresh : boolean do
  rule "line card sends a request message"
    requests.fill < REQUEST_DEPTH & (!new_cell | card.uc_count < UC_LIMIT)
  ==>
  begin
    SendRequest(new_cell, refresh);
  end;
end;

rule "line card applies a grant message"
  grants.full
==>
var
  grant : GrantT;
begin
  grant := grants.message;
  DropGrant();
  ApplyGrant(grant);
end;

ruleset to0 : boolean; to1 : boolean do
  rule "multicast cell arrives"
    MULTICAST & (to0 | to1) & card.fill < ENTRY_LIMIT
  ==>
  var
    map : BitmapT;
  begin
    map[0] := to0;
    map[1] := to1;
    InsertEntry(card.fill, map, false);
  end;
end;

rule "egress buffer sends a cell"
  card.egress > 0
==>
begin
  card.egress := card.egress - 1;
end;

-- ---- Properties -------------------------------------------------------------
-- Safety is also checked by the assertions in the procedures above
invariant "VOQ counter never above the cells of the line card"
  block.voq - (block.uc_history[0] ? 1 : 0) <= card.uc_count;

-- Progress needs a path without loss, so it is EF from every state
liveness "every cell can still be delivered"
  !CHECK_PROGRESS | (card.fill = 0 & card.uc_count = 0);
