-- Left out:
-- * Bunch and orbit counter checks, windows, illegal clusters and the L0
--   sequence check. They only set status bits and reports, so any L0 counter
--   is allowed and a decision is matched by its event counter alone.
-- * Violation reports and the trigger log. A dropped message is a comment
--   below, not a state change.
-- * Page claims, busy and the link enable mask. Every link is enabled, and an
--   L0 is refused only when no slot is free.
-- * Link data. A link advances over its expected event at any time while the
--   environment sends, or once the event is past its link deadline.
-- * Partial resets and the run clear.
-- * Message timing. Every message and acknowledge is one atomic step, and a
--   timeout is a step that can happen at any time for the oldest entry.
--
-- Decided here:
-- * The trigger receiver holds two queues of slots (awaiting L1 in L0 order,
--   awaiting L2 in L1A order). A decision is compared with every entry of its
--   queue and taken by the first match. The entries ahead of it time out
--   first, so both queues are only ever popped at the head.
-- * An L1 timeout frees the slot. An L2 timeout is a reject.
-- * A decision that matches no entry of its queue is dropped and reported:
--   as a duplicate if a live event with that counter is already past that
--   level, as L2_NOT_L1A if it still waits for its L1, otherwise as an
--   orphan. A second decision never changes the first.
-- * The ordered event queue holds the slots from L1A until the builder takes
--   the command. Link pointers are positions in it and fall by one when the
--   head leaves (absolute indices into a ring are the same). The head leaves
--   only when every link has closed it.
-- * A link sends the close of an event after its advance, in queue order, and
--   names the slot it advanced over. A close for a slot that is not acquiring,
--   or a second close, is an error.
-- * The command register holds the head until the builder takes it. The
--   builder keeps up to two commands, acknowledges readouts in command order
--   and a discard at any time. An acknowledge frees the slot.
-- * Link deadlines pass in queue order because every slot gets the same link
--   timeout at its L1A.

const
  NumSlots: 2;
  NumLinks: 2;
  NumCounters: 3;   -- event counter values seen in messages
  BuilderDepth: 2;  -- commands held by the builder

type
  Slot: scalarset(NumSlots);
  Link: scalarset(NumLinks);
  Counter: scalarset(NumCounters);
  Count: 0..NumSlots;
  Index: 0..NumSlots - 1;
  BuilderIndex: 0..BuilderDepth - 1;

  SlotState: enum {FREE, WAIT_L1, ACQUIRE, STORED, READOUT, DISCARD};
  Decision: enum {ACCEPT, REJECT};
  Op: enum {OP_READOUT, OP_DISCARD};

  SlotRec: record
    state: SlotState;
    evt: Counter;
    decision: Decision;  -- L2 decision flag, undefined until known
    overdue: boolean;    -- link deadline passed
    closed: array [Link] of boolean;
    age: Index;          -- L0 order among live slots, for the checks only
  end;

  SlotFifo: record
    count: Count;
    entry: array [Index] of Slot;
  end;

  LinkRec: record
    ptr: Count;         -- queue position of the expected event
    unclosed: SlotFifo; -- advanced over, close not yet sent
  end;

  Cmd: record
    slot: Slot;
    op: Op;
  end;

  BuilderRec: record
    count: 0..BuilderDepth;
    entry: array [BuilderIndex] of Cmd;
  end;

var
  slots: array [Slot] of SlotRec;
  l1_pending: SlotFifo;   -- trigger receiver, awaiting L1
  l2_pending: SlotFifo;   -- trigger receiver, awaiting L2
  event_queue: SlotFifo;  -- controller, L1A order
  links: array [Link] of LinkRec;
  cmd_valid: boolean;
  cmd: Cmd;
  builder: BuilderRec;
  quiet: boolean;         -- the environment has stopped sending

-- QUEUE HELPERS

