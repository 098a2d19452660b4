-- Write-back chain slots and walks

const
  -- sizes
  BLOCKS: 3;
  NODE: BLOCKS;
  WAYS: 2;
  ENTRIES: 3;
  CHAINS: 2;
  TRACKERS: 2;
  VALUE_MAX: 5;
  VERSION_MAX: 7;
  EPOCH_MAX: 1;

  -- budgets of the environment
  REQUEST_BUDGET: 3;
  ERROR_BUDGET: 0;
  INIT_BUDGET: 0;
  PRESET_TREE: true;
  ALLOW_READ: true;
  CHECK_PROGRESS: false;

  -- architecture rules, false gives the faulty variant
  RULE_CHAIN_WAITS: true;
  RULE_ENTRY_ONLY_COPY: true;
  RULE_SEAL_AT_TAG: true;
  RULE_RESERVE_PATH: true;
  RULE_INSTALL_CLEAN_ONLY: true;
  RULE_DISCARD_WAKES: true;
  RULE_INIT_DRAIN: true;

type
  Block: 0..BLOCKS-1;
  Addr: 0..BLOCKS;
  Value: 0..VALUE_MAX;
  Version: 0..VERSION_MAX;
  Epoch: 0..EPOCH_MAX;
  Way: 0..WAYS-1;
  WayOption: -1..WAYS-1;
  Entry: 0..ENTRIES-1;
  EntryOption: -1..ENTRIES-1;
  EntryCount: 0..ENTRIES;
  Chain: 0..CHAINS-1;
  ChainOption: -1..CHAINS-1;
  Tracker: 0..TRACKERS-1;
  HoldCount: 0..CHAINS+BLOCKS;

  -- a counter block uses value, the node uses version and slot, and a slot
  -- of zero marks a pristine child
  MetaLine: record
    written: boolean;
    epoch: Epoch;
    value: Value;
    version: Version;
    slot: array [Block] of Value;
  end;

  CacheLine: record
    valid: boolean;
    addr: Addr;
    line: MetaLine;
    dirty: boolean;
    holds: HoldCount;
    chosen: boolean;
  end;

  EntryState: enum { ENTRY_FREE, ENTRY_FETCH, ENTRY_OPEN, ENTRY_TAGGING, ENTRY_SEALED,
                     ENTRY_STALE };
  WriteState: enum { WRITE_NONE, WRITE_ISSUED, WRITE_DONE };

  EvictionEntry: record
    state: EntryState;
    addr: Addr;
    line: MetaLine;
    tag: MetaLine;
    chain: Chain;
    epoch: Epoch;
    write: WriteState;
    parent_done: boolean;
  end;

  FetchState: enum { FETCH_IDLE, FETCH_ISSUED, FETCH_RETURNED };

  PendingFetch: record
    state: FetchState;
    create: boolean;
    stale: boolean;
    failed: boolean;
    image: MetaLine;
    chain: ChainOption;
  end;

  NodeState: enum { NODE_CACHED, NODE_ENTRY, NODE_FETCH, NODE_LOST };

  Walk: record
    active: boolean;
    node: NodeState;
    entry: Entry;
    verified: boolean;
    value: Value;
  end;

  ChainPhase: enum { CHAIN_IDLE, CHAIN_PROBE, CHAIN_RUN };
  ParentState: enum { PARENT_ROOT, PARENT_CACHED, PARENT_ENTRY, PARENT_LATER };

  ChainSlot: record
    phase: ChainPhase;
    victim: Addr;
    victim_entry: Entry;
    parent: ParentState;
    parent_entry: Entry;
  end;

  Phase: enum { PHASE_IDLE, PHASE_LOOKUP, PHASE_WALK, PHASE_ENTRY, PHASE_LOST };
  Kind: enum { KIND_READ, KIND_WRITE };

  TrackerEntry: record
    phase: Phase;
    kind: Kind;
    block: Block;
    entry: Entry;
  end;

var
  dram: array [Addr] of MetaLine;

  epoch: Epoch;
  root_pristine: boolean;
  root: MetaLine;
  cache: array [Way] of CacheLine;
  eviction: array [Entry] of EvictionEntry;
  fetch: array [Addr] of PendingFetch;
  walk: array [Block] of Walk;
  chain: array [Chain] of ChainSlot;
  tracker: array [Tracker] of TrackerEntry;
  tree_failed: boolean;
  init_pending: boolean;

  requests_left: 0..REQUEST_BUDGET;
  errors_left: 0..ERROR_BUDGET;
  init_left: 0..INIT_BUDGET;

  -- reference state
  last_data: array [Block] of Value;
  last_block_tag: array [Block] of Value;
  last_version: Version;
  clean: boolean;


