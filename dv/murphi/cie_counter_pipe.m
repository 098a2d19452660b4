-- Counter pipeline cycle model

const
  -- sizes
  LINES: 2;
  TRACKERS: 2;
  MINOR_MAX: 2;
  KEY_VERSIONS: 3;
  GENERATION_MAX: 3;

  -- budgets of the environment
  REQUEST_BUDGET: 4;
  ZEROIZE_BUDGET: 1;
  ALARM_BUDGET: 1;
  INIT_BUDGET: 1;

  -- architecture rules, false gives the faulty variant
  RULE_KEY_BEFORE_INCREMENT: true;
  RULE_GENERATION: true;
  RULE_INIT_GENERATION: true;
  RULE_SEALED_CHECK: true;
  RULE_SLICE_FORWARD: true;
  RULE_EVICT_STALL: true;
  RULE_FILL_BYPASS: true;
  CHECK_PROGRESS: true;

type
  Line: 0..LINES-1;
  Tracker: 0..TRACKERS-1;
  Minor: 0..MINOR_MAX;
  KeyVersion: 0..KEY_VERSIONS-1;
  Generation: 0..GENERATION_MAX;
  Pins: 0..TRACKERS;

  Slice: array [Line] of Minor;

  Stage: enum { STAGE_IDLE, STAGE_LOOKUP, STAGE_FILL_WAIT, STAGE_SEALED_WAIT,
                STAGE_KEY, STAGE_INC_READ, STAGE_INC_WRITE, STAGE_KEY_LATE,
                STAGE_READ_ISSUE,
                STAGE_DATA, STAGE_DONE };

  Entry: record
    stage: Stage;
    line: Line;
    write: boolean;
    minor: Minor;
    snapshot: Slice;
    key: KeyVersion;
    pinned: boolean;
    failed: boolean;
  end;

  Stamp: record
    written: boolean;
    key: KeyVersion;
    minor: Minor;
  end;

  Request: record
    valid: boolean;
    line: Line;
    write: boolean;
  end;

var
  -- tracker entries
  tracker: array [Tracker] of Entry;

  -- counter block in the metadata cache, eviction buffer and DRAM
  block_valid: boolean;
  block: Slice;
  block_dirty: boolean;
  evicted_valid: boolean;
  evicted: Slice;
  dram_block: Slice;
  fetch_pending: boolean;

  -- keys
  key_loaded: boolean;
  key_version: KeyVersion;
  key_generation: Generation;
  page_key_valid: boolean;
  page_key_version: KeyVersion;
  page_key_generation: Generation;
  page_key_pins: Pins;
  derive_busy: boolean;
  derive_version: KeyVersion;
  derive_generation: Generation;
  alarm: boolean;
  init_pending: boolean;

  -- inputs sampled at the next clock edge
  in_request: Request;
  in_fill: boolean;
  in_ack: boolean;
  in_data: array [Tracker] of boolean;
  in_derived: boolean;
  in_slot_busy: boolean;
  in_evict: boolean;
  in_timeout: array [Tracker] of boolean;

  -- environment budgets
  requests_left: 0..REQUEST_BUDGET;
  zeroize_left: 0..ZEROIZE_BUDGET;
  alarms_left: 0..ALARM_BUDGET;
  inits_left: 0..INIT_BUDGET;

  -- memory and reference state
  dram_data: array [Line] of Stamp;
  last_write: array [Line] of Stamp;


function Live(t: Tracker): boolean;
begin
  return tracker[t].stage != STAGE_IDLE;
end;

function CurrentMinor(l: Line): Minor;
begin
  if block_valid then return block[l]; end;
  if evicted_valid then return evicted[l]; end;
  return dram_block[l];
end;

function HoldsCounter(t: Tracker): boolean;
begin
  return tracker[t].stage = STAGE_INC_WRITE | tracker[t].stage = STAGE_DATA;
end;

