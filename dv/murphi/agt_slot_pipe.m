-- Slot lookup and allocate pipeline of one agt_strm port, cycle by cycle
--
-- Assumed pipeline. One request enters lookup per cycle. Lookup reads the slot
-- tags (state, block, claimed), the free vector, the newest-allocated pointer and
-- the outstanding write and decides: claim slot k, miss into the lowest free slot
-- f, evict the oldest unclaimed prefetched slot v (the demand stays in lookup and
-- retries), hold (a write of the block is outstanding), wait (no slot), or skip
-- (a prefetch whose block already has a live slot, or that finds no free slot).
-- Allocate, one cycle later, writes that decision into the tags without looking
-- again: claimed and owner, or new tags with the burst issued on ARID f, or the
-- eviction. Writes and job ends also pass both stages and act in allocate (set
-- the outstanding write and drop unclaimed slots of the block, or drop every
-- unclaimed prefetched slot). R responses, consumption and B responses update the
-- tags in any cycle, field by field, and lookup sees them one cycle later.
--
-- The plan states no bypass. The model needs three, each behind its own switch:
-- lookup compares against the tags as allocate leaves them in the same cycle
-- (FORWARD_TAGS), sees a write that allocate issues in the same cycle
-- (FORWARD_WRITE), and no prefetch enters lookup behind a job end
-- (STOP_PREFETCH_AT_JOB_END). Clearing any one of them gives a counterexample.

const
  FORWARD_TAGS: true;
  FORWARD_WRITE: true;
  STOP_PREFETCH_AT_JOB_END: true;

type
  stream_t: 0..1;
  slot_t: 0..1;
  block_t: 0..1;
  slot_state_t: enum { SLOT_FREE, SLOT_FETCH, SLOT_VALID, SLOT_DROP };
  stream_state_t: enum { STREAM_IDLE, STREAM_REQUEST, STREAM_OWN };
  op_t: enum { OP_NONE, OP_DEMAND, OP_PREFETCH, OP_WRITE, OP_JOB_END, OP_JOB_START };
  action_t: enum { ACT_NONE, ACT_CLAIM, ACT_MISS, ACT_PREFETCH, ACT_EVICT, ACT_WRITE,
                   ACT_JOB_END };

  slot_rec_t: record
    state: slot_state_t;
    block: block_t;
    prefetched: boolean;
    claimed: boolean;
    owner: stream_t;
    overwritten: boolean;
  end;

  table_t: array [slot_t] of slot_rec_t;

  lookup_rec_t: record
    op: op_t;
    stream: stream_t;
    block: block_t;
  end;

  allocate_rec_t: record
    action: action_t;
    stream: stream_t;
    block: block_t;
    slot: slot_t;
  end;

  stream_rec_t: record
    state: stream_state_t;
    block: block_t;
  end;

var
  slots: table_t;
  lookup: lookup_rec_t;
  allocate: allocate_rec_t;
  streams: array [stream_t] of stream_rec_t;
  write_active: boolean;
  write_block: block_t;
  newest: slot_t;
  job_running: boolean;

function live(table: table_t; k: slot_t): boolean;
begin
  return table[k].state = SLOT_FETCH | table[k].state = SLOT_VALID;
end;

function evictable(table: table_t; k: slot_t): boolean;
begin
  return live(table, k) & table[k].prefetched & !table[k].claimed;
end;

procedure forget_age(k: slot_t);
begin
  if !isundefined(newest) then
    if newest = k then
      undefine newest;
    end;
  end;
end;

procedure free_slot(k: slot_t);
begin
  forget_age(k);
  undefine slots[k];
  slots[k].state := SLOT_FREE;
end;

procedure retire_slot(k: slot_t);
begin
  if slots[k].state = SLOT_VALID then
    free_slot(k);
  elsif slots[k].state = SLOT_FETCH then
    forget_age(k);
    undefine slots[k];
    slots[k].state := SLOT_DROP;
  end;
end;

procedure issue_burst(k: slot_t; b: block_t; prefetched: boolean);
begin
  assert slots[k].state = SLOT_FREE "slot allocated twice, ARID reused in flight";
  slots[k].state := SLOT_FETCH;
  slots[k].block := b;
  slots[k].prefetched := prefetched;
  slots[k].claimed := false;
  newest := k;
end;