-- Build lines

function ZeroNode(): MetaLine;
var n: MetaLine;
begin
  undefine n;
  n.version := 0;
  for b: Block do n.slot[b] := 0; end;
  return n;
end;

function ZeroBlock(): MetaLine;
var m: MetaLine;
begin
  undefine m;
  m.value := 0;
  return m;
end;

function NodeEqual(a: MetaLine; b: MetaLine): boolean;
begin
  if a.version != b.version then return false; end;
  for c: Block do
    if a.slot[c] != b.slot[c] then return false; end;
  end;
  return true;
end;

function Stored(m: MetaLine): MetaLine;
var s: MetaLine;
begin
  s := m;
  s.written := true;
  s.epoch := epoch;
  return s;
end;

function Held(m: MetaLine): MetaLine;
var s: MetaLine;
begin
  s := m;
  undefine s.written;
  undefine s.epoch;
  return s;
end;


-- Find lines on chip

function CacheWay(a: Addr): WayOption;
begin
  for w: Way do
    if cache[w].valid & cache[w].addr = a then return w; end;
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

function CleanWay(): WayOption;
begin
  for w: Way do
    if cache[w].valid & !cache[w].dirty & cache[w].holds = 0 & !cache[w].chosen then
      return w;
    end;
  end;
  return -1;
end;

function Live(s: EntryState): boolean;
begin
  return s = ENTRY_FETCH | s = ENTRY_OPEN | s = ENTRY_TAGGING | s = ENTRY_SEALED;
end;

function Loaded(s: EntryState): boolean;
begin
  return s = ENTRY_OPEN | s = ENTRY_TAGGING | s = ENTRY_SEALED;
end;

function EntryOf(a: Addr): EntryOption;
begin
  for e: Entry do
    if Live(eviction[e].state) & eviction[e].addr = a then return e; end;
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

function CopiesOnChip(a: Addr): 0..WAYS+ENTRIES;
var count: 0..WAYS+ENTRIES;
begin
  count := 0;
  for w: Way do
    if cache[w].valid & cache[w].addr = a then count := count + 1; end;
  end;
  for e: Entry do
    if Live(eviction[e].state) & eviction[e].addr = a then count := count + 1; end;
  end;
  return count;
end;

function CounterNotBehind(b: Block): boolean;
var w: WayOption;
    e: EntryOption;
begin
  w := CacheWay(b);
  if w >= 0 then
    if cache[w].line.value < last_data[b] then return false; end;
  end;
  e := EntryOf(b);
  if e >= 0 then
    if eviction[e].line.value < last_data[b] then return false; end;
  end;
  return true;
end;

function Quiet(): boolean;
begin
  return (forall t: Tracker do tracker[t].phase = PHASE_IDLE end)
         & (forall c: Chain do chain[c].phase = CHAIN_IDLE end)
         & (forall b: Block do !walk[b].active end)
         & (forall e: Entry do eviction[e].state = ENTRY_FREE end)
         & (forall a: Addr do fetch[a].state = FETCH_IDLE end)
         & !init_pending;
end;


-- Check against the reference state

procedure CheckRead(b: Block; v: Value);
begin
  if !tree_failed & v != last_data[b] then
    error "stale counter answered";
  end;
end;

procedure UseData(b: Block; v: Value);
begin
  if v <= last_data[b] then
    error "data nonce used twice";
  end;
  last_data[b] := v;
end;

procedure UseBlockTag(b: Block; v: Value);
begin
  if v <= last_block_tag[b] then
    error "counter block tag nonce used twice";
  end;
  last_block_tag[b] := v;
end;

procedure UseNodeTag(v: Version);
begin
  if v <= last_version then
    error "tree node version tagged twice";
  end;
  last_version := v;
end;

procedure CheckFlag();
begin
  if clean then
    error "clean access flagged";
  end;
end;


-- Clear state

procedure ClearWay(w: Way);
begin
  cache[w].valid := false;
  undefine cache[w].addr;
  undefine cache[w].line;
  undefine cache[w].dirty;
  undefine cache[w].holds;
  undefine cache[w].chosen;
end;

