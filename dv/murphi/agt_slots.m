-- Read landing slots of one agt_strm port, as messages between streams, slots and memory

const
  STREAM_CAP: 1;
  BEATS: 2;
  LAST_BLOCK: 1;

type
  ctx_t: scalarset(2);
  stream_t: scalarset(2);
  slot_t: scalarset(2);
  block_t: 0..LAST_BLOCK;
  position_t: 0..LAST_BLOCK + 1;
  beat_t: 0..BEATS;
  slot_state_t: enum { SLOT_FREE, SLOT_FETCH, SLOT_VALID, SLOT_DROP };
  job_state_t: enum { JOB_IDLE, JOB_RUN, JOB_ABORT };
  write_state_t: enum { WRITE_IDLE, WRITE_SENT, WRITE_LANDED };

  -- Data age against the one write of its block that may be outstanding
  age_t: enum { AGE_CURRENT, AGE_OVERWRITTEN, AGE_OVERWRITTEN_ACKED };

  slot_rec_t: record
    state: slot_state_t;
    ctx: ctx_t;
    old_epoch: boolean;
    block: block_t;
    prefetched: boolean;
    claimed: boolean;
    owner: stream_t;
    after_write: boolean;
    data_ctx: ctx_t;
    data_block: block_t;
    data_error: boolean;
    data_age: age_t;
  end;

  -- Burst in the read channel, named by its ARID (the slot)
  burst_rec_t: record
    active: boolean;
    ctx: ctx_t;
    block: block_t;
    served: beat_t;
    delivered: beat_t;
    failed: boolean;
    age: age_t;
  end;

  stream_rec_t: record
    active: boolean;
    ctx: ctx_t;
    lockstep: boolean;
    last: block_t;
    request: position_t;
    consume: position_t;
  end;

  ctx_rec_t: record
    job: job_state_t;
    prefetch_pending: boolean;
    prefetch_block: block_t;
  end;

  write_rec_t: record
    state: write_state_t;
    ctx: ctx_t;
  end;

var
  slots: array [slot_t] of slot_rec_t;
  bursts: array [slot_t] of burst_rec_t;
  streams: array [stream_t] of stream_rec_t;
  contexts: array [ctx_t] of ctx_rec_t;
  writes: array [block_t] of write_rec_t;
  newest: slot_t;
  kills_left: 0..1;

-- Slot helpers

function live(k: slot_t): boolean;
begin
  return slots[k].state = SLOT_FETCH | slots[k].state = SLOT_VALID;
end;

function live_for(k: slot_t; c: ctx_t; b: block_t): boolean;
begin
  return live(k) & slots[k].ctx = c & !slots[k].old_epoch & slots[k].block = b;
end;

function claimable(k: slot_t; c: ctx_t; b: block_t): boolean;
begin
  return live_for(k, c, b) & slots[k].prefetched & !slots[k].claimed;
end;

function evictable(k: slot_t): boolean;
begin
  return live(k) & slots[k].prefetched & !slots[k].claimed;
end;

function owned_count(s: stream_t; b: block_t): 0..2;
var count: 0..2;
begin
  count := 0;
  for k: slot_t do
    if live(k) & slots[k].claimed & slots[k].owner = s & slots[k].block = b then
      count := count + 1;
    end;
  end;
  return count;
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

-- A landed slot is freed at once, one still in flight drains its burst first
procedure retire_slot(k: slot_t);
begin
  if slots[k].state = SLOT_VALID then
    free_slot(k);
  elsif slots[k].state = SLOT_FETCH then
    forget_age(k);
    undefine slots[k];
    slots[k].state := SLOT_DROP;
    undefine bursts[k].block;
    undefine bursts[k].failed;
    undefine bursts[k].age;
  end;
end;

