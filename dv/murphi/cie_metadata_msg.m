-- Metadata protocol message model

const
  -- sizes
  PAGES: 2;
  LINES: 2;
  MINOR_MAX: 1;
  MAJOR_MAX: 2;
  VERSION_MAX: 7;
  EPOCH_MAX: 1;
  TRACKERS: 2;
  IDS: 1;
  CACHE_WAYS: 2;
  EVICTION_ENTRIES: 2;
  WRITE_SLOTS: 3;
  NODE: PAGES;
  MINOR_STATES: MINOR_MAX+1;
  BLOCK_CODES: (MAJOR_MAX+1)*MINOR_STATES*MINOR_STATES;
  PRISTINE: -1;

  -- budgets of the environment
  REQUEST_BUDGET: 3;
  REPLAY_BUDGET: 1;
  ERROR_BUDGET: 1;
  ZEROIZE_BUDGET: 0;
  INIT_BUDGET: 0;
  ACTIVE_PAGES: 2;
  ALLOW_READ: true;
  ALLOW_WRITE: true;
  ALLOW_PARTIAL: false;
  TAG_LINES: false;
  META_EVICTIONS: true;
  PRESET_MAX: false;
  CHECK_PROGRESS: false;
  CHECK_ROLLBACK: true;

  -- architecture rules, false or a lower drain level gives the faulty variant
  RULE_SHARED_FETCH: true;
  RULE_CHAIN_RESERVE: true;
  RULE_SEALED_WAIT: true;
  RULE_DRAIN: 2;
  RULE_TREE_FAILED: true;
  RULE_META_HOLD: true;
  RULE_TAG_HOLD: true;
  RULE_TAG_FETCH_ORDER: true;

type
  Page: 0..PAGES-1;
  Line: 0..LINES-1;
  Major: 0..MAJOR_MAX;
  Minor: 0..MINOR_MAX;
  MinorSum: 0..LINES*MINOR_MAX;
  Version: 0..VERSION_MAX;
  Epoch: 0..EPOCH_MAX;
  Tracker: 0..TRACKERS-1;
  AxiId: 0..IDS-1;
  Way: 0..CACHE_WAYS-1;
  WayOption: -1..CACHE_WAYS-1;
  Entry: 0..EVICTION_ENTRIES-1;
  EntryOption: -1..EVICTION_ENTRIES-1;
  EntryCount: 0..EVICTION_ENTRIES;
  WriteSlot: 0..WRITE_SLOTS-1;
  WriteSlotOption: -1..WRITE_SLOTS-1;
  MetaAddr: 0..PAGES;

  -- a counter block is held as one code, major then the minors of lines 1 and 0
  Counter: 0..BLOCK_CODES-1;
  Slot: PRISTINE..BLOCK_CODES-1;

  -- one metadata line, a counter block uses counter and the node uses version and slot
  MetaLine: record
    written: boolean;
    epoch: Epoch;
    counter: Counter;
    version: Version;
    slot: array [Page] of Slot;
  end;

  -- counter that a data line, a tag or a request was produced under
  Stamp: record
    written: boolean;
    epoch: Epoch;
    major: Major;
    minor: Minor;
  end;

  RootSlot: record
    pristine: boolean;
    node: MetaLine;
  end;

  CacheLine: record
    valid: boolean;
    addr: MetaAddr;
    line: MetaLine;
    dirty: boolean;
    pinned: boolean;
  end;

  EvictionState: enum { ENTRY_FREE, ENTRY_FETCH, ENTRY_SEALED };

  EvictionEntry: record
    state: EvictionState;
    addr: MetaAddr;
    line: MetaLine;
    child: Entry;
    own_fetch: boolean;
    parent_wait: boolean;
    parent_done: boolean;
    reserve: boolean;
    written: boolean;
    acked: boolean;
  end;

  FetchState: enum { FETCH_IDLE, FETCH_ISSUED, FETCH_RETURNED };

  MetaFetch: record
    state: FetchState;
    image: MetaLine;
    failed: boolean;
    walk: boolean;
    chain: boolean;
    chain_entry: Entry;
  end;

  WalkSlot: record
    active: boolean;
  end;

  TagLine: record
    valid: boolean;
    page: Page;
    present: array [Line] of boolean;
    dirty: array [Line] of boolean;
    tag: array [Line] of Stamp;
  end;

  TagEviction: record
    valid: boolean;
    page: Page;
    dirty: array [Line] of boolean;
    tag: array [Line] of Stamp;
    written: boolean;
    acked: boolean;
  end;

  TagFetchState: enum { TAG_FETCH_IDLE, TAG_FETCH_ISSUED, TAG_FETCH_PERFORMED };

  TagFetch: record
    state: TagFetchState;
    image: array [Line] of Stamp;
  end;

  WriteRequest: record
    valid: boolean;
    tag_line: boolean;
    addr: MetaAddr;
    page: Page;
    image: MetaLine;
    strobe: array [Line] of boolean;
    tag: array [Line] of Stamp;
    source: Entry;
    ack_expected: boolean;
  end;

  Kind: enum { KIND_READ, KIND_WRITE, KIND_PARTIAL };
  Phase: enum { PHASE_IDLE, PHASE_HAZARD, PHASE_COUNTER, PHASE_WALK,
                PHASE_TRIGGER, PHASE_READ, PHASE_WRITE, PHASE_RESPOND };
  Wait: enum { WAIT_NONE, WAIT_PENDING, WAIT_DONE };

  TrackerEntry: record
    phase: Phase;
    kind: Kind;
    page: Page;
    line: Line;
    id: AxiId;
    merged: boolean;
    counter: Stamp;
    tag_state: Wait;
    tag: Stamp;
    data_state: Wait;
    data: Stamp;
    failed: boolean;
    older: array [Tracker] of boolean;
  end;

  JobPhase: enum { JOB_IDLE, JOB_DRAIN, JOB_KEYS, JOB_LINES };
  JobStep: enum { STEP_READ, STEP_WRITE, STEP_DONE };

  Job: record
    phase: JobPhase;
    page: Page;
    trigger: Tracker;
    old: Counter;
    step: array [Line] of JobStep;
    tag_state: array [Line] of Wait;
    tag: array [Line] of Stamp;
  end;

  BlockMark: record
    written: boolean;
    major: Major;
    sum: MinorSum;
  end;

  VersionMark: record
    written: boolean;
    version: Version;
  end;

var
  -- DRAM and the previous image of every line
  dram_meta: array [MetaAddr] of MetaLine;
  old_meta: array [MetaAddr] of MetaLine;
  dram_data: array [Page] of array [Line] of Stamp;
  old_data: array [Page] of array [Line] of Stamp;
  dram_tag: array [Page] of array [Line] of Stamp;
  old_tag: array [Page] of array [Line] of Stamp;
  write_queue: array [WriteSlot] of WriteRequest;

  -- engine
  epoch: Epoch;
  root: RootSlot;
  cache: array [Way] of CacheLine;
  eviction: array [Entry] of EvictionEntry;
  reserved: EntryCount;
  fetch: array [MetaAddr] of MetaFetch;
  walk: array [Page] of WalkSlot;
  tag_cache: TagLine;
  tag_eviction: TagEviction;
  tag_fetch: array [Page] of TagFetch;
  tracker: array [Tracker] of TrackerEntry;
  job: Job;
  tree_failed: boolean;
  key_valid: boolean;
  init_pending: boolean;

  -- environment budgets
  requests_left: 0..REQUEST_BUDGET;
  replays_left: 0..REPLAY_BUDGET;
  errors_left: 0..ERROR_BUDGET;
  zeroize_left: 0..ZEROIZE_BUDGET;
  init_left: 0..INIT_BUDGET;

  -- reference state
  last_data: array [Page] of array [Line] of Stamp;
  last_block: array [Page] of BlockMark;
  last_version: VersionMark;
  clean: boolean;