procedure ClearEntry(e: Entry);
begin
  eviction[e].state := ENTRY_FREE;
  undefine eviction[e].addr;
  undefine eviction[e].line;
  undefine eviction[e].tag;
  undefine eviction[e].chain;
  undefine eviction[e].epoch;
  undefine eviction[e].write;
  undefine eviction[e].parent_done;
end;

-- An entry with its write in flight stays until memory answers, unseen by probes.
procedure DropEntry(e: Entry);
begin
  if eviction[e].write = WRITE_ISSUED then
    eviction[e].state := ENTRY_STALE;
    undefine eviction[e].tag;
    undefine eviction[e].chain;
    undefine eviction[e].parent_done;
  else
    ClearEntry(e);
  end;
end;

procedure ClearFetch(a: Addr);
begin
  fetch[a].state := FETCH_IDLE;
  undefine fetch[a].create;
  undefine fetch[a].stale;
  undefine fetch[a].failed;
  undefine fetch[a].image;
  fetch[a].chain := -1;
end;

procedure ClearWalk(b: Block);
begin
  walk[b].active := false;
  undefine walk[b].node;
  undefine walk[b].entry;
  undefine walk[b].verified;
  undefine walk[b].value;
end;

procedure ClearChain(c: Chain);
begin
  chain[c].phase := CHAIN_IDLE;
  undefine chain[c].victim;
  undefine chain[c].victim_entry;
  undefine chain[c].parent;
  undefine chain[c].parent_entry;
end;

procedure ClearTracker(t: Tracker);
begin
  tracker[t].phase := PHASE_IDLE;
  undefine tracker[t].kind;
  undefine tracker[t].block;
  undefine tracker[t].entry;
end;

procedure Release(a: Addr);
var w: WayOption;
begin
  w := CacheWay(a);
  cache[w].holds := cache[w].holds - 1;
end;

procedure Install(w: Way; a: Addr; m: MetaLine);
begin
  cache[w].valid := true;
  cache[w].addr := a;
  cache[w].line := Held(m);
  cache[w].dirty := false;
  cache[w].holds := 0;
  cache[w].chosen := false;
end;

-- A pristine line takes a pending-fetch entry as a fetch does.
procedure Fetch(a: Addr; create: boolean);
begin
  if fetch[a].state = FETCH_IDLE then
    fetch[a].state := FETCH_ISSUED;
    fetch[a].create := create;
    fetch[a].stale := false;
    undefine fetch[a].failed;
    undefine fetch[a].image;
    fetch[a].chain := -1;
  end;
end;


-- Walks

procedure ResumeWaiters(b: Block);
begin
  for t: Tracker do
    if tracker[t].phase = PHASE_WALK & tracker[t].block = b then
      tracker[t].phase := PHASE_LOOKUP;
    end;
  end;
end;

procedure FailWalk(b: Block);
begin
  CheckFlag();
  for t: Tracker do
    if tracker[t].phase = PHASE_WALK & tracker[t].block = b then
      ClearTracker(t);
    end;
  end;
  if walk[b].node = NODE_CACHED then Release(NODE); end;
  if fetch[b].state = FETCH_RETURNED then ClearFetch(b); end;
  ClearWalk(b);
end;

procedure StartWalk(b: Block);
var w: WayOption;
    e: EntryOption;
    known: boolean;
    parent: MetaLine;
begin
  walk[b].active := true;
  walk[b].verified := false;
  undefine walk[b].value;
  undefine walk[b].entry;
  known := false;
  w := CacheWay(NODE);
  e := EntryOf(NODE);
  if w >= 0 then
    walk[b].node := NODE_CACHED;
    cache[w].holds := cache[w].holds + 1;
    known := true;
    parent := cache[w].line;
  elsif e >= 0 & RULE_ENTRY_ONLY_COPY then
    walk[b].node := NODE_ENTRY;
    walk[b].entry := e;
    if Loaded(eviction[e].state) then
      known := true;
      parent := eviction[e].line;
    end;
  else
    walk[b].node := NODE_FETCH;
    Fetch(NODE, root_pristine);
  end;
  if known then
    Fetch(b, parent.slot[b] = 0);
  else
    Fetch(b, root_pristine);
  end;
end;

function WalkParent(b: Block): MetaLine;
var w: WayOption;
begin
  if walk[b].node = NODE_CACHED then
    w := CacheWay(NODE);
    return cache[w].line;
  end;
  return eviction[walk[b].entry].line;
end;

