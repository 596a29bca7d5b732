-- Left out:
-- * Event data, line writes and the memory banks. A section is its first
--   line, its page crossings and its close. The last line read of a page is
--   an input to the builder.
-- * Slots and events. Closed chains wait in one queue in close order, and the
--   builder takes the head for readout or for a discard.
-- * Busy reserves and L0 timing. A link opens a section only while the
--   available pages (free count minus outstanding claims) cover one section
--   claim, and the claim is taken when the section opens.
-- * The fill of the free list after reset. The model starts with every page
--   in the ring of its residue and the links asking for their spares. A
--   run clear returns to that state in one step, because in the design it is
--   a reset of every unit that holds a page.
-- * Next-table read latency. A read returns at the next clock edge (three
--   cycles in the design), which is enough because one read per engine is
--   ever in flight.
-- * Link and builder resets and zero-length sections.
-- * Bank timing. A page's residue only selects its free-list ring.
-- * Ring pointers. Each ring is a queue with its oldest entry first; the
--   head and count arithmetic of the rings is covered by the formal proof.
--
-- Decided here:
-- * The free list holds one ring per residue (page mod NumRegions), each
--   RegionPages long, and a page is pushed into the ring of its residue.
--   Pops rotate over the rings that hold pages.
-- * Free list pops use the registered counts, so a push is visible to pops
--   from the next cycle on and a pop never reads the entry being written.
-- * A pop is issued while prefetch entries plus the read in flight are below
--   PrefetchDepth. Read data enters the prefetch queue and is granted at the
--   earliest in the following cycle.
-- * One grant per cycle, round robin over links with fewer than SparePages
--   spares. A grant is registered by the link at the clock edge, so a link
--   is never granted more than SparePages.
-- * The free count (for the page reserve) is free list plus prefetch queue
--   plus the read in flight. It falls at a grant and rises at a push, and
--   outstanding falls at every grant after the fill.
-- * A link consumes its oldest spare. A close waits until the chain write
--   has been taken by the next table.
-- * A link crosses again only after its previous chain write was taken.
--   Crossings are a page of line writes apart, and the port serves every
--   requester within NumLinks + 1 cycles. The environment keeps to this and
--   the clock asserts it.
-- * The next table serves one access per cycle, round robin over the link
--   chain writes and the builder's read port. In the builder, line fetch has
--   the read port and the free port before the discard walk.
-- * The builder never reads the next entry of a chain's last page, and frees
--   a page when its next pointer is known (or it is the last page) and, for
--   a readout, its last line read has been granted.
-- * A freed page's next entry is stale (undefined here, so a read of it is
--   an error).

const
  NumPages: 8;
  NumRegions: 2;
  RegionPages: NumPages / NumRegions;
  NumLinks: 2;
  SparePages: 2;
  SectionPages: 2;   -- claim of one section, in pages
  PrefetchDepth: 3;
  MaxOutstanding: NumLinks * (SparePages + SectionPages);

type
  Page: scalarset(NumPages);
  LinkId: 0..NumLinks - 1;
  Requester: 0..NumLinks;  -- next-table port: links, then the builder
  Region: 0..NumRegions - 1;
  RegionIndex: 0..RegionPages - 1;
  RegionCount: 0..RegionPages;
  PrefetchIndex: 0..PrefetchDepth - 1;
  SpareIndex: 0..SparePages - 1;
  ChainLen: 0..SectionPages;
  ChainIndex: 0..NumPages - 1;

  Want: enum {WANT_NONE, WANT_OPEN, WANT_CROSS, WANT_CLOSE};

  LinkRec: record
    spare: array [SpareIndex] of Page;
    spare_count: 0..SparePages;
    open: boolean;       -- section claimed
    want: Want;          -- line waiting for a page, or close waiting
    first: Page;
    cur: Page;
    used: ChainLen;      -- pages consumed by the open section
    wr_valid: boolean;   -- chain write next[wr_page] = wr_next
    wr_page: Page;
    wr_next: Page;
  end;

  Chain: record
    first: Page;
    len: ChainLen;
  end;

  Engine: record
    active: boolean;
    cur: Page;
    left: ChainLen;      -- pages from cur to the end of the chain
    next_known: boolean;
    next: Page;
    lines_done: boolean; -- last line read of cur granted (readout only)
  end;