-- Build and compare values

function BlockMajor(c: Counter): Major;
begin
  return c / (MINOR_STATES * MINOR_STATES);
end;

function BlockMinor(c: Counter; l: Line): Minor;
begin
  if l = 0 then
    return c % MINOR_STATES;
  end;
  return (c / MINOR_STATES) % MINOR_STATES;
end;

function BlockWithMinor(c: Counter; l: Line; v: Minor): Counter;
begin
  if l = 0 then
    return c - BlockMinor(c, 0) + v;
  end;
  return c - BlockMinor(c, 1) * MINOR_STATES + v * MINOR_STATES;
end;

function BlockOfMajor(major: Major): Counter;
begin
  return major * MINOR_STATES * MINOR_STATES;
end;

function CounterEqual(a: Counter; b: Counter): boolean;
begin
  return a = b;
end;

function NodeEqual(a: MetaLine; b: MetaLine): boolean;
begin
  if a.version != b.version then return false; end;
  for p: Page do
    if a.slot[p] != b.slot[p] then return false; end;
  end;
  return true;
end;

function StampEqual(a: Stamp; b: Stamp): boolean;
begin
  if !a.written | !b.written then return false; end;
  return a.epoch = b.epoch & a.major = b.major & a.minor = b.minor;
end;

function MinorSumOf(c: Counter): MinorSum;
var sum: MinorSum;
begin
  sum := 0;
  for l: Line do sum := sum + BlockMinor(c, l); end;
  return sum;
end;

function ZeroCounter(): Counter;
begin
  return 0;
end;

function ZeroNode(): MetaLine;
var n: MetaLine;
begin
  undefine n;
  n.version := 0;
  for p: Page do
    n.slot[p] := PRISTINE;
  end;
  return n;
end;

function MakeStamp(major: Major; minor: Minor): Stamp;
var s: Stamp;
begin
  s.written := true;
  s.epoch := epoch;
  s.major := major;
  s.minor := minor;
  return s;
end;

function IsZeroStamp(s: Stamp): boolean;
begin
  return s.major = 0 & s.minor = 0;
end;


-- Find metadata on chip

function CacheWay(addr: MetaAddr): WayOption;
begin
  for w: Way do
    if cache[w].valid & cache[w].addr = addr then return w; end;
  end;
  return -1;
end;

function FreeWay(): WayOption;
begin
  for w: Way do
    if !cache[w].valid then return w; end;
  end;
  return -1;
end;

function VisibleEntry(addr: MetaAddr): EntryOption;
begin
  for e: Entry do
    if eviction[e].state = ENTRY_SEALED & eviction[e].addr = addr then return e; end;
  end;
  return -1;
end;

function FetchingEntry(addr: MetaAddr): EntryOption;
begin
  for e: Entry do
    if eviction[e].state = ENTRY_FETCH & eviction[e].addr = addr then return e; end;
  end;
  return -1;
end;

function FreeEntry(): EntryOption;
begin
  for e: Entry do
    if eviction[e].state = ENTRY_FREE then return e; end;
  end;
  return -1;
end;

function FreeEntryCount(): EntryCount;
var count: EntryCount;
begin
  count := 0;
  for e: Entry do
    if eviction[e].state = ENTRY_FREE then count := count + 1; end;
  end;
  return count;
end;

function FreeWriteSlot(): WriteSlotOption;
begin
  for s: WriteSlot do
    if !write_queue[s].valid then return s; end;
  end;
  return -1;
end;

function NodeOnChip(): boolean;
begin
  return CacheWay(NODE) >= 0 | VisibleEntry(NODE) >= 0;
end;

function NodeKnown(): boolean;
begin
  return NodeOnChip() | root.pristine;
end;

function NodeContent(): MetaLine;
var w: WayOption;
    e: EntryOption;
begin
  w := CacheWay(NODE);
  if w >= 0 then return cache[w].line; end;
  e := VisibleEntry(NODE);
  if e >= 0 then return eviction[e].line; end;
  return ZeroNode();
end;

function CounterOnChip(p: Page): boolean;
begin
  return CacheWay(p) >= 0 | VisibleEntry(p) >= 0;
end;

function CounterContent(p: Page): Counter;
var w: WayOption;
    e: EntryOption;
begin
  w := CacheWay(p);
  if w >= 0 then return cache[w].line.counter; end;
  e := VisibleEntry(p);
  return eviction[e].line.counter;
end;

function CopiesOnChip(addr: MetaAddr): 0..CACHE_WAYS+EVICTION_ENTRIES;
var count: 0..CACHE_WAYS+EVICTION_ENTRIES;
begin
  count := 0;
  for w: Way do
    if cache[w].valid & cache[w].addr = addr then count := count + 1; end;
  end;
  for e: Entry do
    if eviction[e].state = ENTRY_SEALED & eviction[e].addr = addr then count := count + 1; end;
  end;
  return count;
end;

function TagKnown(p: Page; l: Line): boolean;
begin
  if !TAG_LINES then return true; end;
  if tag_cache.valid & tag_cache.page = p then
    if tag_cache.present[l] then return true; end;
  end;
  if tag_eviction.valid & tag_eviction.page = p then
    if tag_eviction.dirty[l] then return true; end;
  end;
  return false;
end;

function TagValue(p: Page; l: Line): Stamp;
begin
  if !TAG_LINES then return dram_tag[p][l]; end;
  if tag_cache.valid & tag_cache.page = p then
    if tag_cache.present[l] then return tag_cache.tag[l]; end;
  end;
  return tag_eviction.tag[l];
end;

function TagRoom(p: Page): boolean;
begin
  if !TAG_LINES then return true; end;
  return !tag_cache.valid | tag_cache.page = p;
end;

function Live(t: Tracker): boolean;
begin
  return tracker[t].phase != PHASE_IDLE;
end;

function IsWrite(t: Tracker): boolean;
begin
  return tracker[t].kind != KIND_READ;
end;

function WantsWriteCounter(t: Tracker): boolean;
begin
  return tracker[t].kind = KIND_WRITE | (tracker[t].kind = KIND_PARTIAL & tracker[t].merged);
end;

-- A request holds a counter value while its memory access is outstanding.
function HoldsCounter(t: Tracker): boolean;
begin
  return tracker[t].phase = PHASE_READ | tracker[t].phase = PHASE_WRITE;
end;

function BlocksDrain(t: Tracker): boolean;
begin
  if RULE_DRAIN = 0 then
    return Live(t);
  elsif RULE_DRAIN = 1 then
    return HoldsCounter(t) | tracker[t].phase = PHASE_RESPOND
           | (tracker[t].kind = KIND_PARTIAL & tracker[t].merged);
  else
    return HoldsCounter(t);
  end;
end;