procedure Append(var f: SlotFifo; s: Slot);
begin
  assert f.count < NumSlots "queue overflow";
  f.entry[f.count] := s;
  f.count := f.count + 1;
end;

procedure PopHead(var f: SlotFifo);
begin
  assert f.count > 0 "queue underflow";
  for i: Index do
    if i + 1 < f.count then
      f.entry[i] := f.entry[i + 1];
    end;
  end;
  f.count := f.count - 1;
  undefine f.entry[f.count];
end;

function Contains(f: SlotFifo; s: Slot): boolean;
begin
  for i: Index do
    if i < f.count & f.entry[i] = s then
      return true;
    end;
  end;
  return false;
end;

function Live(s: Slot): boolean;
begin
  return slots[s].state != FREE;
end;

function LiveCount(): Count;
var n: Count;
begin
  n := 0;
  for s: Slot do
    if Live(s) then
      n := n + 1;
    end;
  end;
  return n;
end;

function Older(a: Slot; b: Slot): boolean;
begin
  return slots[a].age < slots[b].age;
end;

-- SLOT TRANSITIONS

procedure FreeSlot(s: Slot);
begin
  -- an accepted event leaves only through its readout, a rejected one only
  -- through its discard
  switch slots[s].state
  case WAIT_L1:
    assert isundefined(slots[s].decision) "decided slot freed before L1A";
  case READOUT:
    assert slots[s].decision = ACCEPT "readout of an event not accepted";
  case DISCARD:
    assert slots[s].decision = REJECT "discard of an event not rejected";
  else
    error "slot freed from a state that cannot end";
  end;
  for t: Slot do
    if t != s & Live(t) & Older(s, t) then
      slots[t].age := slots[t].age - 1;
    end;
  end;
  slots[s].state := FREE;
  undefine slots[s].evt;
  undefine slots[s].decision;
  undefine slots[s].overdue;
  undefine slots[s].closed;
  undefine slots[s].age;
end;

procedure AcceptL1(s: Slot);
begin
  assert slots[s].state = WAIT_L1 "L1A for a slot not waiting for L1";
  for i: Index do
    if i < event_queue.count then
      assert Older(event_queue.entry[i], s) "L1A out of trigger order";
    end;
  end;
  slots[s].state := ACQUIRE;
  slots[s].overdue := false;
  for l: Link do
    slots[s].closed[l] := false;
  end;
  Append(event_queue, s);
  Append(l2_pending, s);
end;

procedure TimeOutL1();
var s: Slot;
begin
  s := l1_pending.entry[0];
  PopHead(l1_pending);
  assert slots[s].state = WAIT_L1 "L1 timeout for a slot not waiting for L1";
  FreeSlot(s);
end;

procedure TimeOutL2();
var s: Slot;
begin
  s := l2_pending.entry[0];
  PopHead(l2_pending);
  assert (slots[s].state = ACQUIRE | slots[s].state = STORED)
         & isundefined(slots[s].decision) "L2 timeout for a decided slot";
  slots[s].decision := REJECT;
end;

-- TRIGGER MESSAGES

procedure ReceiveL0(c: Counter);
var found: boolean;
var s: Slot;
begin
  found := false;
  for t: Slot do
    if !found & !Live(t) then
      found := true;
      s := t;
    end;
  end;
  if found then
    slots[s].age := LiveCount();
    slots[s].state := WAIT_L1;
    slots[s].evt := c;
    Append(l1_pending, s);
  end;
  -- no free slot: L0_NO_RES, dropped
end;

-- Position of the first queue entry with counter c, or NumSlots.
function Match(f: SlotFifo; c: Counter): Count;
begin
  for i: Index do
    if i < f.count then
      if slots[f.entry[i]].evt = c then
        return i;
      end;
    end;
  end;
  return NumSlots;
end;

function LiveWith(c: Counter; st: SlotState): boolean;
begin
  return exists s: Slot do slots[s].state = st & slots[s].evt = c endexists;