var
  -- residue of each page, fixed; part of the state so that page symmetry holds
  residue: array [Page] of Region;

  -- free list rings (1R1W RAM), oldest entry first, and pop path
  free_ram: array [Region] of array [RegionIndex] of Page;
  free_count: array [Region] of RegionCount;
  region_last: Region;   -- ring of the last pop
  read_valid: boolean;   -- free list read in flight
  read_page: Page;
  prefetch: array [PrefetchIndex] of Page;
  prefetch_count: 0..PrefetchDepth;
  grant_last: LinkId;
  fill_done: boolean;
  outstanding: 0..MaxOutstanding;

  -- next table (single-port RAM) and its arbiter
  next: array [Page] of Page;
  port_last: Requester;

  links: array [LinkId] of LinkRec;
  chains: array [ChainIndex] of Chain;
  chain_count: 0..NumPages;
  fetch: Engine;         -- builder line fetch
  walk: Engine;          -- builder discard walk
  quiet: boolean;        -- environment has stopped

-- COUNTS

function ListPages(): 0..NumPages;
var n: 0..NumPages;
begin
  n := 0;
  for r: Region do
    n := n + free_count[r];
  end;
  return n;
end;

function FreePages(): 0..NumPages;
begin
  return ListPages() + prefetch_count + (read_valid ? 1 : 0);
end;

function Available(): -MaxOutstanding..NumPages;
begin
  return FreePages() - outstanding;
end;

function RefillsOwed(): 0..NumLinks * SparePages;
var n: 0..NumLinks * SparePages;
begin
  n := 0;
  for l: LinkId do
    n := n + SparePages - links[l].spare_count;
  end;
  return n;
end;

-- Outstanding claims as they follow from the state: refills owed and the
-- unused claims of open sections.
function ClaimsHeld(): 0..MaxOutstanding;
var n: 0..MaxOutstanding;
begin
  n := (fill_done ? RefillsOwed() : 0);
  for l: LinkId do
    if links[l].open then
      n := n + SectionPages - links[l].used;
    end;
  end;
  return n;
end;

-- OWNERSHIP

function InFreeList(p: Page): 0..NumPages;
var n: 0..NumPages;
begin
  n := 0;
  for r: Region do
    for i: RegionIndex do
      if i < free_count[r] then
        if free_ram[r][i] = p then
          n := n + 1;
        end;
      end;
    end;
  end;
  return n;
end;

-- Pages in a ring that is not the ring of their residue
function Misplaced(): boolean;
begin
  return exists r: Region do exists i: RegionIndex do
           i < free_count[r] & residue[free_ram[r][i]] != r
         endexists endexists;
end;

-- Times p occurs on a chain of len pages from start. The chain write still
-- held by a link, if any, stands in for next[from_page].
function OnChain(p: Page; start: Page; len: ChainLen;
                 held: boolean; from_page: Page; to_page: Page): ChainLen;
var n: ChainLen;
var x: Page;
begin
  n := 0;
  if len > 0 then
    x := start;
    for k: 1..SectionPages do
      if k <= len then
        if x = p then
          n := n + 1;
        end;
        if k < len then
          if held & x = from_page then
            x := to_page;
          elsif isundefined(next[x]) then
            error "chain link not written";
          else
            x := next[x];
          end;
        end;
      end;
    end;
  end;
  return n;
end;

function Owners(p: Page): 0..4 * NumPages;
var n: 0..4 * NumPages;
begin
  n := InFreeList(p);
  if read_valid & read_page = p then
    n := n + 1;
  end;
  for i: PrefetchIndex do
    if i < prefetch_count & prefetch[i] = p then
      n := n + 1;
    end;
  end;
  for l: LinkId do
    for i: SpareIndex do
      if i < links[l].spare_count & links[l].spare[i] = p then
        n := n + 1;
      end;
    end;
    n := n + OnChain(p, links[l].first, links[l].used,
                     links[l].wr_valid, links[l].wr_page, links[l].wr_next);
  end;
  for c: ChainIndex do
    if c < chain_count then
      n := n + OnChain(p, chains[c].first, chains[c].len, false, p, p);
    end;
  end;
  if fetch.active then
    n := n + OnChain(p, fetch.cur, fetch.left, false, p, p);
  end;
  if walk.active then
    n := n + OnChain(p, walk.cur, walk.left, false, p, p);
  end;
  return n;
end;