function JobHoldsPage(p: Page): boolean;
begin
  return job.phase != JOB_IDLE & job.page = p;
end;


-- Check against the reference state

procedure UseDataNonce(p: Page; l: Line; s: Stamp);
begin
  if last_data[p][l].written then
    if s.major < last_data[p][l].major
       | (s.major = last_data[p][l].major & s.minor <= last_data[p][l].minor) then
      error "data nonce used twice";
    end;
  end;
  last_data[p][l] := s;
end;

procedure UseBlockNonce(p: Page; c: Counter);
var sum: MinorSum;
begin
  sum := MinorSumOf(c);
  if last_block[p].written then
    if BlockMajor(c) < last_block[p].major
       | (BlockMajor(c) = last_block[p].major & sum <= last_block[p].sum) then
      error "counter block tag nonce used twice";
    end;
  end;
  last_block[p].written := true;
  last_block[p].major := BlockMajor(c);
  last_block[p].sum := sum;
end;

procedure UseNodeNonce(v: Version);
begin
  if last_version.written & v <= last_version.version then
    error "tree node version used twice";
  end;
  last_version.written := true;
  last_version.version := v;
end;

procedure CheckRelease(p: Page; l: Line; s: Stamp);
begin
  if last_data[p][l].written then
    if !StampEqual(s, last_data[p][l]) then
      error "stale data released as OKAY";
    end;
  elsif !IsZeroStamp(s) then
    error "data released for a line never written";
  end;
end;

procedure CheckFlag();
begin
  if clean then
    error "clean access flagged";
  end;
end;


-- Update engine state

procedure ClearTracker(t: Tracker);
begin
  tracker[t].phase := PHASE_IDLE;
  undefine tracker[t].kind;
  undefine tracker[t].page;
  undefine tracker[t].line;
  undefine tracker[t].id;
  undefine tracker[t].merged;
  undefine tracker[t].counter;
  undefine tracker[t].tag_state;
  undefine tracker[t].tag;
  undefine tracker[t].data_state;
  undefine tracker[t].data;
  undefine tracker[t].failed;
  undefine tracker[t].older;
  for u: Tracker do
    if tracker[u].phase != PHASE_IDLE then
      tracker[u].older[t] := false;
    end;
  end;
end;

procedure ClearWay(w: Way);
begin
  cache[w].valid := false;
  undefine cache[w].addr;
  undefine cache[w].line;
  undefine cache[w].dirty;
  undefine cache[w].pinned;
end;

procedure ClearEntry(e: Entry);
begin
  eviction[e].state := ENTRY_FREE;
  undefine eviction[e].addr;
  undefine eviction[e].line;
  undefine eviction[e].child;
  undefine eviction[e].own_fetch;
  undefine eviction[e].parent_wait;
  undefine eviction[e].parent_done;
  undefine eviction[e].reserve;
  undefine eviction[e].written;
  undefine eviction[e].acked;
end;

procedure ClearFetch(a: MetaAddr);
begin
  fetch[a].state := FETCH_IDLE;
  undefine fetch[a].image;
  undefine fetch[a].failed;
  fetch[a].walk := false;
  fetch[a].chain := false;
  undefine fetch[a].chain_entry;
end;

procedure ClearWriteSlot(s: WriteSlot);
begin
  write_queue[s].valid := false;
  undefine write_queue[s].tag_line;
  undefine write_queue[s].addr;
  undefine write_queue[s].page;
  undefine write_queue[s].image;
  undefine write_queue[s].strobe;
  undefine write_queue[s].tag;
  undefine write_queue[s].source;
  undefine write_queue[s].ack_expected;
end;

procedure ClearTagCache();
begin
  tag_cache.valid := false;
  undefine tag_cache.page;
  undefine tag_cache.present;
  undefine tag_cache.dirty;
  undefine tag_cache.tag;
end;

procedure ClearTagEviction();
begin
  tag_eviction.valid := false;
  undefine tag_eviction.page;
  undefine tag_eviction.dirty;
  undefine tag_eviction.tag;
  undefine tag_eviction.written;
  undefine tag_eviction.acked;
end;

procedure PlaceTag(p: Page; l: Line; s: Stamp);
begin
  if !TAG_LINES then
    -- ideal tag store
    old_tag[p][l] := dram_tag[p][l];
    dram_tag[p][l] := s;
    return;
  end;
  if !tag_cache.valid then
    tag_cache.valid := true;
    tag_cache.page := p;
    for m: Line do
      tag_cache.present[m] := false;
      tag_cache.dirty[m] := false;
      undefine tag_cache.tag[m];
    end;
  end;
  tag_cache.present[l] := true;
  tag_cache.dirty[l] := true;
  tag_cache.tag[l] := s;
end;

procedure LookupTag(t: Tracker);
begin
  if TagKnown(tracker[t].page, tracker[t].line) then
    tracker[t].tag_state := WAIT_DONE;
    tracker[t].tag := TagValue(tracker[t].page, tracker[t].line);
  else
    tracker[t].tag_state := WAIT_PENDING;
  end;
end;

procedure Respond(t: Tracker; failed: boolean);
begin
  tracker[t].phase := PHASE_RESPOND;
  tracker[t].failed := tracker[t].failed | failed;
  undefine tracker[t].tag_state;
  undefine tracker[t].tag;
  undefine tracker[t].data_state;
  undefine tracker[t].data;
  undefine tracker[t].counter;
  undefine tracker[t].merged;
end;

-- Encrypt a write under its counter and send the line and its tag.
procedure SendWrite(t: Tracker; s: Stamp);
begin
  UseDataNonce(tracker[t].page, tracker[t].line, s);
  PlaceTag(tracker[t].page, tracker[t].line, s);
  tracker[t].counter := s;
  tracker[t].phase := PHASE_WRITE;
  tracker[t].data_state := WAIT_PENDING;
end;

procedure RequestFetch(a: MetaAddr);
begin
  if fetch[a].state = FETCH_IDLE then
    fetch[a].state := FETCH_ISSUED;
  end;
  fetch[a].walk := true;
end;

procedure DiscardWrite(e: Entry);
begin
  for s: WriteSlot do
    if write_queue[s].valid then
      if !write_queue[s].tag_line & write_queue[s].ack_expected then
        if write_queue[s].source = e then
          write_queue[s].ack_expected := false;
        end;
      end;
    end;
  end;
end;

procedure ReleaseReserve(e: Entry);
begin
  if eviction[e].reserve then
    eviction[e].reserve := false;
    reserved := reserved - 1;
  end;
end;

-- Seal a node entry, update the root and check the version nonce.
procedure SealNode(e: Entry);
begin
  if eviction[e].line.version = VERSION_MAX then
    error "model bound: node version";
  end;
  eviction[e].line.version := eviction[e].line.version + 1;
  UseNodeNonce(eviction[e].line.version);
  eviction[e].state := ENTRY_SEALED;
  eviction[e].parent_done := true;
  eviction[e].written := false;
  eviction[e].acked := false;
  root.pristine := false;
  root.node := eviction[e].line;
end;

-- Apply the child update of a chain to its parent entry and seal the parent.
procedure AdoptParent(e: Entry; n: MetaLine);
var c: Entry;
begin
  c := eviction[e].child;
  eviction[e].line := n;
  undefine eviction[e].line.written;
  undefine eviction[e].line.epoch;
  eviction[e].line.slot[eviction[c].addr] := eviction[c].line.counter;
  eviction[c].parent_wait := false;
  eviction[c].parent_done := true;
  ReleaseReserve(c);
  undefine eviction[e].child;
  undefine eviction[e].own_fetch;
  SealNode(e);
