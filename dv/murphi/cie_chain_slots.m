-- Write-back chain slots and walks

const
  -- sizes
  BLOCKS: 3;
  L1_NODES: 1;
  LEVELS: 1;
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
  RULE_ZERO_SLOT_CREATES: true;
  RULE_DISCARD_FETCHES: true;
  RULE_STALE_FETCH_WAIT: true;
  RULE_RELEASE_WAKES: true;

  -- blocks come first, then the L1 nodes, and the top node is the last address
  TOP: BLOCKS + L1_NODES + LEVELS - 2;

type
  Block: 0..BLOCKS-1;
  Addr: 0..TOP;
  AddrOption: -1..TOP;
  Level: 1..LEVELS;
  Depth: 0..LEVELS;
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
  HoldCount: 0..CHAINS+BLOCKS*LEVELS;

  -- a counter block uses value, a node uses version and slot, and a slot of zero marks a
  -- pristine child
  MetaLine: record
    written: boolean;
    epoch: Epoch;
    value: Value;
    version: Version;
    slot: array [Addr] of Version;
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

  -- a walk's levels above the first cached line or entry of its path are not needed
  NodeState: enum { NODE_ABOVE, NODE_CACHED, NODE_ENTRY, NODE_FETCH, NODE_LOST };

  Walk: record
    active: boolean;
    node: array [Level] of NodeState;
    entry: array [Level] of EntryOption;
    verified: boolean;
    value: Value;
    blocked: boolean;
  end;

  ChainPhase: enum { CHAIN_IDLE, CHAIN_PROBE, CHAIN_RUN };

  ChainSlot: record
    phase: ChainPhase;
    victim: Addr;
    victim_entry: Entry;
    later: boolean;
    anchor: AddrOption;
    level_entry: array [Level] of EntryOption;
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
  last_version: array [Addr] of Version;
  tagged: array [Addr] of MetaLine;
  clean: boolean;


-- Tree shape

function LevelOf(a: Addr): Depth;
begin
  if a < BLOCKS then return 0; end;
  if a = TOP then return LEVELS; end;
  return 1;
end;

-- The top node has no parent in DRAM, and its own address is returned for it.
function Parent(a: Addr): Addr;
begin
  if a < BLOCKS then return BLOCKS + (a * L1_NODES) / BLOCKS; end;
  return TOP;
end;

function Ancestor(a: Addr; k: Depth): Addr;
var x: Addr;
begin
  x := a;
  while LevelOf(x) < k do x := Parent(x); end;
  return x;
end;

function TagOf(a: Addr; m: MetaLine): Version;
begin
  if a < BLOCKS then return m.value; end;
  return m.version;
end;


-- Build lines

function ZeroNode(): MetaLine;
var n: MetaLine;
begin
  undefine n;
  n.version := 0;
  for a: Addr do n.slot[a] := 0; end;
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
  for c: Addr do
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

function SetHeld(): boolean;
begin
  return forall w: Way do cache[w].valid & cache[w].holds > 0 end;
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

procedure UseNodeTag(a: Addr; v: Version);
begin
  if v <= last_version[a] then
    error "tree node version tagged twice";
  end;
  last_version[a] := v;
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
  for k: Level do
    undefine walk[b].node[k];
    undefine walk[b].entry[k];
  end;
  undefine walk[b].verified;
  undefine walk[b].value;
  undefine walk[b].blocked;
end;

procedure ClearChain(c: Chain);
begin
  chain[c].phase := CHAIN_IDLE;
  undefine chain[c].victim;
  undefine chain[c].victim_entry;
  undefine chain[c].later;
  undefine chain[c].anchor;
  for k: Level do undefine chain[c].level_entry[k]; end;
end;

procedure ClearTracker(t: Tracker);
begin
  tracker[t].phase := PHASE_IDLE;
  undefine tracker[t].kind;
  undefine tracker[t].block;
  undefine tracker[t].entry;
end;

procedure Hold(a: Addr);
var w: WayOption;
begin
  w := CacheWay(a);
  cache[w].holds := cache[w].holds + 1;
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