end;

procedure ReceiveL1(c: Counter; accept: boolean);
var pos: Count;
var s: Slot;
begin
  pos := Match(l1_pending, c);
  if pos < NumSlots then
    -- older entries time out before the match
    for i: Index do
      if i < pos then
        TimeOutL1();
      end;
    end;
    s := l1_pending.entry[0];
    PopHead(l1_pending);
    if accept then
      AcceptL1(s);
    else
      assert slots[s].state = WAIT_L1 "L1R for a slot not waiting for L1";
      FreeSlot(s);
    end;
  elsif LiveWith(c, WAIT_L1) then
    error "slot waits for L1 but is not pending";
  end;
  -- otherwise duplicate or orphan: dropped
end;

procedure ReceiveL2(c: Counter; accept: boolean);
var pos: Count;
var s: Slot;
begin
  pos := Match(l2_pending, c);
  if pos < NumSlots then
    for i: Index do
      if i < pos then
        TimeOutL2();
      end;
    end;
    s := l2_pending.entry[0];
    PopHead(l2_pending);
    assert (slots[s].state = ACQUIRE | slots[s].state = STORED)
           & isundefined(slots[s].decision) "L2 for a decided slot";
    slots[s].decision := (accept ? ACCEPT : REJECT);
  elsif exists t: Slot do
          (slots[t].state = ACQUIRE | slots[t].state = STORED)
          & slots[t].evt = c & isundefined(slots[t].decision)
        endexists then
    error "slot waits for L2 but is not pending";
  end;
  -- otherwise duplicate, L2_NOT_L1A (event still waits for L1) or orphan:
  -- dropped
end;

-- LINKS

procedure SectionDone(l: Link; s: Slot);
begin
  if slots[s].state != ACQUIRE then
    error "close for a slot that is not acquiring";
  end;
  if slots[s].closed[l] then
    error "second close of a section";
  end;
  slots[s].closed[l] := true;
  if forall m: Link do slots[s].closed[m] endforall then
    slots[s].state := STORED;
  end;
end;

-- BUILDER

procedure TakeCommand();
var s: Slot;
begin
  s := cmd.slot;
  assert event_queue.count > 0 & event_queue.entry[0] = s "command is not the queue head";
  assert slots[s].state = STORED "command for a slot that is not stored";
  for t: Slot do
    if t != s & Live(t) & Older(t, s) then
      assert slots[t].state = READOUT | slots[t].state = DISCARD
             "command ahead of an older event";
    end;
  end;
  if cmd.op = OP_READOUT then
    assert slots[s].decision = ACCEPT "readout of an event not accepted";
    slots[s].state := READOUT;
  else
    assert slots[s].decision = REJECT "discard of an event not rejected";
    slots[s].state := DISCARD;
  end;
  PopHead(event_queue);
  for l: Link do
    assert links[l].ptr > 0 "head leaves before a link advanced";
    links[l].ptr := links[l].ptr - 1;
  end;
  builder.entry[builder.count] := cmd;
  builder.count := builder.count + 1;
  cmd_valid := false;
  undefine cmd;
end;

procedure Acknowledge(s: Slot);
begin
  if slots[s].state != READOUT & slots[s].state != DISCARD then
    error "acknowledge for a slot without a command";
  end;
  FreeSlot(s);
end;

function Drained(): boolean;
begin
  return (forall s: Slot do !Live(s) endforall)
         & (forall l: Link do links[l].ptr = 0 & links[l].unclosed.count = 0 endforall)
         & l1_pending.count = 0 & l2_pending.count = 0 & event_queue.count = 0
         & !cmd_valid & builder.count = 0;
end;

-- RESET