end;

procedure DiscardChain(e: Entry);
var c: Entry;
begin
  c := eviction[e].child;
  DiscardWrite(c);
  ReleaseReserve(c);
  ClearEntry(c);
  ClearEntry(e);
  CheckFlag();
  if RULE_TREE_FAILED then
    tree_failed := true;
  end;
end;

-- Resolve the parent node fetched for a write-back chain.
procedure ResolveChain(e: Entry; image: MetaLine; failed: boolean);
begin
  if failed | !image.written then
    DiscardChain(e);
  elsif root.pristine | image.epoch != epoch then
    DiscardChain(e);
  elsif !NodeEqual(image, root.node) then
    DiscardChain(e);
  else
    AdoptParent(e, image);
  end;
end;

-- Hand a returned node fetch to the chain that joined it.
procedure ChainTakesFetch();
var image: MetaLine;
begin
  if fetch[NODE].failed then
    undefine image;
    ResolveChain(fetch[NODE].chain_entry, image, true);
  else
    ResolveChain(fetch[NODE].chain_entry, fetch[NODE].image, false);
  end;
  fetch[NODE].chain := false;
  undefine fetch[NODE].chain_entry;
  if !fetch[NODE].walk | NodeOnChip() then
    ClearFetch(NODE);
  end;
end;

procedure FailWalk(p: Page);
begin
  CheckFlag();
  for t: Tracker do
    if tracker[t].phase = PHASE_WALK & tracker[t].page = p then
      Respond(t, true);
    end;
  end;
  walk[p].active := false;
end;

procedure ResumeWalk(p: Page);
begin
  for t: Tracker do
    if tracker[t].phase = PHASE_WALK & tracker[t].page = p then
      tracker[t].phase := PHASE_COUNTER;
    end;
  end;
  walk[p].active := false;
end;

procedure InstallWay(a: MetaAddr; m: MetaLine);
var w: WayOption;
begin
  w := FreeWay();
  cache[w].valid := true;
  cache[w].addr := a;
  cache[w].line := m;
  undefine cache[w].line.written;
  undefine cache[w].line.epoch;
  cache[w].dirty := false;
  cache[w].pinned := false;
end;

function WalkNodeReady(): boolean;
begin
  return NodeKnown()
         | (fetch[NODE].state = FETCH_RETURNED & fetch[NODE].walk & !fetch[NODE].chain);
end;

-- The walk can finish once its node is known and its block has returned or is pristine.
function WalkReady(p: Page): boolean;
var n: MetaLine;
begin
  if !WalkNodeReady() | fetch[p].state = FETCH_ISSUED then return false; end;
  if fetch[p].state = FETCH_RETURNED then return true; end;
  if !NodeKnown() then
    return fetch[NODE].failed | !fetch[NODE].image.written
           | fetch[NODE].image.slot[p] = PRISTINE;
  end;
  n := NodeContent();
  return n.slot[p] = PRISTINE;
end;

function NodePristineSlot(p: Page): boolean;
var n: MetaLine;
begin
  if !NodeKnown() then return false; end;
  n := NodeContent();
  return n.slot[p] = PRISTINE;
end;

function CounterNotBehind(p: Page): boolean;
var c: Counter;
begin
  if !CounterOnChip(p) then return true; end;
  c := CounterContent(p);
  for l: Line do
    if last_data[p][l].written then
      if BlockMajor(c) < last_data[p][l].major
         | (BlockMajor(c) = last_data[p][l].major & BlockMinor(c, l) < last_data[p][l].minor) then
        return false;
      end;
    end;
  end;
  return true;
end;

function CanIncrement(t: Tracker): boolean;
var w: WayOption;
begin
  w := CacheWay(tracker[t].page);
  if w < 0 then return false; end;
  return BlockMinor(cache[w].line.counter, tracker[t].line) < MINOR_MAX | job.phase = JOB_IDLE;
end;

procedure StartJob(t: Tracker; w: Way);
begin
  job.phase := JOB_DRAIN;
  job.page := tracker[t].page;
  job.trigger := t;
  job.old := cache[w].line.counter;
  cache[w].pinned := true;
  tracker[t].phase := PHASE_TRIGGER;
end;

procedure ClearJob();
begin
  job.phase := JOB_IDLE;
  undefine job.page;
  undefine job.trigger;
  undefine job.old;
  undefine job.step;
  undefine job.tag_state;
  undefine job.tag;
end;


-- Issue LLC requests

ruleset kind: Kind; p: Page; l: Line; i: AxiId; t: Tracker do
  rule "llc issues a line request"
    requests_left > 0 & tracker[t].phase = PHASE_IDLE & p < ACTIVE_PAGES
    & (ALLOW_WRITE | kind != KIND_WRITE)
    & (forall u: Tracker do u < t -> tracker[u].phase != PHASE_IDLE end)
    & (ALLOW_PARTIAL | kind != KIND_PARTIAL)
    & (ALLOW_READ | kind != KIND_READ)
  ==>
  begin
    requests_left := requests_left - 1;
    tracker[t].kind := kind;
    tracker[t].page := p;
    tracker[t].line := l;
    tracker[t].id := i;
    tracker[t].merged := false;
    tracker[t].failed := false;
    undefine tracker[t].counter;
    undefine tracker[t].tag_state;
    undefine tracker[t].tag;
    undefine tracker[t].data_state;
    undefine tracker[t].data;
      for u: Tracker do
      tracker[t].older[u] := u != t & tracker[u].phase != PHASE_IDLE;
    end;
    tracker[t].phase := PHASE_HAZARD;
  end;
end;


-- Step tracker entries