function InPool(p: Page): boolean;
begin
  return InFreeList(p) > 0 | (read_valid & read_page = p)
         | exists i: PrefetchIndex do i < prefetch_count & prefetch[i] = p endexists;
end;

-- BUILDER HELPERS

function WantsRead(e: Engine): boolean;
begin
  return e.active & e.left > 1 & !e.next_known;
end;

function ReadyToFree(e: Engine; readout: boolean): boolean;
begin
  return e.active & (e.left = 1 | e.next_known) & (!readout | e.lines_done);
end;

procedure StepEngine(var e: Engine);
begin
  if e.left = 1 then
    e.active := false;
    undefine e.cur;
    e.left := 0;
  else
    e.cur := e.next;
    e.left := e.left - 1;
  end;
  e.next_known := false;
  undefine e.next;
  e.lines_done := false;
end;

procedure StartEngine(var e: Engine);
begin
  assert chain_count > 0 "no closed chain";
  e.active := true;
  e.cur := chains[0].first;
  e.left := chains[0].len;
  e.next_known := false;
  e.lines_done := false;
  for c: ChainIndex do
    if c + 1 < chain_count then
      chains[c] := chains[c + 1];
    end;
  end;
  chain_count := chain_count - 1;
  undefine chains[chain_count];
end;

procedure IdleEngine(var e: Engine);
begin
  e.active := false;
  undefine e.cur;
  e.left := 0;
  e.next_known := false;
  undefine e.next;
  e.lines_done := false;
end;

function Drained(): boolean;
begin
  return chain_count = 0 & !fetch.active & !walk.active & outstanding = 0
         & forall l: LinkId do
             !links[l].open & links[l].want = WANT_NONE & !links[l].wr_valid
             & links[l].spare_count = SparePages
           endforall;
end;

-- RESET
-- A run clear is a reset of every unit that holds a page: the prefetch queue,
-- the spares, open and stored chains and the builder are dropped, and the
-- free list is filled again with every page.

procedure ResetAll();
begin
  undefine free_ram;
  for r: Region do
    free_count[r] := 0;
  end;
  for p: Page do
    free_ram[residue[p]][free_count[residue[p]]] := p;
    free_count[residue[p]] := free_count[residue[p]] + 1;
    undefine next[p];
  end;
  region_last := NumRegions - 1;
  read_valid := false;
  undefine read_page;
  undefine prefetch;
  prefetch_count := 0;
  grant_last := NumLinks - 1;
  fill_done := false;
  outstanding := 0;
  port_last := NumLinks;
  for l: LinkId do
    undefine links[l];
    links[l].spare_count := 0;
    links[l].open := false;
    links[l].want := WANT_NONE;
    links[l].used := 0;
    links[l].wr_valid := false;
  end;
  undefine chains;
  chain_count := 0;
  undefine fetch;
  IdleEngine(fetch);
  undefine walk;
  IdleEngine(walk);
  quiet := false;
end;

startstate "reset"
var n: 0..NumPages;
begin
  n := 0;
  for p: Page do
    residue[p] := n % NumRegions;
    n := n + 1;
  end;
  ResetAll();
end;

-- CLOCK
-- Every decision below reads the state as registered at the start of the
-- cycle. Updates take effect at the clock edge, at the end of the rule.

rule "clock"
  true