-- Judge a fetched or created node against the slot of its verified parent. A level that was
-- fetched before its parent was known is created as zeros when that slot turns out zero.
procedure JudgeNode(a: Addr; zero: boolean; slot: Version; var ok: boolean; var image: MetaLine);
begin
  ok := true;
  undefine image;
  if zero & (RULE_ZERO_SLOT_CREATES | fetch[a].create) then
    image := ZeroNode();
  elsif fetch[a].failed | fetch[a].create | zero then
    ok := false;
  elsif !fetch[a].image.written | fetch[a].image.epoch != epoch then
    ok := false;
  elsif a = TOP then
    if NodeEqual(fetch[a].image, root) then
      image := fetch[a].image;
    else
      ok := false;
    end;
  elsif fetch[a].image.version = slot & NodeEqual(fetch[a].image, tagged[a]) then
    image := fetch[a].image;
  else
    ok := false;
  end;
end;


-- Walks

function LevelKnown(b: Block; k: Level): boolean;
begin
  if walk[b].node[k] = NODE_CACHED then return true; end;
  if walk[b].node[k] = NODE_ENTRY then return Loaded(eviction[walk[b].entry[k]].state); end;
  return false;
end;

function LevelLine(b: Block; k: Level): MetaLine;
begin
  if walk[b].node[k] = NODE_CACHED then return cache[CacheWay(Ancestor(b, k))].line; end;
  return eviction[walk[b].entry[k]].line;
end;

function NodeFillReady(a: Addr): boolean;
begin
  return fetch[a].state = FETCH_RETURNED & fetch[a].chain < 0 & !fetch[a].stale
         & (a = TOP | CacheWay(Parent(a)) >= 0);
end;

-- A walk's fill waits only for a way, with its node fetched or its counter block verified.
function FillReady(b: Block): boolean;
begin
  if walk[b].verified & walk[b].node[1] = NODE_CACHED then return true; end;
  return exists k: Level do
           walk[b].node[k] = NODE_FETCH & NodeFillReady(Ancestor(b, k))
         end;
end;

-- The lowest known level above decides. A zero slot there makes every level below it pristine,
-- and with no known level the tree is pristine only if the root is and the top node is not
-- held on chip, because a dirty top node is ahead of the root.
function FetchCreate(b: Block; k: Depth): boolean;
var parent: MetaLine;
    top: EntryOption;
begin
  for j: Level do
    if j > k & LevelKnown(b, j) then
      parent := LevelLine(b, j);
      return parent.slot[Ancestor(b, j - 1)] = 0;
    end;
  end;
  if CacheWay(TOP) >= 0 then return false; end;
  top := EntryOf(TOP);
  if top >= 0 then
    if Loaded(eviction[top].state) then return false; end;
  end;
  return root_pristine;
end;

-- Drop the levels above k once level k is on chip for the walk.
procedure SettleAt(b: Block; k: Depth);
begin
  for j: Level do
    if j > k then
      if walk[b].node[j] = NODE_CACHED then Release(Ancestor(b, j)); end;
      walk[b].node[j] := NODE_ABOVE;
      undefine walk[b].entry[j];
    end;
  end;
end;

-- Probe from level k up to the first level the walk holds, a cached line or an entry, and
-- fetch every missing level at once.
procedure ProbeWalk(b: Block; k: Level);
var j: 0..LEVELS+1;
    a: Addr;
    e: EntryOption;
    stop: boolean;
begin
  j := k;
  stop := false;
  while j <= LEVELS & !stop do
    a := Ancestor(b, j);
    e := EntryOf(a);
    if walk[b].node[j] = NODE_CACHED then
      stop := true;
    elsif CacheWay(a) >= 0 then
      walk[b].node[j] := NODE_CACHED;
      undefine walk[b].entry[j];
      Hold(a);
      stop := true;
    elsif e >= 0 & RULE_ENTRY_ONLY_COPY then
      walk[b].node[j] := NODE_ENTRY;
      walk[b].entry[j] := e;
      stop := true;
    else
      walk[b].node[j] := NODE_FETCH;
      undefine walk[b].entry[j];
    end;
    j := j + 1;
  end;
  for l: Level do
    if l >= k & walk[b].node[l] = NODE_FETCH then
      Fetch(Ancestor(b, l), FetchCreate(b, l));
    end;
  end;
end;

procedure StartWalk(b: Block);
begin
  walk[b].active := true;
  walk[b].verified := false;
  undefine walk[b].value;
  walk[b].blocked := false;
  for k: Level do
    walk[b].node[k] := NODE_ABOVE;
    undefine walk[b].entry[k];
  end;
  ProbeWalk(b, 1);
  Fetch(b, FetchCreate(b, 0));