ruleset t: Tracker do
  rule "tracker clears the same-line hazard"
    tracker[t].phase = PHASE_HAZARD
    & !(exists u: Tracker do
          tracker[t].older[u] & tracker[u].page = tracker[t].page
          & tracker[u].line = tracker[t].line & (IsWrite(t) | IsWrite(u))
        end)
  ==>
  begin
    tracker[t].phase := PHASE_COUNTER;
  end;

  rule "tracker gives up on a dead tree or key"
    tracker[t].phase = PHASE_COUNTER & !init_pending
    & (tree_failed | !key_valid | tracker[t].failed)
  ==>
  begin
    Respond(t, true);
  end;

  rule "tracker starts a walk"
    tracker[t].phase = PHASE_COUNTER & !init_pending
    & !tree_failed & key_valid & !tracker[t].failed
    & !JobHoldsPage(tracker[t].page)
    & !CounterOnChip(tracker[t].page)
  ==>
  begin
    walk[tracker[t].page].active := true;
    tracker[t].phase := PHASE_WALK;
  end;

  rule "tracker takes a read counter"
    tracker[t].phase = PHASE_COUNTER & !init_pending
    & !tree_failed & key_valid & !tracker[t].failed
    & !JobHoldsPage(tracker[t].page)
    & !WantsWriteCounter(t)
    & CounterOnChip(tracker[t].page)
  ==>
  var c: Counter;
      s: Stamp;
  begin
    c := CounterContent(tracker[t].page);
    s := MakeStamp(BlockMajor(c), BlockMinor(c, tracker[t].line));
    if IsZeroStamp(s) then
      -- zero-counter fast path
      CheckRelease(tracker[t].page, tracker[t].line, s);
      if tracker[t].kind = KIND_READ then
        Respond(t, false);
      else
        tracker[t].merged := true;
      end;
    else
      tracker[t].counter := s;
      tracker[t].phase := PHASE_READ;
      tracker[t].data_state := WAIT_PENDING;
      LookupTag(t);
    end;
  end;

  rule "tracker increments the minor"
    tracker[t].phase = PHASE_COUNTER & !init_pending
    & !tree_failed & key_valid & !tracker[t].failed
    & !JobHoldsPage(tracker[t].page)
    & WantsWriteCounter(t)
    & CanIncrement(t)
    & TagRoom(tracker[t].page)
  ==>
  var w: Way;
      c: Counter;
  begin
    w := CacheWay(tracker[t].page);
    c := cache[w].line.counter;
    if BlockMinor(c, tracker[t].line) < MINOR_MAX then
      cache[w].line.counter := BlockWithMinor(c, tracker[t].line, BlockMinor(c, tracker[t].line) + 1);
      cache[w].dirty := true;
      SendWrite(t, MakeStamp(BlockMajor(c), BlockMinor(c, tracker[t].line) + 1));
    else
      if BlockMajor(c) = MAJOR_MAX then
        error "model bound: major";
      end;
      StartJob(t, w);
    end;
  end;

  -- A sealed entry serves reads only, so a write waits for it to retire.
  rule "tracker increments inside a sealed entry"
    !RULE_SEALED_WAIT
    & tracker[t].phase = PHASE_COUNTER & !init_pending
    & !tree_failed & key_valid & !tracker[t].failed
    & !JobHoldsPage(tracker[t].page)
    & WantsWriteCounter(t)
    & VisibleEntry(tracker[t].page) >= 0
    & TagRoom(tracker[t].page)
  ==>
  var e: Entry;
      c: Counter;
  begin
    e := VisibleEntry(tracker[t].page);
    c := eviction[e].line.counter;
    if BlockMinor(c, tracker[t].line) < MINOR_MAX then
      eviction[e].line.counter := BlockWithMinor(c, tracker[t].line, BlockMinor(c, tracker[t].line) + 1);
      SendWrite(t, MakeStamp(BlockMajor(c), BlockMinor(c, tracker[t].line) + 1));
    end;
  end;

  rule "trigger write resumes after the commit"
    tracker[t].phase = PHASE_TRIGGER & job.phase = JOB_LINES
    & TagRoom(tracker[t].page)
  ==>
  begin
    SendWrite(t, MakeStamp(BlockMajor(job.old) + 1, 0));
  end;

  rule "tracker verifies read data"
    tracker[t].phase = PHASE_READ
    & tracker[t].data_state = WAIT_DONE & tracker[t].tag_state = WAIT_DONE
  ==>
  var ok: boolean;
  begin
    ok := StampEqual(tracker[t].data, tracker[t].counter)
          & StampEqual(tracker[t].tag, tracker[t].counter);
    if ok then
      CheckRelease(tracker[t].page, tracker[t].line, tracker[t].counter);
    else
      CheckFlag();
    end;
    if tracker[t].kind = KIND_READ | !ok | tracker[t].failed then
      Respond(t, !ok);
    else
      tracker[t].merged := true;
      tracker[t].phase := PHASE_COUNTER;
      undefine tracker[t].counter;
      undefine tracker[t].tag_state;
      undefine tracker[t].tag;
      undefine tracker[t].data_state;
      undefine tracker[t].data;
        end;
  end;

  rule "tracker responds in ID order"
    tracker[t].phase = PHASE_RESPOND
    & !(exists u: Tracker do tracker[t].older[u] & tracker[u].id = tracker[t].id end)
  ==>
  begin
    ClearTracker(t);
  end;
end;


-- Walk the tree

ruleset p: Page do
  rule "walk fetches the node"
    walk[p].active & !NodeKnown() & fetch[NODE].state = FETCH_IDLE
  ==>
  begin
    RequestFetch(NODE);
  end;

  rule "walk fetches the counter block"
    walk[p].active & fetch[p].state = FETCH_IDLE & !NodePristineSlot(p)
  ==>
  begin
    RequestFetch(p);
  end;

  rule "walk verifies and installs"
    walk[p].active & WalkReady(p) & FreeWay() >= 0
  ==>
  var n: MetaLine;
      from_fetch: boolean;
      ok: boolean;
      m: MetaLine;
  begin
    ok := true;
    from_fetch := false;
    if NodeKnown() then
      n := NodeContent();
    elsif fetch[NODE].failed | !fetch[NODE].image.written then
      ok := false;
    elsif fetch[NODE].image.epoch != epoch
          | !NodeEqual(fetch[NODE].image, root.node) then
      ok := false;
    else
      n := fetch[NODE].image;
      from_fetch := true;
    end;

    if ok then
      undefine m;
      if n.slot[p] = PRISTINE then
        m.counter := ZeroCounter();
        if fetch[p].state = FETCH_RETURNED then ClearFetch(p); end;
        InstallWay(p, m);
        ResumeWalk(p);
      elsif fetch[p].state = FETCH_RETURNED then
        if fetch[p].failed | !fetch[p].image.written then
          ok := false;
        elsif fetch[p].image.epoch != epoch
              | !CounterEqual(fetch[p].image.counter, n.slot[p]) then
          ok := false;
        else
          m.counter := fetch[p].image.counter;
          ClearFetch(p);
          InstallWay(p, m);
          ResumeWalk(p);
        end;
      end;
    end;

    if from_fetch then
      -- keep the verified node if a way is left, otherwise drop it clean
      if ok & FreeWay() >= 0 & !NodeOnChip() then
        InstallWay(NODE, n);
      end;
      ClearFetch(NODE);
    elsif fetch[NODE].state = FETCH_RETURNED & !fetch[NODE].chain & NodeOnChip() then
      ClearFetch(NODE);
    end;

    if !ok then
      if fetch[p].state = FETCH_RETURNED then ClearFetch(p); end;
      if fetch[NODE].state = FETCH_RETURNED & !fetch[NODE].chain then ClearFetch(NODE); end;
      FailWalk(p);
    end;
  end;
end;


-- Choose cache victims

ruleset w: Way do
  rule "cache drops a clean line"
    cache[w].valid & !cache[w].pinned & !cache[w].dirty
    & FreeWay() < 0 & (exists p: Page do walk[p].active end)
  ==>
  begin
    ClearWay(w);
  end;

  rule "cache evicts a dirty counter block"
    META_EVICTIONS
    & cache[w].valid & !cache[w].pinned & cache[w].dirty & cache[w].addr != NODE
    & FreeEntryCount() >= reserved + (RULE_CHAIN_RESERVE ? 2 : 1)
  ==>
  var e: Entry;
  begin
    e := FreeEntry();
    eviction[e].state := ENTRY_SEALED;
    eviction[e].addr := cache[w].addr;
    eviction[e].line := cache[w].line;
    undefine eviction[e].child;
    undefine eviction[e].own_fetch;
    eviction[e].parent_wait := false;
    eviction[e].parent_done := false;
    eviction[e].written := false;
    eviction[e].acked := false;
    eviction[e].reserve := RULE_CHAIN_RESERVE;
    if RULE_CHAIN_RESERVE then
      reserved := reserved + 1;
    end;
    UseBlockNonce(cache[w].addr, cache[w].line.counter);
    ClearWay(w);
  end;

  rule "cache evicts a dirty node"
    META_EVICTIONS
    & cache[w].valid & !cache[w].pinned & cache[w].dirty & cache[w].addr = NODE
    & FreeEntryCount() >= reserved + 1
  ==>
  var e: Entry;
  begin
    e := FreeEntry();
    eviction[e].addr := NODE;
    eviction[e].line := cache[w].line;
    undefine eviction[e].child;
    undefine eviction[e].own_fetch;
    eviction[e].parent_wait := false;
    eviction[e].reserve := false;
    ClearWay(w);
    SealNode(e);
  end;