function PinnedCount(): Pins;
var count: Pins;
begin
  count := 0;
  for t: Tracker do
    if Live(t) then
      if tracker[t].pinned then count := count + 1; end;
    end;
  end;
  return count;
end;

-- Check a keystream op against the loaded key and the nonce history.
procedure IssueOp(t: Tracker; l: Line; m: Minor; write: boolean);
begin
  if !key_loaded | tracker[t].key != key_version then
    error "keystream op under a zeroized or replaced key";
  end;
  if write then
    if last_write[l].written & last_write[l].key = tracker[t].key
       & m <= last_write[l].minor then
      error "data nonce used twice";
    end;
    last_write[l].written := true;
    last_write[l].key := tracker[t].key;
    last_write[l].minor := m;
  end;
end;

procedure Unpin(t: Tracker);
begin
  if tracker[t].pinned then
    if page_key_valid then
      page_key_pins := page_key_pins - 1;
    end;
    tracker[t].pinned := false;
  end;
end;

procedure ClearEntry(t: Tracker);
begin
  tracker[t].stage := STAGE_IDLE;
  undefine tracker[t].line;
  undefine tracker[t].write;
  undefine tracker[t].minor;
  undefine tracker[t].snapshot;
  undefine tracker[t].key;
  undefine tracker[t].pinned;
  undefine tracker[t].failed;
end;

procedure Fail(t: Tracker);
begin
  Unpin(t);
  tracker[t].stage := STAGE_DONE;
  tracker[t].failed := true;
  undefine tracker[t].minor;
  undefine tracker[t].snapshot;
  undefine tracker[t].key;
end;

procedure ClearInputs();
begin
  in_request.valid := false;
  undefine in_request.line;
  undefine in_request.write;
  in_fill := false;
  in_ack := false;
  in_derived := false;
  in_slot_busy := false;
  in_evict := false;
  for t: Tracker do
    in_data[t] := false;
    in_timeout[t] := false;
  end;
end;


-- Latch inputs for the next edge

ruleset l: Line; write: boolean do
  rule "llc presents a request"
    !in_request.valid & requests_left > 0 & !init_pending
    & (exists t: Tracker do !Live(t) end)
    & !(exists t: Tracker do Live(t) & tracker[t].line = l & (write | tracker[t].write) end)
    & (!write | CurrentMinor(l) < MINOR_MAX)
  ==>
  begin
    in_request.valid := true;
    in_request.line := l;
    in_request.write := write;
  end;
end;

rule "memory returns the counter block"
  fetch_pending & !in_fill
==>
begin
  in_fill := true;
end;

rule "memory acknowledges the write-back"
  evicted_valid & !in_ack
==>
begin
  in_ack := true;
end;

ruleset t: Tracker do
  rule "memory completes a data access"
    tracker[t].stage = STAGE_DATA & !in_data[t]
  ==>
  begin
    in_data[t] := true;
  end;

  rule "key wait limit expires"
    (tracker[t].stage = STAGE_KEY | tracker[t].stage = STAGE_KEY_LATE) & !in_timeout[t]
  ==>
  begin
    in_timeout[t] := true;
  end;
end;

rule "derivation finishes"
  derive_busy & !in_derived
==>
begin
  in_derived := true;
end;

rule "side traffic takes the AES slot"
  !in_slot_busy
  & (exists t: Tracker do
       tracker[t].stage = STAGE_INC_READ | tracker[t].stage = STAGE_READ_ISSUE
     end)
==>
begin
  in_slot_busy := true;
end;

rule "page-key cache replaces the unpinned key"
  page_key_valid & page_key_pins = 0
==>
begin
  page_key_valid := false;
  undefine page_key_version;
  undefine page_key_generation;
end;

rule "cache chooses the block as victim"
  block_valid & block_dirty & !evicted_valid & !in_evict
==>
begin
  in_evict := true;
end;


-- Apply control events between edges

rule "software zeroizes the key ID"
  zeroize_left > 0 & key_loaded