procedure allocate(k: slot_t; c: ctx_t; b: block_t; prefetched: boolean);
begin
  assert !bursts[k].active "ARID reused while its burst is in flight";
  slots[k].state := SLOT_FETCH;
  slots[k].ctx := c;
  slots[k].old_epoch := false;
  slots[k].block := b;
  slots[k].prefetched := prefetched;
  slots[k].claimed := false;
  bursts[k].active := true;
  bursts[k].ctx := c;
  bursts[k].block := b;
  bursts[k].served := 0;
  bursts[k].delivered := 0;
  bursts[k].failed := false;
  bursts[k].age := AGE_CURRENT;
  newest := k;
end;

-- Data age matters only up to the claim, unless a write was already outstanding
procedure claim(k: slot_t; s: stream_t);
begin
  slots[k].claimed := true;
  slots[k].owner := s;
  slots[k].after_write := writes[slots[k].block].state != WRITE_IDLE;
  if !slots[k].after_write then
    undefine slots[k].data_age;
    undefine bursts[k].age;
  end;
  streams[s].request := streams[s].request + 1;
end;

procedure end_stream(s: stream_t);
begin
  undefine streams[s];
  streams[s].active := false;
end;

procedure cancel_prefetch(c: ctx_t);
begin
  contexts[c].prefetch_pending := false;
  undefine contexts[c].prefetch_block;
end;

-- Kill or fault: streams dropped, slots retired, reads drained later
procedure abort_context(c: ctx_t);
begin
  for s: stream_t do
    if streams[s].active & streams[s].ctx = c then
      end_stream(s);
    end;
  end;
  for k: slot_t do
    if live(k) & slots[k].ctx = c then
      retire_slot(k);
    end;
  end;
  cancel_prefetch(c);
  contexts[c].job := JOB_ABORT;
end;

-- Hand a landed slot to its owner
procedure deliver(s: stream_t; k: slot_t);
begin
  assert slots[k].data_ctx = streams[s].ctx "block data reached another context";
  assert slots[k].data_block = streams[s].consume "stream got another block";
  assert !slots[k].after_write | slots[k].data_age = AGE_CURRENT
    "read returned data from before a write issued ahead of it";
  free_slot(k);
  streams[s].consume := streams[s].consume + 1;
  if streams[s].consume > streams[s].last then
    end_stream(s);
  end;
end;

function wants_block(s: stream_t): boolean;
begin
  return streams[s].active & streams[s].request <= streams[s].last
         & streams[s].request - streams[s].consume < STREAM_CAP
         & writes[streams[s].request].state = WRITE_IDLE;
end;

function has_claimable(s: stream_t): boolean;
begin
  return exists k: slot_t do
    claimable(k, streams[s].ctx, streams[s].request)
  end;
end;

function has_free(): boolean;
begin
  return exists k: slot_t do slots[k].state = SLOT_FREE end;
end;

startstate
begin
  for k: slot_t do
    free_slot(k);
    undefine bursts[k];
    bursts[k].active := false;
  end;
  for s: stream_t do
    end_stream(s);
  end;
  for c: ctx_t do
    contexts[c].job := JOB_IDLE;
    cancel_prefetch(c);
  end;
  for x: block_t do
    undefine writes[x];
    writes[x].state := WRITE_IDLE;
  end;
  undefine newest;
  kills_left := 1;
end;

-- Jobs and streams