function WalkParentKnown(b: Block): boolean;
begin
  if walk[b].node = NODE_CACHED then return true; end;
  if walk[b].node = NODE_ENTRY then return Loaded(eviction[walk[b].entry].state); end;
  return false;
end;

-- The entry a walk waited on has retired with or without an install.
procedure WakeWalks(e: Entry; installed: boolean);
var w: WayOption;
begin
  for b: Block do
    if walk[b].active then
      if walk[b].node = NODE_ENTRY & walk[b].entry = e then
        undefine walk[b].entry;
        if installed then
          walk[b].node := NODE_CACHED;
          w := CacheWay(NODE);
          cache[w].holds := cache[w].holds + 1;
        else
          walk[b].node := NODE_FETCH;
          Fetch(NODE, root_pristine);
        end;
      end;
    end;
  end;
end;

procedure WakeTrackers(e: Entry);
begin
  for t: Tracker do
    if tracker[t].phase = PHASE_ENTRY & tracker[t].entry = e then
      tracker[t].phase := PHASE_LOOKUP;
      undefine tracker[t].entry;
    end;
  end;
end;

function HasWaiters(e: Entry): boolean;
begin
  return (exists t: Tracker do tracker[t].phase = PHASE_ENTRY & tracker[t].entry = e end)
         | (exists b: Block do
              walk[b].active & walk[b].node = NODE_ENTRY & walk[b].entry = e
            end);
end;


-- Chains

function Owns(c: Chain; e: Entry): boolean;
begin
  return Live(eviction[e].state) & eviction[e].chain = c;
end;

-- Entries are reused as soon as they retire, so ownership is checked by chain.
procedure EndChainIfDone(c: Chain);
begin
  if !Owns(c, chain[c].victim_entry)
     & (chain[c].parent != PARENT_ENTRY | !Owns(c, chain[c].parent_entry)) then
    if chain[c].parent = PARENT_CACHED then Release(NODE); end;
    ClearChain(c);
  end;
end;

-- End a chain whose parent failed, wake every waiter and fail the tree.
procedure DiscardChain(c: Chain);
var e: Entry;
    n: Entry;
begin
  CheckFlag();
  e := chain[c].victim_entry;
  n := chain[c].parent_entry;
  for t: Tracker do
    if tracker[t].phase = PHASE_ENTRY & (tracker[t].entry = e | tracker[t].entry = n) then
      if RULE_DISCARD_WAKES then
        tracker[t].phase := PHASE_LOOKUP;
      else
        tracker[t].phase := PHASE_LOST;
      end;
      undefine tracker[t].entry;
    end;
  end;
  for b: Block do
    if walk[b].active then
      if walk[b].node = NODE_ENTRY & (walk[b].entry = n | walk[b].entry = e) then
        if RULE_DISCARD_WAKES then
          FailWalk(b);
        else
          walk[b].node := NODE_LOST;
          undefine walk[b].entry;
        end;
      end;
    end;
  end;
  DropEntry(e);
  DropEntry(n);
  ClearChain(c);
  tree_failed := true;
end;

procedure TakeParent(c: Chain);
var n: Entry;
    ok: boolean;
    image: MetaLine;
begin
  n := chain[c].parent_entry;
  ok := true;
  if fetch[NODE].failed then
    ok := false;
  elsif fetch[NODE].create then
    image := ZeroNode();
  elsif !fetch[NODE].image.written | root_pristine then
    ok := false;
  elsif fetch[NODE].image.epoch != epoch | !NodeEqual(fetch[NODE].image, root) then
    ok := false;
  else
    image := fetch[NODE].image;
  end;
  ClearFetch(NODE);
  if ok then
    eviction[n].state := ENTRY_OPEN;
    eviction[n].line := Held(image);
    for b: Block do
      if walk[b].active then
        if walk[b].node = NODE_FETCH then
          walk[b].node := NODE_ENTRY;
          walk[b].entry := n;
        end;
      end;
    end;
  else
    for b: Block do
      if walk[b].active then
        if walk[b].node = NODE_FETCH then
          walk[b].node := NODE_ENTRY;
          walk[b].entry := n;
        end;
      end;
    end;
    DiscardChain(c);
  end;
end;

procedure ClaimParent(c: Chain);
var n: Entry;
begin
  n := FreeEntry();
  chain[c].parent := PARENT_ENTRY;
  chain[c].parent_entry := n;
  eviction[n].state := ENTRY_FETCH;
  eviction[n].addr := NODE;
  undefine eviction[n].line;
  undefine eviction[n].tag;
  eviction[n].chain := c;
  eviction[n].epoch := epoch;
  eviction[n].write := WRITE_NONE;
  eviction[n].parent_done := false;
  if fetch[NODE].state = FETCH_IDLE then
    Fetch(NODE, root_pristine);
  end;
  fetch[NODE].chain := c;