==>
begin
  zeroize_left := zeroize_left - 1;
  key_loaded := false;
  key_generation := key_generation + 1;
  page_key_valid := false;
  undefine page_key_version;
  undefine page_key_generation;
  page_key_pins := 0;
  for t: Tracker do
    if Live(t) & tracker[t].stage != STAGE_DONE then
      -- keep only writes that already advanced their counter
      if tracker[t].stage != STAGE_DATA | !tracker[t].write then
        Fail(t);
      else
        tracker[t].pinned := false;
      end;
    end;
  end;
end;

rule "software loads a new key"
  !key_loaded & !init_pending & key_version < KEY_VERSIONS - 1
==>
begin
  key_loaded := true;
  key_version := key_version + 1;
end;

rule "health alarm"
  alarms_left > 0 & !alarm
==>
begin
  alarms_left := alarms_left - 1;
  alarm := true;
  derive_busy := false;
  undefine derive_version;
  undefine derive_generation;
  in_derived := false;
end;

rule "software clears the alarm after reseed"
  alarm
==>
begin
  alarm := false;
end;

rule "software starts a tree initialization"
  inits_left > 0 & !init_pending
==>
begin
  inits_left := inits_left - 1;
  init_pending := true;
end;

rule "tree initialization completes"
  init_pending
  & !(exists t: Tracker do HoldsCounter(t) end)
  & !evicted_valid & !fetch_pending
==>
begin
  init_pending := false;
  if RULE_INIT_GENERATION then
    key_generation := key_generation + 1;
  end;
  key_loaded := false;
  page_key_valid := false;
  undefine page_key_version;
  undefine page_key_generation;
  page_key_pins := 0;
  for t: Tracker do
    if Live(t) & tracker[t].stage != STAGE_DONE then
      Fail(t);
    end;
  end;
  block_valid := true;
  block_dirty := false;
  for l: Line do
    block[l] := 0;
    dram_block[l] := 0;
    last_write[l].written := false;
    undefine last_write[l].key;
    undefine last_write[l].minor;
  end;
end;


-- Advance every table at the edge

rule "clock"
  true
==>
var pre: array [Tracker] of Entry;
    pre_block_valid: boolean;
    pre_block: Slice;
    pre_evicted_valid: boolean;
    pre_evicted: Slice;
    pre_fetch: boolean;
    slot_taken: boolean;
    inc_read_taken: boolean;
    forward_valid: boolean;
    forward_slice: Slice;
    wrote: boolean;
    m: Minor;
    l: Line;