==>
var grant_valid: boolean;
var grant_link: LinkId;
var grant_page: Page;
var port_valid: boolean;
var port_grant: Requester;
var push_valid: boolean;
var push_page: Page;
var push_fetch: boolean;
var pop_valid: boolean;
var pop_region: Region;
var pop_page: Page;
var push_region: Region;
var r: Region;
var spares_taken: array [LinkId] of boolean;
var cand: LinkId;
var req: Requester;
var q: Page;
begin
  -- grant: one page a cycle, round robin
  grant_valid := false;
  if prefetch_count > 0 then
    for k: 1..NumLinks do
      cand := (grant_last + k) % NumLinks;
      if !grant_valid & links[cand].spare_count < SparePages then
        grant_valid := true;
        grant_link := cand;
        grant_page := prefetch[0];
      end;
    end;
  end;

  -- next-table port: one access a cycle, round robin
  port_valid := false;
  for k: 1..NumLinks + 1 do
    req := (port_last + k) % (NumLinks + 1);
    if !port_valid then
      if req < NumLinks then
        if links[req].wr_valid then
          port_valid := true;
          port_grant := req;
        end;
      elsif WantsRead(fetch) | WantsRead(walk) then
        port_valid := true;
        port_grant := req;
      end;
    end;
  end;

  -- free port: one push a cycle, line fetch first
  push_valid := false;
  if ReadyToFree(fetch, true) then
    push_valid := true;
    push_fetch := true;
    push_page := fetch.cur;
  elsif ReadyToFree(walk, false) then
    push_valid := true;
    push_fetch := false;
    push_page := walk.cur;
  end;

  -- pop: registered counts, credit for the read in flight, rings in rotation
  pop_valid := false;
  if prefetch_count + (read_valid ? 1 : 0) < PrefetchDepth then
    for k: 1..NumRegions do
      r := (region_last + k) % NumRegions;
      if !pop_valid & free_count[r] > 0 then
        pop_valid := true;
        pop_region := r;
      end;
    end;
  end;
  if pop_valid then
    pop_page := free_ram[pop_region][0];
  end;

  -- links: consume spares, cross, close
  for l: LinkId do
    spares_taken[l] := false;
    switch links[l].want
    case WANT_OPEN:
      if links[l].spare_count > 0 then
        spares_taken[l] := true;
        links[l].first := links[l].spare[0];
        links[l].cur := links[l].spare[0];
        links[l].used := 1;
        links[l].want := WANT_NONE;
      end;
    case WANT_CROSS:
      if links[l].spare_count > 0 then
        assert !links[l].wr_valid "crossing with a chain write pending";
        spares_taken[l] := true;
        q := links[l].spare[0];
        links[l].wr_valid := true;
        links[l].wr_page := links[l].cur;
        links[l].wr_next := q;
        links[l].cur := q;
        links[l].used := links[l].used + 1;
        links[l].want := WANT_NONE;
      end;
    case WANT_CLOSE:
      if !links[l].wr_valid then
        assert chain_count < NumPages "chain queue overflow";
        chains[chain_count].first := links[l].first;
        chains[chain_count].len := links[l].used;
        chain_count := chain_count + 1;
        assert outstanding >= SectionPages - links[l].used "claim return below zero";
        outstanding := outstanding - (SectionPages - links[l].used);
        links[l].open := false;
        undefine links[l].first;
        undefine links[l].cur;
        links[l].used := 0;
        links[l].want := WANT_NONE;
      end;
    else
    end;
  end;

  -- next-table access at the edge
  if port_valid then
    if port_grant < NumLinks then
      next[links[port_grant].wr_page] := links[port_grant].wr_next;
      links[port_grant].wr_valid := false;
      undefine links[port_grant].wr_page;
      undefine links[port_grant].wr_next;
    elsif WantsRead(fetch) then
      fetch.next := next[fetch.cur];
      fetch.next_known := true;
    else
      walk.next := next[walk.cur];
      walk.next_known := true;
    end;
    port_last := port_grant;
  end;

  -- push at the edge
  if push_valid then
    push_region := residue[push_page];
    assert free_count[push_region] < RegionPages "free list region overflow";
    undefine next[push_page];
    if push_fetch then
      StepEngine(fetch);
    else
      StepEngine(walk);
    end;
  end;

  -- spare FIFOs: oldest spare taken, grant appended
  for l: LinkId do
    if spares_taken[l] then
      for i: SpareIndex do
        if i + 1 < links[l].spare_count then
          links[l].spare[i] := links[l].spare[i + 1];
        end;
      end;
      links[l].spare_count := links[l].spare_count - 1;
      undefine links[l].spare[links[l].spare_count];
    end;
  end;
  if grant_valid then
    assert links[grant_link].spare_count < SparePages "spare overflow";
    links[grant_link].spare[links[grant_link].spare_count] := grant_page;
    links[grant_link].spare_count := links[grant_link].spare_count + 1;
    grant_last := grant_link;
    if fill_done then
      assert outstanding > 0 "refill without a claim";
      outstanding := outstanding - 1;
    end;
  end;

  -- prefetch queue: head granted, read data lands behind
  if grant_valid then
    for i: PrefetchIndex do
      if i + 1 < prefetch_count then
        prefetch[i] := prefetch[i + 1];
      end;
    end;
    prefetch_count := prefetch_count - 1;
    undefine prefetch[prefetch_count];
  end;
  if read_valid then
    assert prefetch_count < PrefetchDepth "prefetch overflow";
    prefetch[prefetch_count] := read_page;
    prefetch_count := prefetch_count + 1;
  end;

  -- free list read and count
  if pop_valid then
    for i: RegionIndex do
      if i + 1 < free_count[pop_region] then
        free_ram[pop_region][i] := free_ram[pop_region][i + 1];
      end;
    end;
    free_count[pop_region] := free_count[pop_region] - 1;
    undefine free_ram[pop_region][free_count[pop_region]];
    region_last := pop_region;
    read_valid := true;
    read_page := pop_page;
  else
    read_valid := false;
    undefine read_page;
  end;
  if push_valid then
    free_ram[push_region][free_count[push_region]] := push_page;
    free_count[push_region] := free_count[push_region] + 1;
  end;

  if !fill_done then
    fill_done := forall l: LinkId do links[l].spare_count = SparePages endforall;
  end;