end;

procedure ReleaseWalk(b: Block);
begin
  for k: Level do
    if walk[b].node[k] = NODE_CACHED then Release(Ancestor(b, k)); end;
  end;
end;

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
  ReleaseWalk(b);
  if fetch[b].state = FETCH_RETURNED then ClearFetch(b); end;
  ClearWalk(b);
end;

-- The entry a walk waited on has retired with or without an install.
procedure WakeWalks(e: Entry; installed: boolean);
begin
  for b: Block do
    if walk[b].active then
      for k: Level do
        if walk[b].active then
          if walk[b].node[k] = NODE_ENTRY & walk[b].entry[k] = e then
            undefine walk[b].entry[k];
            if installed then
              walk[b].node[k] := NODE_CACHED;
              Hold(Ancestor(b, k));
              SettleAt(b, k);
            else
              walk[b].node[k] := NODE_FETCH;
              ProbeWalk(b, k);
            end;
          end;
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

function WalkWaitsOn(b: Block; e: Entry): boolean;
begin
  return walk[b].active
         & (exists k: Level do walk[b].node[k] = NODE_ENTRY & walk[b].entry[k] = e end);
end;

function HasWaiters(e: Entry): boolean;
begin
  return (exists t: Tracker do tracker[t].phase = PHASE_ENTRY & tracker[t].entry = e end)
         | (exists b: Block do WalkWaitsOn(b, e) end);
end;


-- Chains

function Owns(c: Chain; e: Entry): boolean;
begin
  return Live(eviction[e].state) & eviction[e].chain = c;
end;

-- Missing levels above a victim up to its first cached ancestor, or -1 if the path meets
-- another chain's entry or claimed fetch, or a fetch whose waiters were ended
function PathMissing(v: Addr): -1..LEVELS;
var a: Addr;
    count: 0..LEVELS;
    done: boolean;
begin
  count := 0;
  if v = TOP then return 0; end;
  a := Parent(v);
  done := false;
  while !done do
    if CacheWay(a) >= 0 then
      done := true;
    elsif (RULE_CHAIN_WAITS & EntryOf(a) >= 0) | fetch[a].chain >= 0 then
      return -1;
    elsif RULE_STALE_FETCH_WAIT & fetch[a].state = FETCH_ISSUED & fetch[a].stale then
      return -1;
    else
      count := count + 1;
      if a = TOP then done := true; else a := Parent(a); end;
    end;
  end;
  return count;
end;

-- A missing level of a chain's path is pristine if the slot above the missing run is zero.
function PathPristine(a: Addr): boolean;
var x: Addr;
begin
  x := a;
  while x != TOP & CacheWay(Parent(x)) < 0 do x := Parent(x); end;
  if x = TOP then return root_pristine; end;
  return cache[CacheWay(Parent(x))].line.slot[x] = 0;
end;

-- Claim an entry for every missing level, fetch them all at once, and hold the cached ancestor.
procedure ClaimPath(c: Chain);
var a: Addr;
    n: EntryOption;
    done: boolean;
begin
  chain[c].later := false;
  chain[c].anchor := -1;
  done := chain[c].victim = TOP;
  if !done then a := Parent(chain[c].victim); end;
  while !done do
    if CacheWay(a) >= 0 then
      chain[c].anchor := a;
      Hold(a);
      done := true;
    else
      n := FreeEntry();
      chain[c].level_entry[LevelOf(a)] := n;
      eviction[n].state := ENTRY_FETCH;
      eviction[n].addr := a;
      undefine eviction[n].line;
      undefine eviction[n].tag;
      eviction[n].chain := c;
      eviction[n].epoch := epoch;
      eviction[n].write := WRITE_NONE;
      eviction[n].parent_done := false;
      Fetch(a, PathPristine(a));
      fetch[a].chain := c;
      if a = TOP then done := true; else a := Parent(a); end;
    end;
  end;
end;

function ChainParentKnown(c: Chain; a: Addr): boolean;
var n: EntryOption;
begin
  if a = TOP then return true; end;
  n := chain[c].level_entry[LevelOf(Parent(a))];
  if n >= 0 then return Loaded(eviction[n].state); end;
  return chain[c].anchor = Parent(a);