procedure take_slot(k: slot_t; s: stream_t);
begin
  assert !write_active | write_block != slots[k].block "read passed an outstanding write";
  assert slots[k].state != SLOT_VALID | isundefined(slots[k].overwritten)
         | !slots[k].overwritten
    "claimed data older than a completed write";
  slots[k].claimed := true;
  slots[k].owner := s;
  undefine slots[k].overwritten;
  streams[s].state := STREAM_OWN;
end;

-- Allocate stage, applied blindly
procedure apply_allocate();
begin
  switch allocate.action
  case ACT_CLAIM:
    take_slot(allocate.slot, allocate.stream);
  case ACT_MISS:
    issue_burst(allocate.slot, allocate.block, false);
    take_slot(allocate.slot, allocate.stream);
  case ACT_PREFETCH:
    issue_burst(allocate.slot, allocate.block, true);
  case ACT_EVICT:
    retire_slot(allocate.slot);
  case ACT_WRITE:
    write_active := true;
    write_block := allocate.block;
    for k: slot_t do
      if live(slots, k) & !slots[k].claimed & slots[k].block = allocate.block then
        retire_slot(k);
      end;
    end;
  case ACT_JOB_END:
    for k: slot_t do
      if live(slots, k) & !slots[k].claimed then
        retire_slot(k);
      end;
    end;
    job_running := false;
  else
  end;
  undefine allocate;
  allocate.action := ACT_NONE;
end;

-- Lookup stage against the given view; returns whether the request leaves lookup
function decide(table: table_t; held: boolean; held_block: block_t;
                var next: allocate_rec_t): boolean;
var found: boolean;
begin
  undefine next;
  next.action := ACT_NONE;
  switch lookup.op
  case OP_DEMAND:
    if held & held_block = lookup.block then
      return false;
    end;
    for k: slot_t do
      if evictable(table, k) & table[k].block = lookup.block & next.action = ACT_NONE then
        next.action := ACT_CLAIM;
        next.slot := k;
      end;
    end;
    if next.action = ACT_NONE then
      for k: slot_t do
        if table[k].state = SLOT_FREE & next.action = ACT_NONE then
          next.action := ACT_MISS;
          next.slot := k;
        end;
      end;
    end;
    if next.action != ACT_NONE then
      next.stream := lookup.stream;
      next.block := lookup.block;
      return true;
    end;
    found := false;
    for k: slot_t do
      if evictable(table, k) & !found
         & forall u: slot_t do u = k | !evictable(table, u)
                               | (!isundefined(newest) & newest = u) end then
        next.action := ACT_EVICT;
        next.slot := k;
        found := true;
      end;
    end;
    return false;
  case OP_PREFETCH:
    if held & held_block = lookup.block then
      return false;
    end;
    found := false;
    for k: slot_t do
      if live(table, k) & table[k].block = lookup.block then
        found := true;
      end;
    end;
    if !found then
      for k: slot_t do
        if table[k].state = SLOT_FREE & next.action = ACT_NONE then
          next.action := ACT_PREFETCH;
          next.slot := k;
          next.block := lookup.block;
        end;
      end;
    end;
    return true;
  case OP_WRITE:
    next.action := ACT_WRITE;
    next.block := lookup.block;
    return true;
  case OP_JOB_END:
    next.action := ACT_JOB_END;
    return true;
  else
    return true;
  end;
end;

function write_in_pipe(): boolean;
begin
  return write_active | lookup.op = OP_WRITE | allocate.action = ACT_WRITE;
end;

function job_end_in_pipe(): boolean;
begin
  return lookup.op = OP_JOB_END | allocate.action = ACT_JOB_END;
end;

startstate
begin
  for k: slot_t do
    undefine slots[k];
    slots[k].state := SLOT_FREE;
  end;
  undefine lookup;
  lookup.op := OP_NONE;
  undefine allocate;
  allocate.action := ACT_NONE;
  for s: stream_t do
    undefine streams[s];
    streams[s].state := STREAM_IDLE;
  end;
  write_active := false;
  undefine write_block;
  undefine newest;
  job_running := false;
end;