end;

-- ENVIRONMENT

ruleset l: LinkId do
  rule "first line"
    fill_done & !quiet & !links[l].open & links[l].want = WANT_NONE
    & Available() >= SectionPages
  ==>
  begin
    links[l].open := true;
    links[l].want := WANT_OPEN;
    outstanding := outstanding + SectionPages;
  end;

  -- a page of line writes lasts longer than any wait for the port
  rule "page crossing"
    !quiet & links[l].open & links[l].want = WANT_NONE
    & links[l].used > 0 & links[l].used < SectionPages & !links[l].wr_valid
  ==>
  begin
    links[l].want := WANT_CROSS;
  end;

  -- also after the environment stops: the section times out
  rule "section end"
    links[l].open & links[l].want = WANT_NONE & links[l].used > 0
  ==>
  begin
    links[l].want := WANT_CLOSE;
  end;
end;

rule "builder reads chain" chain_count > 0 & !fetch.active ==>
begin
  StartEngine(fetch);
end;

rule "builder discards chain" chain_count > 0 & !walk.active ==>
begin
  StartEngine(walk);
end;

rule "last line read granted" fetch.active & !fetch.lines_done ==>
begin
  fetch.lines_done := true;
end;

rule "run clear" true ==>
begin
  ResetAll();
end;

rule "environment stops" !quiet ==>
begin
  quiet := true;
end;

rule "environment resumes" quiet & Drained() ==>
begin
  quiet := false;
end;

-- CHECKS

invariant "every page has exactly one owner"
  forall p: Page do Owners(p) = 1 endforall;

invariant "no chain points at a free page"
  forall p: Page do
    InPool(p) -> (forall q: Page do isundefined(next[q]) | next[q] != p endforall)
  endforall;

invariant "outstanding claims match the state"
  outstanding = ClaimsHeld();

invariant "page reserve never negative"
  Available() >= 0;

-- so a link that asks for a spare always finds a page in the pool
invariant "pool covers every refill owed"
  fill_done -> FreePages() >= RefillsOwed();

invariant "every free-list page sits in the ring of its residue"
  !Misplaced();

invariant "free list count in range"
  ListPages() + prefetch_count + (read_valid ? 1 : 0) <= NumPages
  & prefetch_count + (read_valid ? 1 : 0) <= PrefetchDepth;

invariant "engine next is the table entry"
  (fetch.active & fetch.next_known -> fetch.next = next[fetch.cur])
  & (walk.active & walk.next_known -> walk.next = next[walk.cur]);

liveness "every page returns once the environment stops"
  quiet & Drained();

-- COVERAGE

cover "two chain writes wait for the port"
  forall l: LinkId do links[l].wr_valid endforall;

cover "chain write meets a builder read"
  (exists l: LinkId do links[l].wr_valid endexists)
  & (WantsRead(fetch) | WantsRead(walk));

cover "line fetch and discard walk read at once"
  WantsRead(fetch) & WantsRead(walk);

cover "line fetch and discard walk free at once"
  ReadyToFree(fetch, true) & ReadyToFree(walk, false);

cover "close waits for its chain write"
  exists l: LinkId do links[l].want = WANT_CLOSE & links[l].wr_valid endexists;

cover "push and pop in one cycle"
  ListPages() > 0 & prefetch_count + (read_valid ? 1 : 0) < PrefetchDepth
  & (ReadyToFree(fetch, true) | ReadyToFree(walk, false));

cover "no free page"
  FreePages() = 0;

cover "both links in a section at the reserve"
  (forall l: LinkId do links[l].open endforall) & Available() = 0;