end;

function ChainParentLine(c: Chain; a: Addr): MetaLine;
var n: EntryOption;
begin
  n := chain[c].level_entry[LevelOf(Parent(a))];
  if n >= 0 then return eviction[n].line; end;
  return cache[CacheWay(Parent(a))].line;
end;

-- A chain's release is on the cache's release port, which wakes every walk refused by a held
-- set whether or not the released line is in it.
procedure ReleaseAnchor(c: Chain);
begin
  if chain[c].anchor >= 0 then
    Release(chain[c].anchor);
    if RULE_RELEASE_WAKES then
      for b: Block do
        if walk[b].active then walk[b].blocked := false; end;
      end;
    end;
  end;
end;

procedure EndChainIfDone(c: Chain);
var done: boolean;
begin
  -- Entries are reused as soon as they retire, so ownership is checked by chain.
  done := !Owns(c, chain[c].victim_entry);
  for k: Level do
    if chain[c].level_entry[k] >= 0 then
      if Owns(c, chain[c].level_entry[k]) then done := false; end;
    end;
  end;
  if done & !chain[c].later then
    ReleaseAnchor(c);
    ClearChain(c);
  end;
end;

function ChainOwnsEntry(c: Chain; e: EntryOption): boolean;
begin
  if e < 0 then return false; end;
  return Owns(c, e);
end;

function WalkTouchesChain(b: Block; c: Chain): boolean;
begin
  return walk[b].active
         & (exists k: Level do
              walk[b].node[k] = NODE_ENTRY & ChainOwnsEntry(c, walk[b].entry[k])
            end);
end;

-- A discarded chain fails the tree and ends every walk and chain with all they hold.
procedure DiscardChain(c: Chain);
var lost: array [Block] of boolean;
begin
  CheckFlag();
  for b: Block do
    lost[b] := !RULE_DISCARD_WAKES & WalkTouchesChain(b, c);
  end;

  -- wake or end the waiting requests
  for t: Tracker do
    if tracker[t].phase = PHASE_ENTRY then
      if !RULE_DISCARD_WAKES & Owns(c, tracker[t].entry) then
        tracker[t].phase := PHASE_LOST;
      else
        tracker[t].phase := PHASE_LOOKUP;
      end;
      undefine tracker[t].entry;
    elsif tracker[t].phase = PHASE_WALK then
      if !lost[tracker[t].block] then tracker[t].phase := PHASE_LOOKUP; end;
    end;
  end;

  -- end the walks
  for b: Block do
    if walk[b].active then
      ReleaseWalk(b);
      if lost[b] then
        for k: Level do
          if walk[b].node[k] = NODE_ENTRY | walk[b].node[k] = NODE_CACHED then
            walk[b].node[k] := NODE_LOST;
            undefine walk[b].entry[k];
          end;
        end;
      else
        if fetch[b].state = FETCH_RETURNED then ClearFetch(b); end;
        ClearWalk(b);
      end;
    end;
  end;

  -- end the chains and drop their entries
  for d: Chain do
    if chain[d].phase = CHAIN_PROBE then
      cache[CacheWay(chain[d].victim)].chosen := false;
      ClearChain(d);
    elsif chain[d].phase = CHAIN_RUN then
      ReleaseAnchor(d);
      for e: Entry do
        if Owns(d, e) then DropEntry(e); end;
      end;
      ClearChain(d);
    end;
  end;

  -- fetches in flight are issued without a waiter
  if RULE_DISCARD_FETCHES then
    for a: Addr do
      if fetch[a].chain >= 0 then
        if fetch[a].state = FETCH_ISSUED then
          fetch[a].stale := true;
          fetch[a].chain := -1;
        else
          ClearFetch(a);
        end;
      end;
    end;
  end;
  tree_failed := true;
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

-- A walk fill into a set whose every way is held is refused rather than left waiting, because
-- the holders can be chains that wait out a health alarm. The walk then offers no fill until a
-- chain releases a line.
ruleset b: Block do
  rule "cache refuses a walk fill into a held set"
    walk[b].active & !walk[b].blocked & FillReady(b) & SetHeld()
  ==>
  begin
    walk[b].blocked := true;
  end;
end;