end;


-- Climb write-back chains

ruleset e: Entry do
  rule "chain updates its parent"
    eviction[e].state = ENTRY_SEALED & eviction[e].addr != NODE
    & !eviction[e].parent_done & !eviction[e].parent_wait
    & (CacheWay(NODE) >= 0
       | (VisibleEntry(NODE) >= 0 & !RULE_SEALED_WAIT))
  ==>
  var w: WayOption;
      n: EntryOption;
  begin
    w := CacheWay(NODE);
    if w >= 0 then
      cache[w].line.slot[eviction[e].addr] := eviction[e].line.counter;
      cache[w].dirty := true;
    else
      n := VisibleEntry(NODE);
      eviction[n].line.slot[eviction[e].addr] := eviction[e].line.counter;
    end;
    eviction[e].parent_done := true;
    ReleaseReserve(e);
  end;

  rule "chain claims an entry for its parent"
    eviction[e].state = ENTRY_SEALED & eviction[e].addr != NODE
    & !eviction[e].parent_done & !eviction[e].parent_wait
    & !NodeOnChip() & FetchingEntry(NODE) < 0
    & (eviction[e].reserve | FreeEntryCount() > reserved)
  ==>
  var n: Entry;
  begin
    n := FreeEntry();
    ReleaseReserve(e);
    eviction[n].state := ENTRY_FETCH;
    eviction[n].addr := NODE;
    undefine eviction[n].line;
    eviction[n].child := e;
    eviction[n].reserve := false;
    eviction[n].parent_wait := false;
    eviction[n].parent_done := false;
    undefine eviction[n].written;
    undefine eviction[n].acked;
    eviction[e].parent_wait := true;
    if root.pristine then
      -- a pristine node is created as zeros without a fetch
      eviction[n].own_fetch := false;
      AdoptParent(n, ZeroNode());
    elsif RULE_SHARED_FETCH then
      eviction[n].own_fetch := false;
      if fetch[NODE].state = FETCH_IDLE then
        fetch[NODE].state := FETCH_ISSUED;
      end;
      fetch[NODE].chain := true;
      fetch[NODE].chain_entry := n;
      if fetch[NODE].state = FETCH_RETURNED then
        ChainTakesFetch();
      end;
    else
      eviction[n].own_fetch := true;
    end;
  end;

  rule "memory returns a chain's own parent fetch"
    eviction[e].state = ENTRY_FETCH & eviction[e].own_fetch
  ==>
  begin
    ResolveChain(e, dram_meta[NODE], false);
  end;

  rule "memory fails a chain's own parent fetch"
    eviction[e].state = ENTRY_FETCH & eviction[e].own_fetch & errors_left > 0
  ==>
  begin
    errors_left := errors_left - 1;
    clean := false;
    ResolveChain(e, dram_meta[NODE], true);
  end;

  rule "entry issues its write-back"
    eviction[e].state = ENTRY_SEALED & !eviction[e].written & FreeWriteSlot() >= 0
  ==>
  var s: WriteSlot;
  begin
    s := FreeWriteSlot();
    write_queue[s].valid := true;
    write_queue[s].tag_line := false;
    write_queue[s].addr := eviction[e].addr;
    undefine write_queue[s].page;
    write_queue[s].image := eviction[e].line;
    write_queue[s].image.written := true;
    write_queue[s].image.epoch := epoch;
    undefine write_queue[s].strobe;
    undefine write_queue[s].tag;
    write_queue[s].source := e;
    write_queue[s].ack_expected := true;
    eviction[e].written := true;
  end;

  rule "entry retires"
    eviction[e].state = ENTRY_SEALED & eviction[e].written & eviction[e].parent_done
    & (eviction[e].acked | !RULE_META_HOLD)
  ==>
  begin
    if !eviction[e].acked then
      DiscardWrite(e);
    end;
    ReleaseReserve(e);
    ClearEntry(e);
  end;
end;


-- Serve metadata fetches and writes

ruleset a: MetaAddr do
  rule "memory returns a metadata fetch"
    fetch[a].state = FETCH_ISSUED
  ==>
  begin
    if !fetch[a].walk & !fetch[a].chain then
      error "unexpected metadata fetch return";
    end;
    fetch[a].state := FETCH_RETURNED;
    fetch[a].image := dram_meta[a];
    fetch[a].failed := false;
  end;

  rule "memory fails a metadata fetch"
    fetch[a].state = FETCH_ISSUED & errors_left > 0
  ==>
  begin
    errors_left := errors_left - 1;
    clean := false;
    fetch[a].state := FETCH_RETURNED;
    undefine fetch[a].image;
    fetch[a].failed := true;
  end;

  rule "chain takes a returned parent"
    a = NODE & fetch[a].state = FETCH_RETURNED & fetch[a].chain
  ==>
  begin
    ChainTakesFetch();
  end;

  rule "adversary replays a metadata line"
    replays_left > 0 & old_meta[a].written
    & !(dram_meta[a].written & old_meta[a].epoch = dram_meta[a].epoch
        & (a = NODE -> NodeEqual(old_meta[a], dram_meta[a]))
        & (a != NODE -> CounterEqual(old_meta[a].counter, dram_meta[a].counter)))
  ==>
  begin
    replays_left := replays_left - 1;
    clean := false;
    dram_meta[a] := old_meta[a];
  end;
end;

ruleset s: WriteSlot do
  rule "memory performs a write"
    write_queue[s].valid
  ==>
  var e: Entry;
      p: Page;
  begin
    if write_queue[s].tag_line then
      p := write_queue[s].page;
      for l: Line do
        if write_queue[s].strobe[l] then
          old_tag[p][l] := dram_tag[p][l];
          dram_tag[p][l] := write_queue[s].tag[l];
        end;
      end;
      if write_queue[s].ack_expected then
        if !tag_eviction.valid | !tag_eviction.written | tag_eviction.acked then
          error "unexpected tag write acknowledge";
        end;
        tag_eviction.acked := true;
      end;
    else
      old_meta[write_queue[s].addr] := dram_meta[write_queue[s].addr];
      dram_meta[write_queue[s].addr] := write_queue[s].image;
      if write_queue[s].ack_expected then
        e := write_queue[s].source;
        if eviction[e].state != ENTRY_SEALED | !eviction[e].written | eviction[e].acked then
          error "unexpected write-back acknowledge";
        end;
        eviction[e].acked := true;
      end;
    end;
    ClearWriteSlot(s);
  end;

  rule "memory fails a write"
    write_queue[s].valid & errors_left > 0
  ==>
  var e: Entry;
  begin
    errors_left := errors_left - 1;
    clean := false;
    if write_queue[s].ack_expected then
      if write_queue[s].tag_line then
        tag_eviction.acked := true;
      else
        e := write_queue[s].source;
        eviction[e].acked := true;
      end;
    end;
    ClearWriteSlot(s);
  end;