startstate "reset"
begin
  for s: Slot do
    slots[s].state := FREE;
    undefine slots[s].evt;
    undefine slots[s].decision;
    undefine slots[s].overdue;
    undefine slots[s].closed;
    undefine slots[s].age;
  end;
  l1_pending.count := 0;
  undefine l1_pending.entry;
  l2_pending.count := 0;
  undefine l2_pending.entry;
  event_queue.count := 0;
  undefine event_queue.entry;
  for l: Link do
    links[l].ptr := 0;
    links[l].unclosed.count := 0;
    undefine links[l].unclosed.entry;
  end;
  cmd_valid := false;
  undefine cmd;
  builder.count := 0;
  undefine builder.entry;
  quiet := false;
end;

-- ENVIRONMENT

ruleset c: Counter do
  rule "L0" !quiet ==> begin ReceiveL0(c); end;
  rule "L1A" !quiet ==> begin ReceiveL1(c, true); end;
  rule "L1R" !quiet ==> begin ReceiveL1(c, false); end;
  rule "L2A" !quiet ==> begin ReceiveL2(c, true); end;
  rule "L2R" !quiet ==> begin ReceiveL2(c, false); end;
end;

rule "environment stops" !quiet ==>
begin
  quiet := true;
end;

rule "environment resumes" quiet & Drained() ==>
begin
  quiet := false;
end;

-- TIMEOUTS

rule "L1 timeout" l1_pending.count > 0 ==>
begin
  TimeOutL1();
end;

rule "L2 timeout" l2_pending.count > 0 ==>
begin
  TimeOutL2();
end;

rule "link deadline"
  exists i: Index do i < event_queue.count & !slots[event_queue.entry[i]].overdue endexists
==>
var done: boolean;
begin
  done := false;
  for i: Index do
    if !done & i < event_queue.count then
      if !slots[event_queue.entry[i]].overdue then
        slots[event_queue.entry[i]].overdue := true;
        done := true;
      end;
    end;
  end;
end;

-- LINK ADVANCE AND CLOSE

ruleset l: Link do
  rule "link advance"
    links[l].ptr < event_queue.count
    & (!quiet | slots[event_queue.entry[links[l].ptr]].overdue)
  ==>
  begin
    Append(links[l].unclosed, event_queue.entry[links[l].ptr]);
    links[l].ptr := links[l].ptr + 1;
  end;

  rule "link close" links[l].unclosed.count > 0 ==>
  var s: Slot;
  begin
    s := links[l].unclosed.entry[0];
    PopHead(links[l].unclosed);
    SectionDone(l, s);
  end;
end;

-- COMMANDS AND ACKNOWLEDGES

rule "command valid"
  !cmd_valid & event_queue.count > 0
  & slots[event_queue.entry[0]].state = STORED
  & !isundefined(slots[event_queue.entry[0]].decision)
==>
begin
  cmd_valid := true;
  cmd.slot := event_queue.entry[0];
  cmd.op := (slots[cmd.slot].decision = ACCEPT ? OP_READOUT : OP_DISCARD);
end;

rule "builder takes command" cmd_valid & builder.count < BuilderDepth ==>
begin
  TakeCommand();
end;

ruleset i: BuilderIndex do
  rule "builder acknowledges"
    i < builder.count
    & (builder.entry[i].op = OP_DISCARD
       | forall j: BuilderIndex do j >= i | builder.entry[j].op = OP_DISCARD endforall)
  ==>
  var s: Slot;
  begin
    s := builder.entry[i].slot;
    for j: BuilderIndex do
      if j >= i & j + 1 < builder.count then
        builder.entry[j] := builder.entry[j + 1];
      end;
    end;
    builder.count := builder.count - 1;
    undefine builder.entry[builder.count];
    Acknowledge(s);
  end;
end;

-- CHECKS