ruleset a: Addr do
  -- Levels are installed top-down, so a node waits until its parent is cached.
  rule "walk installs a node"
    a >= BLOCKS & NodeFillReady(a)
    & (exists b: Block do
         walk[b].active & walk[b].node[LevelOf(a)] = NODE_FETCH & Ancestor(b, LevelOf(a)) = a
         & !walk[b].blocked
       end)
    & FreeWay() >= 0
  ==>
  var ok: boolean;
      image: MetaLine;
      w: WayOption;
      k: Level;
  begin
    k := LevelOf(a);
    if a = TOP then
      JudgeNode(a, root_pristine, 0, ok, image);
    else
      w := CacheWay(Parent(a));
      JudgeNode(a, cache[w].line.slot[a] = 0, cache[w].line.slot[a], ok, image);
    end;
    ClearFetch(a);
    if ok then
      w := FreeWay();
      Install(w, a, image);
    end;
    for b: Block do
      if walk[b].active then
        if walk[b].node[k] = NODE_FETCH & Ancestor(b, k) = a then
          if ok then
            walk[b].node[k] := NODE_CACHED;
            walk[b].blocked := false;
            Hold(a);
            SettleAt(b, k);
          else
            FailWalk(b);
          end;
        end;
      end;
    end;
  end;
end;

ruleset b: Block do
  rule "walk verifies its counter block"
    walk[b].active & !walk[b].verified & fetch[b].state = FETCH_RETURNED & LevelKnown(b, 1)
  ==>
  var parent: MetaLine;
      ok: boolean;
  begin
    parent := LevelLine(b, 1);
    ok := true;
    if parent.slot[b] = 0 & (RULE_ZERO_SLOT_CREATES | fetch[b].create) then
      walk[b].value := 0;
    elsif fetch[b].failed | fetch[b].create | parent.slot[b] = 0 then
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

  -- The block waits until its node is cached, and the walk holds that node until then.
  rule "walk installs its counter block"
    walk[b].active & walk[b].verified & walk[b].node[1] = NODE_CACHED & !walk[b].blocked
    & FreeWay() >= 0
  ==>
  var m: MetaLine;
  begin
    m := ZeroBlock();
    m.value := walk[b].value;
    Install(FreeWay(), b, m);
    ReleaseWalk(b);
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
    & ((a < BLOCKS & !walk[a].active)
       | (a >= BLOCKS
          & !(exists b: Block do
                walk[b].active & walk[b].node[LevelOf(a)] = NODE_FETCH
                & Ancestor(b, LevelOf(a)) = a
              end)))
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
    undefine chain[c].later;
    undefine chain[c].anchor;
    for k: Level do chain[c].level_entry[k] := -1; end;
    cache[w].chosen := true;
  end;
end;


-- Climb chains

ruleset c: Chain do
  -- Probe up to the first cached ancestor or the root, reserve the path, then take the victim.
  rule "chain probes, reserves and takes its victim"
    chain[c].phase = CHAIN_PROBE & cache[CacheWay(chain[c].victim)].holds = 0
    & (RULE_RESERVE_PATH
       -> (PathMissing(chain[c].victim) >= 0
           & FreeEntryCount() >= 1 + PathMissing(chain[c].victim)))
    & (!RULE_RESERVE_PATH -> FreeEntryCount() >= 1)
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
    if RULE_RESERVE_PATH then
      ClaimPath(c);
    else
      chain[c].later := true;
      chain[c].anchor := -1;
    end;
  end;

  rule "chain claims its path late"
    chain[c].phase = CHAIN_RUN & chain[c].later
    & PathMissing(chain[c].victim) >= 0 & FreeEntryCount() >= PathMissing(chain[c].victim)
  ==>
  begin
    ClaimPath(c);
  end;
end;