end;


-- Move data lines

ruleset t: Tracker do
  rule "memory returns read data"
    tracker[t].phase = PHASE_READ & tracker[t].data_state = WAIT_PENDING
  ==>
  begin
    tracker[t].data := dram_data[tracker[t].page][tracker[t].line];
    tracker[t].data_state := WAIT_DONE;
  end;

  rule "memory acknowledges write data"
    tracker[t].phase = PHASE_WRITE & tracker[t].data_state = WAIT_PENDING
  ==>
  var p: Page;
      l: Line;
  begin
    p := tracker[t].page;
    l := tracker[t].line;
    old_data[p][l] := dram_data[p][l];
    dram_data[p][l] := tracker[t].counter;
    Respond(t, false);
  end;
end;

ruleset p: Page; l: Line do
  rule "adversary replays a data line"
    replays_left > 0 & old_data[p][l].written
    & !StampEqual(old_data[p][l], dram_data[p][l])
  ==>
  begin
    replays_left := replays_left - 1;
    clean := false;
    dram_data[p][l] := old_data[p][l];
  end;

  rule "adversary replays a tag"
    replays_left > 0 & old_tag[p][l].written
    & !StampEqual(old_tag[p][l], dram_tag[p][l])
  ==>
  begin
    replays_left := replays_left - 1;
    clean := false;
    dram_tag[p][l] := old_tag[p][l];
  end;
end;


-- Move tag lines

rule "tag cache drops or evicts its line"
  tag_cache.valid & !tag_eviction.valid
  & ((exists l: Line do tag_cache.dirty[l] end)
     | (exists t: Tracker do Live(t) & tracker[t].page != tag_cache.page end)
     | (job.phase != JOB_IDLE & job.page != tag_cache.page))
==>
var dirty: boolean;
begin
  dirty := false;
  for l: Line do
    dirty := dirty | tag_cache.dirty[l];
  end;
  if dirty then
    tag_eviction.valid := true;
    tag_eviction.page := tag_cache.page;
    for l: Line do
      tag_eviction.dirty[l] := tag_cache.dirty[l];
      if tag_cache.dirty[l] then
        tag_eviction.tag[l] := tag_cache.tag[l];
      else
        undefine tag_eviction.tag[l];
      end;
    end;
    tag_eviction.written := false;
    tag_eviction.acked := false;
  end;
  ClearTagCache();
end;

rule "tag eviction issues its write"
  tag_eviction.valid & !tag_eviction.written & FreeWriteSlot() >= 0
  & (!RULE_TAG_FETCH_ORDER | tag_fetch[tag_eviction.page].state = TAG_FETCH_IDLE)
==>
var s: WriteSlot;
begin
  s := FreeWriteSlot();
  write_queue[s].valid := true;
  write_queue[s].tag_line := true;
  undefine write_queue[s].addr;
  write_queue[s].page := tag_eviction.page;
  undefine write_queue[s].image;
  write_queue[s].strobe := tag_eviction.dirty;
  write_queue[s].tag := tag_eviction.tag;
  undefine write_queue[s].source;
  write_queue[s].ack_expected := RULE_TAG_HOLD;
  tag_eviction.written := true;
  if !RULE_TAG_HOLD then
    ClearTagEviction();
  end;
end;

rule "tag eviction retires"
  tag_eviction.valid & tag_eviction.written & tag_eviction.acked
==>
begin
  ClearTagEviction();
end;

ruleset p: Page do
  rule "tag line fetch is issued"
    tag_fetch[p].state = TAG_FETCH_IDLE
    & (exists t: Tracker do
         tracker[t].phase = PHASE_READ & tracker[t].page = p
         & tracker[t].tag_state = WAIT_PENDING
       end
       | (job.phase = JOB_LINES & job.page = p
          & exists l: Line do job.tag_state[l] = WAIT_PENDING end))
    & !(RULE_TAG_HOLD & tag_eviction.valid & tag_eviction.page = p)
  ==>
  begin
    tag_fetch[p].state := TAG_FETCH_ISSUED;
  end;

  rule "memory reads a tag line"
    tag_fetch[p].state = TAG_FETCH_ISSUED
  ==>
  begin
    tag_fetch[p].state := TAG_FETCH_PERFORMED;
    tag_fetch[p].image := dram_tag[p];
  end;

  rule "tag line fill returns"
    tag_fetch[p].state = TAG_FETCH_PERFORMED
  ==>
  var served: boolean;
  begin
    served := false;
    for t: Tracker do
      if tracker[t].phase = PHASE_READ & tracker[t].page = p
         & tracker[t].tag_state = WAIT_PENDING then
        if RULE_TAG_FETCH_ORDER & TagKnown(p, tracker[t].line) then
          tracker[t].tag := TagValue(p, tracker[t].line);
        else
          tracker[t].tag := tag_fetch[p].image[tracker[t].line];
        end;
        tracker[t].tag_state := WAIT_DONE;
        served := true;
      end;
    end;
    if job.phase = JOB_LINES & job.page = p then
      for l: Line do
        if job.tag_state[l] = WAIT_PENDING then
          if RULE_TAG_FETCH_ORDER & TagKnown(p, l) then
            job.tag[l] := TagValue(p, l);
          else
            job.tag[l] := tag_fetch[p].image[l];
          end;
          job.tag_state[l] := WAIT_DONE;
          served := true;
        end;
      end;
    end;
    if !served then
      error "unexpected tag line fill";
    end;
    if tag_cache.valid & tag_cache.page = p then
      for l: Line do
        if !tag_cache.present[l] then
          tag_cache.present[l] := true;
          tag_cache.tag[l] := tag_fetch[p].image[l];
        end;
      end;
    end;
    tag_fetch[p].state := TAG_FETCH_IDLE;
    undefine tag_fetch[p].image;
  end;
end;


-- Run the overflow job

rule "job drains the page"
  job.phase = JOB_DRAIN
  & !(exists t: Tracker do
        t != job.trigger & Live(t) & tracker[t].page = job.page & BlocksDrain(t)
      end)
==>
begin
  job.phase := JOB_KEYS;
end;

rule "job pins its keys and commits"
  job.phase = JOB_KEYS & key_valid
==>
var w: Way;
begin
  w := CacheWay(job.page);
  cache[w].line.counter := BlockOfMajor(BlockMajor(job.old) + 1);
  cache[w].dirty := true;
  job.phase := JOB_LINES;
  for l: Line do
    if l = tracker[job.trigger].line then
      job.step[l] := STEP_DONE;
    elsif BlockMajor(job.old) = 0 & BlockMinor(job.old, l) = 0 then
      job.step[l] := STEP_WRITE;
    else
      job.step[l] := STEP_READ;
    end;
    job.tag_state[l] := WAIT_NONE;
    undefine job.tag[l];
  end;
end;

-- A zeroize or the key-wait limit can end key derivation before the commit.
rule "job is abandoned before the commit"
  job.phase = JOB_KEYS