ruleset c: ctx_t do
  rule "job start"
    contexts[c].job = JOB_IDLE
  ==>
  begin
    contexts[c].job := JOB_RUN;
  end;

  rule "job end"
    contexts[c].job = JOB_RUN
    & !(exists s: stream_t do streams[s].active & streams[s].ctx = c end)
    & !(exists x: block_t do writes[x].state != WRITE_IDLE & writes[x].ctx = c end)
  ==>
  begin
    for k: slot_t do
      if live(k) & slots[k].ctx = c then
        assert !slots[k].claimed "job ended with a claimed slot";
        retire_slot(k);
      end;
    end;
    cancel_prefetch(c);
    contexts[c].job := JOB_IDLE;
  end;

  rule "kill"
    kills_left > 0 & contexts[c].job != JOB_ABORT
  ==>
  begin
    kills_left := kills_left - 1;
    if contexts[c].job = JOB_RUN then
      abort_context(c);
    end;
  end;

  rule "kill or fault done"
    contexts[c].job = JOB_ABORT
    & !(exists k: slot_t do bursts[k].active & bursts[k].ctx = c end)
    & !(exists x: block_t do writes[x].state != WRITE_IDLE & writes[x].ctx = c end)
  ==>
  begin
    contexts[c].job := JOB_IDLE;
  end;

  -- Slots keep only whether their epoch is still current
  rule "commit"
    contexts[c].job = JOB_IDLE
  ==>
  begin
    for k: slot_t do
      if live(k) & slots[k].ctx = c then
        slots[k].old_epoch := true;
        if !slots[k].claimed then
          retire_slot(k);
        end;
      end;
    end;
  end;
end;

ruleset c: ctx_t; s: stream_t; first: block_t; last: block_t do
  rule "stream start"
    contexts[c].job = JOB_RUN & !streams[s].active & first <= last
  ==>
  begin
    streams[s].active := true;
    streams[s].ctx := c;
    streams[s].lockstep := false;
    streams[s].last := last;
    streams[s].request := first;
    streams[s].consume := first;
  end;
end;

-- Two operands consumed together, as a MUL takes src0 and src1
ruleset c: ctx_t; s: stream_t; t: stream_t; first_s: block_t; first_t: block_t;
        length: 0..LAST_BLOCK do
  rule "stream pair start"
    s != t & contexts[c].job = JOB_RUN & !streams[s].active & !streams[t].active
    & first_s + length <= LAST_BLOCK & first_t + length <= LAST_BLOCK
  ==>
  begin
    streams[s].active := true;
    streams[s].ctx := c;
    streams[s].lockstep := true;
    streams[s].last := first_s + length;
    streams[s].request := first_s;
    streams[s].consume := first_s;
    streams[t].active := true;
    streams[t].ctx := c;
    streams[t].lockstep := true;
    streams[t].last := first_t + length;
    streams[t].request := first_t;
    streams[t].consume := first_t;
  end;
end;

-- Demand requests

ruleset s: stream_t; k: slot_t do
  rule "demand claims prefetched slot"
    wants_block(s) & claimable(k, streams[s].ctx, streams[s].request)
  ==>
  begin
    if slots[k].state = SLOT_VALID then
      assert isundefined(slots[k].data_age) | slots[k].data_age != AGE_OVERWRITTEN_ACKED
        "claimed data older than a completed write";
    else
      assert isundefined(bursts[k].age) | bursts[k].age != AGE_OVERWRITTEN_ACKED
        "claimed burst older than a completed write";
    end;
    claim(k, s);
  end;
end;

-- The table is consulted only when no slot of the block exists at all
ruleset s: stream_t; f: slot_t; prefetch: boolean do
  rule "demand miss"
    wants_block(s) & !has_claimable(s) & slots[f].state = SLOT_FREE
    & (!prefetch
       | (streams[s].request < streams[s].last
          & !contexts[streams[s].ctx].prefetch_pending
          & !(exists k: slot_t do
                live_for(k, streams[s].ctx, streams[s].request)
              end)))
  ==>
  begin
    if prefetch then
      contexts[streams[s].ctx].prefetch_pending := true;
      contexts[streams[s].ctx].prefetch_block := streams[s].request + 1;
    end;
    allocate(f, streams[s].ctx, streams[s].request, false);
    claim(f, s);
  end;
end;

ruleset s: stream_t; v: slot_t do
  rule "demand miss evicts oldest prefetched slot"
    wants_block(s) & !has_claimable(s) & !has_free() & evictable(v)
    & (forall u: slot_t do u = v | !evictable(u) | (!isundefined(newest) & newest = u) end)
  ==>
  begin
    retire_slot(v);
  end;
end;

-- Prefetch issue, held while a write of its block is outstanding