end;


-- Issue requests

ruleset kind: Kind; b: Block; t: Tracker do
  rule "llc issues a request"
    requests_left > 0 & tracker[t].phase = PHASE_IDLE
    & (ALLOW_READ | kind = KIND_WRITE)
    & (forall u: Tracker do u < t -> tracker[u].phase != PHASE_IDLE end)
    & !(exists u: Tracker do
          tracker[u].phase != PHASE_IDLE & tracker[u].block = b
          & (kind = KIND_WRITE | tracker[u].kind = KIND_WRITE)
        end)
  ==>
  begin
    requests_left := requests_left - 1;
    tracker[t].phase := PHASE_LOOKUP;
    tracker[t].kind := kind;
    tracker[t].block := b;
    undefine tracker[t].entry;
  end;
end;

ruleset t: Tracker do
  rule "tracker looks up its counter"
    tracker[t].phase = PHASE_LOOKUP
  ==>
  var b: Block;
      w: WayOption;
      e: EntryOption;
      v: Value;
  begin
    b := tracker[t].block;
    w := CacheWay(b);
    e := EntryOf(b);
    if init_pending | tree_failed then
      ClearTracker(t);
    elsif w >= 0 then
      v := cache[w].line.value;
      if tracker[t].kind = KIND_READ then
        CheckRead(b, v);
      else
        if v = VALUE_MAX then error "model bound: counter"; end;
        cache[w].line.value := v + 1;
        cache[w].dirty := true;
        UseData(b, v + 1);
      end;
      ClearTracker(t);
    elsif e >= 0 then
      -- a lookup is answered from the entry, and only an open entry takes an increment
      v := eviction[e].line.value;
      if tracker[t].kind = KIND_READ then
        CheckRead(b, v);
        ClearTracker(t);
      elsif eviction[e].state = ENTRY_OPEN | eviction[e].state = ENTRY_TAGGING then
        if v = VALUE_MAX then error "model bound: counter"; end;
        eviction[e].line.value := v + 1;
        UseData(b, v + 1);
        ClearTracker(t);
      else
        tracker[t].phase := PHASE_ENTRY;
        tracker[t].entry := e;
      end;
    else
      if !walk[b].active then StartWalk(b); end;
      tracker[t].phase := PHASE_WALK;
    end;
  end;
end;


-- Walk the tree

rule "walk installs the node"
  fetch[NODE].state = FETCH_RETURNED & fetch[NODE].chain < 0 & !fetch[NODE].stale
  & (exists b: Block do walk[b].active & walk[b].node = NODE_FETCH end)
  & FreeWay() >= 0
==>
var ok: boolean;
    image: MetaLine;
    w: WayOption;
begin
  ok := true;
  if fetch[NODE].failed then
    ok := false;
  elsif fetch[NODE].create then
    image := ZeroNode();
  elsif !fetch[NODE].image.written | root_pristine then
    ok := false;
  elsif fetch[NODE].image.epoch != epoch | !NodeEqual(fetch[NODE].image, root) then
    ok := false;
  else
    image := fetch[NODE].image;
  end;
  ClearFetch(NODE);
  if ok then
    w := FreeWay();
    Install(w, NODE, image);
    for b: Block do
      if walk[b].active then
        if walk[b].node = NODE_FETCH then
          walk[b].node := NODE_CACHED;
          cache[w].holds := cache[w].holds + 1;
        end;
      end;
    end;
  else
    for b: Block do
      if walk[b].active then
        if walk[b].node = NODE_FETCH then FailWalk(b); end;
      end;
    end;
  end;
end;