begin
  pre := tracker;
  pre_block_valid := block_valid;
  pre_block := block;
  pre_evicted_valid := evicted_valid;
  pre_evicted := evicted;
  pre_fetch := fetch_pending;
  slot_taken := in_slot_busy;
  inc_read_taken := false;
  forward_valid := false;
  undefine forward_slice;

  -- write minors first, they own the reserved slot
  for t: Tracker do
    if pre[t].stage = STAGE_INC_WRITE then
      l := pre[t].line;
      if !pre_block_valid & RULE_SEALED_CHECK then
        -- target moved to the eviction buffer, wait for it to retire
        tracker[t].stage := STAGE_SEALED_WAIT;
        Unpin(t);
        undefine tracker[t].snapshot;
      else
        if pre[t].snapshot[l] = MINOR_MAX then
          error "model bound: minor";
        end;
        m := pre[t].snapshot[l] + 1;
        forward_valid := true;
        forward_slice := pre[t].snapshot;
        forward_slice[l] := m;
        if pre_block_valid then
          block := forward_slice;
          block_dirty := true;
        end;
        tracker[t].minor := m;
        undefine tracker[t].snapshot;
        if pre[t].pinned then
          IssueOp(t, l, m, true);
          tracker[t].stage := STAGE_DATA;
        else
          tracker[t].stage := STAGE_KEY_LATE;
        end;
      end;
      slot_taken := true;
    end;
  end;

  for t: Tracker do
    switch pre[t].stage
    case STAGE_LOOKUP:
      l := pre[t].line;
      if pre_block_valid then
        if !pre[t].write then
          tracker[t].minor := pre_block[l];
        end;
        tracker[t].stage := STAGE_KEY;
      elsif pre_evicted_valid then
        if pre[t].write then
          tracker[t].stage := STAGE_SEALED_WAIT;
        else
          tracker[t].minor := pre_evicted[l];
          tracker[t].stage := STAGE_KEY;
        end;
      elsif pre_fetch & in_fill & RULE_FILL_BYPASS then
        -- the fill in this cycle is taken as a hit
        if !pre[t].write then
          tracker[t].minor := dram_block[l];
        end;
        tracker[t].stage := STAGE_KEY;
      else
        fetch_pending := true;
        tracker[t].stage := STAGE_FILL_WAIT;
      end;

    case STAGE_FILL_WAIT:
      if in_fill then
        tracker[t].stage := STAGE_LOOKUP;
      end;

    case STAGE_SEALED_WAIT:
      if in_ack | !pre_evicted_valid then
        tracker[t].stage := STAGE_LOOKUP;
      end;

    case STAGE_KEY:
      if !key_loaded then
        Fail(t);
      elsif !pre[t].write & pre[t].minor = 0 then
        -- zero-counter fast path
        if last_write[pre[t].line].written then
          error "stale zeros released";
        end;
        tracker[t].stage := STAGE_DONE;
        tracker[t].failed := false;
      elsif page_key_valid & page_key_generation = key_generation then
        tracker[t].pinned := true;
        tracker[t].key := page_key_version;
        page_key_pins := page_key_pins + 1;
        if pre[t].write then
          tracker[t].stage := STAGE_INC_READ;
        else
          tracker[t].stage := STAGE_READ_ISSUE;
        end;
      elsif in_timeout[t] then
        Fail(t);
      elsif !RULE_KEY_BEFORE_INCREMENT & pre[t].write then
        -- faulty variant: advance the counter before the key is there
        tracker[t].stage := STAGE_INC_READ;
      end;

    case STAGE_INC_READ:
      l := pre[t].line;
      if !pre_block_valid then
        tracker[t].stage := STAGE_LOOKUP;
        Unpin(t);
      elsif !inc_read_taken & !init_pending then
        -- reserve the AES slot of the next cycle
        inc_read_taken := true;
        if forward_valid & RULE_SLICE_FORWARD then
          tracker[t].snapshot := forward_slice;
        else
          tracker[t].snapshot := pre_block;
        end;
        undefine tracker[t].minor;
        tracker[t].stage := STAGE_INC_WRITE;
      end;

    case STAGE_KEY_LATE:
      if !key_loaded | in_timeout[t] then
        Fail(t);
      elsif page_key_valid & page_key_generation = key_generation & !slot_taken then
        slot_taken := true;
        tracker[t].pinned := true;
        tracker[t].key := page_key_version;
        page_key_pins := page_key_pins + 1;
        IssueOp(t, pre[t].line, pre[t].minor, true);
        tracker[t].stage := STAGE_DATA;
      end;

    case STAGE_READ_ISSUE:
      if !slot_taken & !init_pending then
        slot_taken := true;
        IssueOp(t, pre[t].line, pre[t].minor, false);
        tracker[t].stage := STAGE_DATA;
      end;

    case STAGE_DATA:
      if in_data[t] then
        l := pre[t].line;
        if pre[t].write then
          dram_data[l].written := true;
          dram_data[l].key := pre[t].key;
          dram_data[l].minor := pre[t].minor;
          tracker[t].failed := false;
        else
          tracker[t].failed := !(dram_data[l].written & dram_data[l].key = pre[t].key
                                 & dram_data[l].minor = pre[t].minor);
          if tracker[t].failed & last_write[l].written then
            if last_write[l].key = pre[t].key then
              error "clean read flagged";
            end;
          end;
        end;
        Unpin(t);
        tracker[t].stage := STAGE_DONE;
        undefine tracker[t].minor;
        undefine tracker[t].key;
      end;

    case STAGE_DONE:
      ClearEntry(t);

    else
    end;
  end;

  -- accept a new request
  if in_request.valid then
    for t: Tracker do
      if in_request.valid & !Live(t) & pre[t].stage = STAGE_IDLE then
        tracker[t].stage := STAGE_LOOKUP;
        tracker[t].line := in_request.line;
        tracker[t].write := in_request.write;
        undefine tracker[t].minor;
        undefine tracker[t].key;
        tracker[t].pinned := false;
        undefine tracker[t].failed;
        requests_left := requests_left - 1;
        in_request.valid := false;
      end;
    end;
  end;

  -- start or install a derivation
  if in_derived & derive_busy then
    -- the faulty variant tags the key with the generation at install time
    if derive_generation = key_generation | !RULE_GENERATION then
      if page_key_pins = 0 | !page_key_valid then
        page_key_valid := true;
        page_key_version := derive_version;
        page_key_generation := RULE_GENERATION ? derive_generation : key_generation;
        page_key_pins := 0;
      end;
    end;
    derive_busy := false;
    undefine derive_version;
    undefine derive_generation;
  elsif !derive_busy & !alarm & key_loaded
        & !(page_key_valid & page_key_generation = key_generation)
        & (exists t: Tracker do
             pre[t].stage = STAGE_KEY | pre[t].stage = STAGE_KEY_LATE
           end) then
    derive_busy := true;
    derive_version := key_version;
    derive_generation := key_generation;
  end;

  -- fill, evict and retire the block
  if in_fill & pre_fetch then
    block_valid := true;
    block := dram_block;
    block_dirty := false;
    fetch_pending := false;
  end;
  if in_ack & pre_evicted_valid then
    dram_block := pre_evicted;
    evicted_valid := false;
    undefine evicted;
  end;
  if in_evict & pre_block_valid & !pre_evicted_valid then
    if !RULE_EVICT_STALL
       | !(exists t: Tracker do pre[t].stage = STAGE_INC_WRITE end) then
      -- the tag is computed from the line as it leaves
      evicted_valid := true;
      evicted := pre_block;
      block_valid := false;
      block_dirty := false;
      undefine block;
    end;
  end;

  ClearInputs();