ruleset c: ctx_t; f: slot_t do
  rule "prefetch issue"
    contexts[c].prefetch_pending
    & writes[contexts[c].prefetch_block].state = WRITE_IDLE
    & slots[f].state = SLOT_FREE
    & !(exists k: slot_t do live_for(k, c, contexts[c].prefetch_block) end)
  ==>
  begin
    allocate(f, c, contexts[c].prefetch_block, true);
    cancel_prefetch(c);
  end;
end;

-- A prefetch never evicts and never duplicates a live slot
ruleset c: ctx_t do
  rule "prefetch skipped"
    contexts[c].prefetch_pending
    & writes[contexts[c].prefetch_block].state = WRITE_IDLE
    & (!has_free()
       | (exists k: slot_t do live_for(k, c, contexts[c].prefetch_block) end))
  ==>
  begin
    cancel_prefetch(c);
  end;
end;

-- Memory serves beats in any order across bursts. Errors are injected on
-- prefetched bursts only, because a demand burst's error takes the same path
-- once its slot is claimed.

ruleset k: slot_t; failed: boolean do
  rule "memory serves read beat"
    bursts[k].active & bursts[k].served < BEATS
    & (!failed | (bursts[k].served = 0 & slots[k].state = SLOT_FETCH & slots[k].prefetched))
  ==>
  begin
    bursts[k].served := bursts[k].served + 1;
    if failed & slots[k].state = SLOT_FETCH then
      bursts[k].failed := true;
    end;
  end;
end;

ruleset k: slot_t do
  rule "read beat"
    bursts[k].active & bursts[k].delivered < bursts[k].served
  ==>
  begin
    assert slots[k].state = SLOT_FETCH | slots[k].state = SLOT_DROP
      "read beat for a slot that expects none";
    bursts[k].delivered := bursts[k].delivered + 1;
    if bursts[k].delivered = BEATS then
      if slots[k].state = SLOT_FETCH then
        slots[k].state := SLOT_VALID;
        slots[k].data_ctx := bursts[k].ctx;
        slots[k].data_block := bursts[k].block;
        slots[k].data_error := bursts[k].failed;
        if isundefined(bursts[k].age) then
          undefine slots[k].data_age;
        else
          slots[k].data_age := bursts[k].age;
        end;
      else
        free_slot(k);
      end;
      undefine bursts[k];
      bursts[k].active := false;
    end;
  end;
end;

-- Consumers

ruleset s: stream_t; k: slot_t do
  rule "stream consumes block"
    streams[s].active & !streams[s].lockstep & streams[s].consume <= streams[s].last
    & slots[k].state = SLOT_VALID & slots[k].claimed & slots[k].owner = s
    & slots[k].block = streams[s].consume
  ==>
  begin
    if slots[k].data_error then
      assert slots[k].data_ctx = streams[s].ctx "read error faulted another context";
      abort_context(streams[s].ctx);
    else
      deliver(s, k);
    end;
  end;
end;

ruleset s: stream_t; t: stream_t; k: slot_t; m: slot_t do
  rule "stream pair consumes block"
    s != t & k != m & streams[s].active & streams[t].active
    & streams[s].lockstep & streams[t].lockstep & streams[s].ctx = streams[t].ctx
    & slots[k].state = SLOT_VALID & slots[k].claimed & slots[k].owner = s
    & slots[k].block = streams[s].consume
    & slots[m].state = SLOT_VALID & slots[m].claimed & slots[m].owner = t
    & slots[m].block = streams[t].consume
  ==>
  begin
    if slots[k].data_error | slots[m].data_error then
      assert slots[k].data_ctx = streams[s].ctx & slots[m].data_ctx = streams[t].ctx
        "read error faulted another context";
      abort_context(streams[s].ctx);
    else
      deliver(s, k);
      deliver(t, m);
    end;
  end;
end;

-- Writes drop unclaimed slots of their block and complete on B. One write is
-- outstanding at a time, which keeps every read and write collision on one block.