ruleset b: Block do
  rule "walk verifies its counter block"
    walk[b].active & !walk[b].verified & fetch[b].state = FETCH_RETURNED
    & WalkParentKnown(b)
  ==>
  var parent: MetaLine;
      ok: boolean;
  begin
    parent := WalkParent(b);
    ok := true;
    if parent.slot[b] = 0 then
      walk[b].value := 0;
    elsif fetch[b].failed | fetch[b].create then
      ok := false;
    elsif !fetch[b].image.written then
      ok := false;
    elsif fetch[b].image.epoch != epoch | fetch[b].image.value != parent.slot[b] then
      ok := false;
    else
      walk[b].value := fetch[b].image.value;
    end;
    ClearFetch(b);
    if ok then
      walk[b].verified := true;
    else
      FailWalk(b);
    end;
  end;

  -- Levels are installed top-down, so the block waits until its node is cached.
  rule "walk installs its counter block"
    walk[b].active & walk[b].verified & walk[b].node = NODE_CACHED & FreeWay() >= 0
  ==>
  var m: MetaLine;
  begin
    m := ZeroBlock();
    m.value := walk[b].value;
    Install(FreeWay(), b, m);
    Release(NODE);
    ResumeWaiters(b);
    ClearWalk(b);
  end;
end;

ruleset a: Addr do
  rule "memory returns a metadata fetch"
    fetch[a].state = FETCH_ISSUED
  ==>
  begin
    if fetch[a].stale then
      ClearFetch(a);
    else
      fetch[a].state := FETCH_RETURNED;
      fetch[a].failed := false;
      if fetch[a].create then
        undefine fetch[a].image;
      else
        fetch[a].image := dram[a];
      end;
    end;
  end;

  rule "pending fetch without a waiter is dropped"
    fetch[a].state = FETCH_RETURNED & fetch[a].chain < 0
    & ((a != NODE & !walk[a].active)
       | (a = NODE & !(exists b: Block do walk[b].active & walk[b].node = NODE_FETCH end)))
  ==>
  begin
    ClearFetch(a);
  end;

  rule "memory fails a metadata fetch"
    fetch[a].state = FETCH_ISSUED & !fetch[a].create & !fetch[a].stale & errors_left > 0
  ==>
  begin
    errors_left := errors_left - 1;
    clean := false;
    fetch[a].state := FETCH_RETURNED;
    fetch[a].failed := true;
    undefine fetch[a].image;
  end;
end;


-- Choose victims

ruleset w: Way do
  rule "cache drops a clean line"
    cache[w].valid & !cache[w].dirty & cache[w].holds = 0 & !cache[w].chosen
    & FreeWay() < 0 & (exists b: Block do walk[b].active end)
  ==>
  begin
    ClearWay(w);
  end;

  rule "chain slot takes a dirty victim"
    cache[w].valid & cache[w].dirty & !cache[w].chosen & !init_pending
    & (exists c: Chain do chain[c].phase = CHAIN_IDLE end)
  ==>
  var c: ChainOption;
  begin
    c := -1;
    for d: Chain do
      if c < 0 & chain[d].phase = CHAIN_IDLE then c := d; end;
    end;
    chain[c].phase := CHAIN_PROBE;
    chain[c].victim := cache[w].addr;
    undefine chain[c].victim_entry;
    undefine chain[c].parent;
    undefine chain[c].parent_entry;
    cache[w].chosen := true;
  end;
end;


-- Climb chains

ruleset c: Chain do
  -- Probe up to the first cached ancestor or the root, reserve the path, then take the victim.
  rule "chain probes, reserves and takes its victim"
    chain[c].phase = CHAIN_PROBE & cache[CacheWay(chain[c].victim)].holds = 0
    & (chain[c].victim = NODE
       | CacheWay(NODE) >= 0
       | ((EntryOf(NODE) < 0 | !RULE_CHAIN_WAITS) & fetch[NODE].chain < 0))
    & FreeEntryCount() >= ((chain[c].victim != NODE & CacheWay(NODE) < 0 & RULE_RESERVE_PATH) ? 2 : 1)
  ==>
  var w: Way;
      e: Entry;
  begin
    w := CacheWay(chain[c].victim);
    e := FreeEntry();
    eviction[e].state := ENTRY_OPEN;
    eviction[e].addr := chain[c].victim;
    eviction[e].line := cache[w].line;
    undefine eviction[e].tag;
    eviction[e].chain := c;
    eviction[e].epoch := epoch;
    eviction[e].write := WRITE_NONE;
    eviction[e].parent_done := false;
    chain[c].victim_entry := e;
    chain[c].phase := CHAIN_RUN;
    ClearWay(w);
    if chain[c].victim = NODE then
      chain[c].parent := PARENT_ROOT;
    elsif CacheWay(NODE) >= 0 then
      chain[c].parent := PARENT_CACHED;
      cache[CacheWay(NODE)].holds := cache[CacheWay(NODE)].holds + 1;
    elsif RULE_RESERVE_PATH then
      ClaimParent(c);
    else
      chain[c].parent := PARENT_LATER;
    end;
  end;

  rule "chain claims its parent entry late"
    chain[c].phase = CHAIN_RUN & chain[c].parent = PARENT_LATER & FreeEntry() >= 0
    & (EntryOf(NODE) < 0 | !RULE_CHAIN_WAITS) & fetch[NODE].chain < 0
  ==>
  begin
    if CacheWay(NODE) >= 0 then
      chain[c].parent := PARENT_CACHED;
      cache[CacheWay(NODE)].holds := cache[CacheWay(NODE)].holds + 1;
    else
      ClaimParent(c);
    end;
  end;

  rule "chain takes its returned parent"
    chain[c].phase = CHAIN_RUN & chain[c].parent = PARENT_ENTRY
    & eviction[chain[c].parent_entry].state = ENTRY_FETCH
    & fetch[NODE].state = FETCH_RETURNED & fetch[NODE].chain = c
  ==>
  begin
    TakeParent(c);
  end;