invariant "slot state matches the queues"
  forall s: Slot do
    (slots[s].state = WAIT_L1) = Contains(l1_pending, s)
    & (slots[s].state = ACQUIRE | slots[s].state = STORED) = Contains(event_queue, s)
    & ((slots[s].state = ACQUIRE | slots[s].state = STORED)
       & isundefined(slots[s].decision)) = Contains(l2_pending, s)
    & (slots[s].state = READOUT | slots[s].state = DISCARD)
      = (exists j: BuilderIndex do j < builder.count & builder.entry[j].slot = s endexists)
  endforall;

invariant "queues keep trigger order"
  forall i: Index do forall j: Index do
    (i < j & j < l1_pending.count -> Older(l1_pending.entry[i], l1_pending.entry[j]))
    & (i < j & j < l2_pending.count -> Older(l2_pending.entry[i], l2_pending.entry[j]))
    & (i < j & j < event_queue.count -> Older(event_queue.entry[i], event_queue.entry[j]))
    & (i < event_queue.count & j < l1_pending.count
       -> Older(event_queue.entry[i], l1_pending.entry[j]))
  endforall endforall;

invariant "ages are distinct"
  forall s: Slot do forall t: Slot do
    (Live(s) -> slots[s].age < LiveCount())
    & (s != t & Live(s) & Live(t) -> slots[s].age != slots[t].age)
  endforall endforall;

invariant "links close in queue order"
  forall l: Link do
    links[l].ptr <= event_queue.count
    & links[l].unclosed.count <= links[l].ptr
    & forall i: Index do
        i < event_queue.count ->
          (slots[event_queue.entry[i]].closed[l]
             = (i + links[l].unclosed.count < links[l].ptr))
          & (i < links[l].ptr & !slots[event_queue.entry[i]].closed[l]
             -> links[l].unclosed.entry[i - (links[l].ptr - links[l].unclosed.count)]
                = event_queue.entry[i])
      endforall
  endforall;

invariant "stored means every section closed"
  forall s: Slot do
    (slots[s].state = ACQUIRE | slots[s].state = STORED)
    -> ((slots[s].state = STORED) = forall l: Link do slots[s].closed[l] endforall)
  endforall;

invariant "command held stable"
  cmd_valid ->
    event_queue.count > 0 & event_queue.entry[0] = cmd.slot
    & slots[cmd.slot].state = STORED
    & (cmd.op = OP_READOUT) = (slots[cmd.slot].decision = ACCEPT);

invariant "builder readouts in trigger order"
  forall i: BuilderIndex do forall j: BuilderIndex do
    i < j & j < builder.count -> Older(builder.entry[i].slot, builder.entry[j].slot)
  endforall endforall;

liveness "everything drains once the environment stops"
  quiet & Drained();

-- COVERAGE

cover "L1 can match behind the head"
  l1_pending.count = 2
  & slots[l1_pending.entry[0]].evt != slots[l1_pending.entry[1]].evt;

cover "L2 can match behind the head"
  l2_pending.count = 2
  & slots[l2_pending.entry[0]].evt != slots[l2_pending.entry[1]].evt;

cover "discard behind a readout in the builder"
  builder.count = 2
  & builder.entry[0].op = OP_READOUT & builder.entry[1].op = OP_DISCARD;

cover "close lags two advances"
  exists l: Link do links[l].unclosed.count = 2 endexists;

cover "links at different events"
  exists l: Link do exists m: Link do links[l].ptr != links[m].ptr endexists endexists;

cover "reject while acquiring"
  exists s: Slot do slots[s].state = ACQUIRE & !isundefined(slots[s].decision)
           & slots[s].decision = REJECT endexists;

cover "accept while acquiring"
  exists s: Slot do slots[s].state = ACQUIRE & !isundefined(slots[s].decision)
           & slots[s].decision = ACCEPT endexists;

cover "stored event waits for its decision at the head"
  event_queue.count > 0 & slots[event_queue.entry[0]].state = STORED
  & isundefined(slots[event_queue.entry[0]].decision);

cover "L1 pending behind an acquiring event"
  l1_pending.count > 0 & event_queue.count > 0;