-- One clock cycle: the new request, one R response, one B response, one consumer
ruleset op: op_t; s: stream_t; b: block_t; respond: boolean; response_slot: slot_t;
        complete_write: boolean; consume: boolean; consumer: stream_t do
  rule "cycle"
    (op = OP_NONE
     | (op = OP_DEMAND & job_running & streams[s].state = STREAM_IDLE)
     | (op = OP_PREFETCH & job_running & (!STOP_PREFETCH_AT_JOB_END | !job_end_in_pipe()) & s = 0)
     | (op = OP_WRITE & job_running & !write_in_pipe() & s = 0)
     | (op = OP_JOB_END & job_running & !job_end_in_pipe() & s = 0 & b = 0
        & forall t: stream_t do streams[t].state = STREAM_IDLE end)
     | (op = OP_JOB_START & !job_running & !job_end_in_pipe() & s = 0 & b = 0))
    & (op != OP_NONE | (s = 0 & b = 0))
    & (!respond | slots[response_slot].state = SLOT_FETCH
                | slots[response_slot].state = SLOT_DROP)
    & (respond | response_slot = 0)
    & (!complete_write | write_active)
    & (!consume | (streams[consumer].state = STREAM_OWN
                   & exists k: slot_t do
                       slots[k].state = SLOT_VALID & slots[k].claimed
                       & slots[k].owner = consumer
                     end))
    & (consume | consumer = 0)
  ==>
  var view: table_t;
  var view_held: boolean;
  var view_block: block_t;
  var next: allocate_rec_t;
  var leaves: boolean;
  begin
    -- Lookup reads the registered tags, or those allocate leaves with forwarding
    view := slots;
    view_held := write_active;
    if write_active then
      view_block := write_block;
    end;
    apply_allocate();
    if FORWARD_TAGS then
      view := slots;
    end;
    if FORWARD_WRITE then
      view_held := write_active;
      if write_active then
        view_block := write_block;
      end;
    end;

    -- Lookup
    if lookup.op != OP_NONE then
      leaves := decide(view, view_held, view_block, next);
      allocate := next;
      if leaves then
        undefine lookup;
        lookup.op := OP_NONE;
      end;
    end;

    -- R response, sampled now
    if respond then
      if slots[response_slot].state = SLOT_FETCH then
        slots[response_slot].state := SLOT_VALID;
        if !slots[response_slot].claimed then
          slots[response_slot].overwritten := false;
        end;
      else
        free_slot(response_slot);
      end;
    end;

    -- B response, the write is in memory
    if complete_write then
      for k: slot_t do
        if slots[k].state = SLOT_VALID & !slots[k].claimed & slots[k].block = write_block then
          slots[k].overwritten := true;
        end;
      end;
      write_active := false;
      undefine write_block;
    end;

    -- Consumer
    if consume then
      for k: slot_t do
        if slots[k].state = SLOT_VALID & slots[k].claimed & slots[k].owner = consumer then
          assert slots[k].block = streams[consumer].block "stream got another block";
          free_slot(k);
        end;
      end;
      undefine streams[consumer];
      streams[consumer].state := STREAM_IDLE;
    end;

    -- New request
    if op = OP_JOB_START then
      job_running := true;
    elsif op != OP_NONE then
      if lookup.op = OP_NONE then
        lookup.op := op;
        lookup.block := b;
        if op = OP_DEMAND then
          lookup.stream := s;
          streams[s].state := STREAM_REQUEST;
          streams[s].block := b;
        end;
      end;
    end;
  end;
end;

invariant "claimed slot is live and owned by its stream"
  forall k: slot_t do
    slots[k].state != SLOT_FREE & slots[k].state != SLOT_DROP & slots[k].claimed ->
      (streams[slots[k].owner].state = STREAM_OWN
       & streams[slots[k].owner].block = slots[k].block)
  end;

invariant "an owning stream holds exactly one slot"
  forall s: stream_t do
    (streams[s].state = STREAM_OWN) =
      (exists k: slot_t do
         live(slots, k) & slots[k].claimed & slots[k].owner = s
       end)
  end
  & forall k: slot_t do forall m: slot_t do
      (k != m & live(slots, k) & live(slots, m) & slots[k].claimed & slots[m].claimed)
        -> slots[k].owner != slots[m].owner
    end end;

invariant "no unclaimed slot outlives its job"
  forall k: slot_t do
    (live(slots, k) & !slots[k].claimed) -> (job_running | allocate.action = ACT_JOB_END)
  end;

liveness "idle is always reachable"
  !job_running & lookup.op = OP_NONE & allocate.action = ACT_NONE & !write_active
  & (forall k: slot_t do slots[k].state = SLOT_FREE end)
  & (forall s: stream_t do streams[s].state = STREAM_IDLE end);