end;

ruleset e: Entry do
  -- The tag op reads the content, and the entry is sealed in that step.
  rule "entry starts its tag op"
    eviction[e].state = ENTRY_OPEN
    & (eviction[e].addr != NODE
       | !(exists d: Entry do
             Live(eviction[d].state) & eviction[d].addr != NODE
             & eviction[d].chain = eviction[e].chain & !eviction[d].parent_done
           end))
  ==>
  begin
    if eviction[e].addr = NODE then
      if eviction[e].line.version = VERSION_MAX then error "model bound: version"; end;
      eviction[e].line.version := eviction[e].line.version + 1;
      UseNodeTag(eviction[e].line.version);
    else
      UseBlockTag(eviction[e].addr, eviction[e].line.value);
    end;
    eviction[e].tag := eviction[e].line;
    if RULE_SEAL_AT_TAG then
      eviction[e].state := ENTRY_SEALED;
    else
      eviction[e].state := ENTRY_TAGGING;
    end;
  end;

  rule "entry tag returns"
    eviction[e].state = ENTRY_TAGGING
  ==>
  begin
    eviction[e].state := ENTRY_SEALED;
  end;

  rule "entry updates its parent slot"
    eviction[e].state = ENTRY_SEALED & !eviction[e].parent_done
    & (eviction[e].addr = NODE
       | chain[eviction[e].chain].parent = PARENT_CACHED
       | (chain[eviction[e].chain].parent = PARENT_ENTRY
          & eviction[chain[eviction[e].chain].parent_entry].state = ENTRY_OPEN))
  ==>
  var c: Chain;
      w: WayOption;
      n: Entry;
  begin
    c := eviction[e].chain;
    if eviction[e].addr = NODE then
      root_pristine := false;
      root := Held(eviction[e].tag);
    elsif chain[c].parent = PARENT_CACHED then
      w := CacheWay(NODE);
      cache[w].line.slot[eviction[e].addr] := eviction[e].tag.value;
      cache[w].dirty := true;
    else
      n := chain[c].parent_entry;
      eviction[n].line.slot[eviction[e].addr] := eviction[e].tag.value;
    end;
    eviction[e].parent_done := true;
  end;

  rule "entry issues its write-back"
    eviction[e].state = ENTRY_SEALED & eviction[e].write = WRITE_NONE
  ==>
  begin
    eviction[e].write := WRITE_ISSUED;
  end;

  rule "memory performs a write-back"
    (eviction[e].state = ENTRY_SEALED | eviction[e].state = ENTRY_STALE)
    & eviction[e].write = WRITE_ISSUED
  ==>
  begin
    dram[eviction[e].addr] := Stored(eviction[e].line);
    dram[eviction[e].addr].epoch := eviction[e].epoch;
    if eviction[e].state = ENTRY_STALE then
      ClearEntry(e);
    else
      eviction[e].write := WRITE_DONE;
    end;
  end;

  rule "memory fails a write-back"
    eviction[e].state = ENTRY_SEALED & eviction[e].write = WRITE_ISSUED & errors_left > 0
  ==>
  begin
    errors_left := errors_left - 1;
    clean := false;
    tree_failed := true;
    eviction[e].write := WRITE_DONE;
  end;

  -- Retire and install are one step, and the install takes only a free or clean way.
  rule "entry retires"
    eviction[e].state = ENTRY_SEALED & eviction[e].write = WRITE_DONE & eviction[e].parent_done
    & (RULE_INSTALL_CLEAN_ONLY | !HasWaiters(e) | FreeWay() >= 0 | CleanWay() >= 0)
  ==>
  var w: WayOption;
      a: Addr;
      m: MetaLine;
      c: Chain;
      installed: boolean;
  begin
    a := eviction[e].addr;
    m := eviction[e].line;
    c := eviction[e].chain;
    installed := false;
    if HasWaiters(e) then
      w := FreeWay();
      if w < 0 then
        w := CleanWay();
        if w >= 0 then ClearWay(w); end;
      end;
      if w >= 0 then
        ClearEntry(e);
        Install(w, a, m);
        installed := true;
      end;
    end;
    if !installed then ClearEntry(e); end;
    WakeTrackers(e);
    WakeWalks(e, installed);
    EndChainIfDone(c);
  end;