ruleset c: ctx_t; x: block_t do
  rule "write issue"
    contexts[c].job = JOB_RUN & (forall y: block_t do writes[y].state = WRITE_IDLE end)
  ==>
  begin
    writes[x].state := WRITE_SENT;
    writes[x].ctx := c;
    for k: slot_t do
      if live(k) & !slots[k].claimed & slots[k].block = x then
        retire_slot(k);
      end;
    end;
  end;
end;

ruleset x: block_t do
  rule "memory lands write"
    writes[x].state = WRITE_SENT
  ==>
  begin
    writes[x].state := WRITE_LANDED;
    for k: slot_t do
      if slots[k].state = SLOT_FETCH & bursts[k].block = x & bursts[k].served > 0
         & !isundefined(bursts[k].age) & bursts[k].age = AGE_CURRENT then
        bursts[k].age := AGE_OVERWRITTEN;
      end;
      if slots[k].state = SLOT_VALID & slots[k].data_block = x
         & !isundefined(slots[k].data_age) & slots[k].data_age = AGE_CURRENT then
        slots[k].data_age := AGE_OVERWRITTEN;
      end;
    end;
  end;

  rule "write response"
    writes[x].state = WRITE_LANDED
  ==>
  begin
    undefine writes[x];
    writes[x].state := WRITE_IDLE;
    for k: slot_t do
      if slots[k].state = SLOT_FETCH & bursts[k].block = x
         & !isundefined(bursts[k].age) & bursts[k].age = AGE_OVERWRITTEN then
        bursts[k].age := AGE_OVERWRITTEN_ACKED;
      end;
      if slots[k].state = SLOT_VALID & slots[k].data_block = x
         & !isundefined(slots[k].data_age) & slots[k].data_age = AGE_OVERWRITTEN then
        slots[k].data_age := AGE_OVERWRITTEN_ACKED;
      end;
    end;
  end;
end;

-- Ownership

invariant "claimed slot belongs to one live stream of its context"
  forall k: slot_t do
    (live(k) & slots[k].claimed) ->
      (streams[slots[k].owner].active
       & streams[slots[k].owner].ctx = slots[k].ctx
       & streams[slots[k].owner].consume <= slots[k].block
       & slots[k].block < streams[slots[k].owner].request)
  end;

invariant "every requested block has exactly one owned slot"
  forall s: stream_t do
    streams[s].active ->
      (streams[s].request - streams[s].consume <= STREAM_CAP
       & forall b: block_t do
           (streams[s].consume <= b & b < streams[s].request) -> owned_count(s, b) = 1
         end)
  end;

invariant "slot and burst agree"
  forall k: slot_t do
    ((slots[k].state = SLOT_FETCH | slots[k].state = SLOT_DROP) -> bursts[k].active)
    & ((slots[k].state = SLOT_FREE | slots[k].state = SLOT_VALID) -> !bursts[k].active)
    & (slots[k].state = SLOT_FETCH ->
         (bursts[k].ctx = slots[k].ctx & bursts[k].block = slots[k].block))
  end;

-- Leaks and retirement

invariant "unclaimed slot belongs to a running job of the current epoch"
  forall k: slot_t do
    (live(k) & !slots[k].claimed) ->
      (slots[k].prefetched & contexts[slots[k].ctx].job = JOB_RUN & !slots[k].old_epoch)
  end;

invariant "no slot held when every context is idle and the channel is empty"
  ((forall c: ctx_t do contexts[c].job = JOB_IDLE end)
   & (forall k: slot_t do !bursts[k].active end))
  -> (forall k: slot_t do slots[k].state = SLOT_FREE end);

-- Progress, checked without kill once the single kill is spent

liveness "idle is always reachable"
  (forall c: ctx_t do contexts[c].job = JOB_IDLE end)
  & (forall s: stream_t do !streams[s].active end)
  & (forall k: slot_t do slots[k].state = SLOT_FREE end)
  & (forall x: block_t do writes[x].state = WRITE_IDLE end);