-- Levels are verified top-down as they arrive, each against its parent's entry or the held
-- ancestor.
ruleset c: Chain; k: Level do
  rule "chain takes a returned level"
    chain[c].phase = CHAIN_RUN & chain[c].level_entry[k] >= 0
    & eviction[chain[c].level_entry[k]].state = ENTRY_FETCH
    & fetch[eviction[chain[c].level_entry[k]].addr].state = FETCH_RETURNED
    & fetch[eviction[chain[c].level_entry[k]].addr].chain = c
    & ChainParentKnown(c, eviction[chain[c].level_entry[k]].addr)
  ==>
  var n: Entry;
      a: Addr;
      ok: boolean;
      image: MetaLine;
      parent: MetaLine;
  begin
    n := chain[c].level_entry[k];
    a := eviction[n].addr;
    if a = TOP then
      JudgeNode(a, root_pristine, 0, ok, image);
    else
      parent := ChainParentLine(c, a);
      JudgeNode(a, parent.slot[a] = 0, parent.slot[a], ok, image);
    end;
    ClearFetch(a);
    for b: Block do
      if walk[b].active then
        if walk[b].node[k] = NODE_FETCH & Ancestor(b, k) = a then
          walk[b].node[k] := NODE_ENTRY;
          walk[b].entry[k] := n;
          walk[b].blocked := false;
        end;
      end;
    end;
    if ok then
      eviction[n].state := ENTRY_OPEN;
      eviction[n].line := Held(image);
    else
      DiscardChain(c);
    end;
  end;
end;

ruleset e: Entry do
  -- The tag op reads the content, and the entry is sealed in that step.
  rule "entry starts its tag op"
    eviction[e].state = ENTRY_OPEN
    & (eviction[e].addr < BLOCKS
       | !(exists d: Entry do
             Live(eviction[d].state) & eviction[d].addr != TOP
             & Parent(eviction[d].addr) = eviction[e].addr
             & eviction[d].chain = eviction[e].chain & !eviction[d].parent_done
           end))
  ==>
  var a: Addr;
  begin
    a := eviction[e].addr;
    if a >= BLOCKS then
      if eviction[e].line.version = VERSION_MAX then error "model bound: version"; end;
      eviction[e].line.version := eviction[e].line.version + 1;
      UseNodeTag(a, eviction[e].line.version);
      if a != TOP then tagged[a] := Held(eviction[e].line); end;
    else
      UseBlockTag(a, eviction[e].line.value);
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
    & (eviction[e].addr = TOP
       | (!chain[eviction[e].chain].later
          & (chain[eviction[e].chain].level_entry[LevelOf(Parent(eviction[e].addr))] >= 0
             -> eviction[chain[eviction[e].chain].level_entry[
                  LevelOf(Parent(eviction[e].addr))]].state = ENTRY_OPEN)))
  ==>
  var c: Chain;
      a: Addr;
      w: WayOption;
      n: EntryOption;
  begin
    c := eviction[e].chain;
    a := eviction[e].addr;
    if a = TOP then
      root_pristine := false;
      root := Held(eviction[e].tag);
    else
      n := chain[c].level_entry[LevelOf(Parent(a))];
      if n >= 0 then
        eviction[n].line.slot[a] := TagOf(a, eviction[e].tag);
      else
        w := CacheWay(Parent(a));
        cache[w].line.slot[a] := TagOf(a, eviction[e].tag);
        cache[w].dirty := true;
      end;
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
  for a: Addr do
    last_version[a] := 0;
    undefine tagged[a];
  end;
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


startstate "tree with dirty sibling blocks under uncached nodes"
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
  for a: Addr do
    undefine dram[a];
    last_version[a] := 0;
    undefine tagged[a];
  end;

  if PRESET_TREE then
    -- every block written once and written back, every node at version 1
    for b: Block do
      dram[b].value := 1;
      dram[b] := Stored(dram[b]);
      last_data[b] := 1;
      last_block_tag[b] := 1;
    end;
    for a: Addr do
      if a >= BLOCKS then
        node := ZeroNode();
        node.version := 1;
        for x: Addr do
          if x != TOP & Parent(x) = a & x != a then node.slot[x] := 1; end;
        end;
        dram[a] := Stored(node);
        last_version[a] := 1;
        if a = TOP then root := Held(node); else tagged[a] := Held(node); end;
      end;
    end;
    root_pristine := false;

    -- the first blocks written again and still in the cache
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
    for a: Addr do dram[a].written := false; end;
    root_pristine := true;
    undefine root;
    for b: Block do
      last_data[b] := 0;
      last_block_tag[b] := 0;
    end;
  end;
end;


invariant "at most one copy of a metadata line on chip"
  forall a: Addr do CopiesOnChip(a) <= 1 end;

invariant "counters never decrease"
  tree_failed | forall b: Block do CounterNotBehind(b) end;

liveness "every request completes"
  !CHECK_PROGRESS | forall t: Tracker do tracker[t].phase = PHASE_IDLE end;