end;


startstate "after reset"
begin
  for t: Tracker do
    tracker[t].stage := STAGE_IDLE;
    ClearEntry(t);
  end;
  block_valid := false;
  undefine block;
  block_dirty := false;
  evicted_valid := false;
  undefine evicted;
  for l: Line do
    dram_block[l] := 0;
    dram_data[l].written := false;
    undefine dram_data[l].key;
    undefine dram_data[l].minor;
    last_write[l] := dram_data[l];
  end;
  fetch_pending := false;
  key_loaded := true;
  key_version := 0;
  key_generation := 0;
  page_key_valid := false;
  undefine page_key_version;
  undefine page_key_generation;
  page_key_pins := 0;
  derive_busy := false;
  undefine derive_version;
  undefine derive_generation;
  alarm := false;
  init_pending := false;
  ClearInputs();
  requests_left := REQUEST_BUDGET;
  zeroize_left := ZEROIZE_BUDGET;
  alarms_left := ALARM_BUDGET;
  inits_left := INIT_BUDGET;
end;


invariant "counters never decrease"
  forall l: Line do
    (last_write[l].written & last_write[l].key = key_version & !init_pending)
      -> CurrentMinor(l) >= last_write[l].minor
  end;

invariant "pins match the entries that hold the page key"
  page_key_valid ->
    page_key_pins = PinnedCount();

liveness "every request completes"
  !CHECK_PROGRESS | forall t: Tracker do !Live(t) end;