==>
var w: Way;
begin
  w := CacheWay(job.page);
  cache[w].pinned := false;
  Respond(job.trigger, true);
  ClearJob();
end;

ruleset l: Line do
  rule "job looks up a tag"
    job.phase = JOB_LINES & job.step[l] = STEP_READ & job.tag_state[l] = WAIT_NONE
  ==>
  begin
    if TagKnown(job.page, l) then
      job.tag[l] := TagValue(job.page, l);
      job.tag_state[l] := WAIT_DONE;
    else
      job.tag_state[l] := WAIT_PENDING;
    end;
  end;

  rule "job reads and verifies a line"
    job.phase = JOB_LINES & job.step[l] = STEP_READ & job.tag_state[l] = WAIT_DONE
  ==>
  var s: Stamp;
  begin
    s := MakeStamp(BlockMajor(job.old), BlockMinor(job.old, l));
    if StampEqual(dram_data[job.page][l], s) & StampEqual(job.tag[l], s) then
      CheckRelease(job.page, l, s);
      job.step[l] := STEP_WRITE;
    else
      CheckFlag();
      job.step[l] := STEP_DONE;
    end;
    undefine job.tag[l];
    job.tag_state[l] := WAIT_NONE;
  end;

  rule "job writes a line under the new major"
    job.phase = JOB_LINES & job.step[l] = STEP_WRITE & TagRoom(job.page)
  ==>
  var s: Stamp;
  begin
    s := MakeStamp(BlockMajor(job.old) + 1, 0);
    UseDataNonce(job.page, l, s);
    PlaceTag(job.page, l, s);
    old_data[job.page][l] := dram_data[job.page][l];
    dram_data[job.page][l] := s;
    job.step[l] := STEP_DONE;
  end;
end;

rule "job ends"
  job.phase = JOB_LINES
  & (forall l: Line do job.step[l] = STEP_DONE end)
  & tracker[job.trigger].phase != PHASE_TRIGGER
==>
var w: Way;
begin
  w := CacheWay(job.page);
  cache[w].pinned := false;
  ClearJob();
end;


-- Change keys and initialize the tree

rule "software zeroizes the key ID"
  zeroize_left > 0 & key_valid
==>
begin
  zeroize_left := zeroize_left - 1;
  key_valid := false;
  for t: Tracker do
    if Live(t) & (job.phase = JOB_IDLE | t != job.trigger) then
      if tracker[t].kind = KIND_READ then
        tracker[t].failed := true;
      elsif tracker[t].phase != PHASE_WRITE & tracker[t].phase != PHASE_RESPOND then
        tracker[t].failed := true;
      end;
    end;
  end;
end;

rule "software loads the key ID"
  !key_valid & !init_pending
==>
begin
  key_valid := true;
end;

rule "software starts a tree initialization"
  init_left > 0 & !init_pending
==>
begin
  init_left := init_left - 1;
  init_pending := true;
end;

rule "tree initialization completes"
  init_pending & job.phase = JOB_IDLE
  & !(exists t: Tracker do HoldsCounter(t) | tracker[t].phase = PHASE_WALK
                          | tracker[t].phase = PHASE_TRIGGER end)
  & (forall p: Page do !walk[p].active & tag_fetch[p].state = TAG_FETCH_IDLE end)
  & (forall a: MetaAddr do fetch[a].state = FETCH_IDLE end)
  & (forall e: Entry do eviction[e].state = ENTRY_FREE end)
  & (forall s: WriteSlot do !write_queue[s].valid end)
  & !tag_eviction.valid
==>
begin
  if epoch = EPOCH_MAX then
    error "model bound: epoch";
  end;
  epoch := epoch + 1;
  key_valid := false;
  root.pristine := true;
  undefine root.node;
  for w: Way do ClearWay(w); end;
  ClearTagCache();
  tree_failed := false;
  init_pending := false;
  for p: Page do
    for l: Line do
      last_data[p][l].written := false;
      undefine last_data[p][l].epoch;
      undefine last_data[p][l].major;
      undefine last_data[p][l].minor;
    end;
    last_block[p].written := false;
    undefine last_block[p].major;
    undefine last_block[p].sum;
  end;
  last_version.written := false;
  undefine last_version.version;
  clean := true;
end;


-- Keep a quiescent state alive so that a stuck state means a deadlock.
rule "engine idles"
  forall t: Tracker do tracker[t].phase = PHASE_IDLE end
==>
begin
end;


startstate "after reset and tree initialization"
begin
  for a: MetaAddr do
    undefine dram_meta[a];
    dram_meta[a].written := false;
    old_meta[a] := dram_meta[a];
    ClearFetch(a);
  end;
  for p: Page do
    for l: Line do
      dram_data[p][l].written := false;
      undefine dram_data[p][l].epoch;
      undefine dram_data[p][l].major;
      undefine dram_data[p][l].minor;
      old_data[p][l] := dram_data[p][l];
      dram_tag[p][l] := dram_data[p][l];
      old_tag[p][l] := dram_data[p][l];
      last_data[p][l] := dram_data[p][l];
    end;
    last_block[p].written := false;
    undefine last_block[p].major;
    undefine last_block[p].sum;
    walk[p].active := false;
    tag_fetch[p].state := TAG_FETCH_IDLE;
    undefine tag_fetch[p].image;
  end;
  for s: WriteSlot do ClearWriteSlot(s); end;
  epoch := 0;
  root.pristine := true;
  undefine root.node;
  for w: Way do ClearWay(w); end;
  for e: Entry do ClearEntry(e); end;
  reserved := 0;
  ClearTagCache();
  ClearTagEviction();
  for t: Tracker do
    tracker[t].phase := PHASE_IDLE;
  end;
  for t: Tracker do
    ClearTracker(t);
  end;
  ClearJob();
  tree_failed := false;
  key_valid := true;
  init_pending := false;
  requests_left := REQUEST_BUDGET;
  replays_left := REPLAY_BUDGET;
  errors_left := ERROR_BUDGET;
  zeroize_left := ZEROIZE_BUDGET;
  init_left := INIT_BUDGET;
  last_version.written := false;
  undefine last_version.version;
  clean := true;

  -- page 0 already written to the last minor
  if PRESET_MAX then
    for l: Line do
      dram_data[0][l] := MakeStamp(0, MINOR_MAX);
      dram_tag[0][l] := dram_data[0][l];
      last_data[0][l] := dram_data[0][l];
    end;
    cache[0].valid := true;
    cache[0].addr := 0;
    undefine cache[0].line;
    cache[0].line.counter := BlockWithMinor(BlockWithMinor(0, 0, MINOR_MAX), 1, MINOR_MAX);
    cache[0].dirty := true;
    cache[0].pinned := false;
  end;
end;


invariant "at most one copy of a metadata line on chip"
  forall a: MetaAddr do CopiesOnChip(a) <= 1 end;

invariant "counters never decrease"
  !CHECK_ROLLBACK | forall p: Page do CounterNotBehind(p) end;

invariant "reservations match free entries"
  reserved <= FreeEntryCount();

-- With CHECK_PROGRESS off only stuck states are found, which keeps large runs short.
liveness "every request completes"
  !CHECK_PROGRESS | forall t: Tracker do tracker[t].phase = PHASE_IDLE end;