end;


-- Initialize the tree

rule "software initializes the tree"
  init_left > 0 & !init_pending
==>
begin
  if epoch = EPOCH_MAX then error "model bound: epoch"; end;
  init_left := init_left - 1;
  init_pending := true;
  epoch := epoch + 1;
  for t: Tracker do
    if tracker[t].phase = PHASE_WALK | tracker[t].phase = PHASE_ENTRY then
      ClearTracker(t);
    end;
  end;
  for b: Block do ClearWalk(b); end;
  for c: Chain do ClearChain(c); end;
  for e: Entry do
    if Live(eviction[e].state) then DropEntry(e); end;
  end;
  for a: Addr do
    if fetch[a].state = FETCH_ISSUED & !fetch[a].create then
      fetch[a].stale := true;
      fetch[a].chain := -1;
    elsif fetch[a].state != FETCH_IDLE then
      ClearFetch(a);
    end;
  end;
  for w: Way do ClearWay(w); end;
  root_pristine := true;
  undefine root;
  tree_failed := false;
  for b: Block do
    last_data[b] := 0;
    last_block_tag[b] := 0;
  end;
  last_version := 0;
  clean := true;
end;

rule "tree initialization completes"
  init_pending
  & (forall a: Addr do fetch[a].state = FETCH_IDLE end)
  & (!RULE_INIT_DRAIN | forall e: Entry do eviction[e].state = ENTRY_FREE end)
==>
begin
  init_pending := false;
end;


-- Keep a quiescent state alive so that a stuck state means a deadlock.
rule "engine idles"
  Quiet()
==>
begin
end;


startstate "tree with two dirty blocks under an uncached node"
var node: MetaLine;
begin
  epoch := 0;
  tree_failed := false;
  init_pending := false;
  for w: Way do ClearWay(w); end;
  for e: Entry do ClearEntry(e); end;
  for a: Addr do ClearFetch(a); end;
  for b: Block do ClearWalk(b); end;
  for c: Chain do ClearChain(c); end;
  for t: Tracker do ClearTracker(t); end;
  requests_left := REQUEST_BUDGET;
  errors_left := ERROR_BUDGET;
  init_left := INIT_BUDGET;
  clean := true;

  if PRESET_TREE then
    -- every block written once and written back, node at version 1 under the root
    node := ZeroNode();
    node.version := 1;
    for b: Block do
      node.slot[b] := 1;
      undefine dram[b];
      dram[b].value := 1;
      dram[b] := Stored(dram[b]);
      last_data[b] := 1;
      last_block_tag[b] := 1;
    end;
    dram[NODE] := Stored(node);
    root_pristine := false;
    root := Held(node);
    last_version := 1;

    -- blocks 0 and 1 written again and still in the cache
    for w: Way do
      cache[w].valid := true;
      cache[w].addr := w;
      cache[w].line := ZeroBlock();
      cache[w].line.value := 2;
      cache[w].dirty := true;
      cache[w].holds := 0;
      cache[w].chosen := false;
      last_data[w] := 2;
    end;
  else
    for a: Addr do
      undefine dram[a];
      dram[a].written := false;
    end;
    root_pristine := true;
    undefine root;
    for b: Block do
      last_data[b] := 0;
      last_block_tag[b] := 0;
    end;
    last_version := 0;
  end;
end;


invariant "at most one copy of a metadata line on chip"
  forall a: Addr do CopiesOnChip(a) <= 1 end;

invariant "counters never decrease"
  tree_failed | forall b: Block do CounterNotBehind(b) end;

liveness "every request completes"
  !CHECK_PROGRESS | forall t: Tracker do tracker[t].phase = PHASE_IDLE end;
