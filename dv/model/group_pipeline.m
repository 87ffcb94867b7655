-- Group pipeline, cycle by cycle

const
  ENTRIES: 4;
  CROSSINGS: 2;
  POOL: 2;
  STREAM_DEPTH: 2;
  SPLICE_DEPTH: 2;

  -- Forward the slot written in the previous cycle as well as the one in
  -- write back. Set this to false to reproduce the stale directory read.
  FORWARD_RETIRED: true;

  -- With this false, no entry joins the pool before its own link is read,
  -- which holds back the last free entry and deadlocks the group.
  TAIL_JOINS_POOL: true;

  -- Read list position p only while the list holds p + 2 entries. Set this
  -- to false to let a follow read the tail that a splice may write.
  READ_SPARES_TAIL: true;

type
  entry_t: 0..ENTRIES - 1;
  count_t: 0..ENTRIES;
  cross_t: 0..CROSSINGS - 1;
  pool_count_t: 0..POOL;
  pool_index_t: 0..POOL - 1;
  stream_count_t: 0..STREAM_DEPTH;
  splice_count_t: 0..SPLICE_DEPTH;

  -- Cycles left until the link response of the walk
  walk_wait_t: 0..2;

  -- Ingress offer of one cycle: idle, a record of crossing (offer - 1), or a close
  offer_t: 0..CROSSINGS + 1;

  -- Entries of a list in append order, kept beside the design state
  trace_t: record
    len: count_t;
    item: array [entry_t] of entry_t;
  end;

  list_t: record
    head: entry_t;
    tail: entry_t;
    count: count_t;
  end;

  stream_kind_t: enum { STREAM_RECORD, STREAM_CLOSE };
  stream_msg_t: record
    kind: stream_kind_t;
    cross: cross_t;
  end;

  op_kind_t: enum { OP_APPEND, OP_DECIDE };

  write_t: record
    addr: entry_t;
    data: entry_t;
  end;

  -- Prefetch read in flight. The allocator never sees the address of a
  -- follow, which the bucket takes from its own response.
  read_t: record
    valid: boolean;
    addr: entry_t;
    data: entry_t;
  end;

  -- One bucket pipeline register. The read field is used in the modify
  -- stage, and the result and write fields in write back.
  stage_t: record
    valid: boolean;
    kind: op_kind_t;
    cross: cross_t;
    entry: entry_t;
    expected: trace_t;
    read: list_t;
    result: list_t;
    write_valid: boolean;
    write: write_t;
  end;

  retired_t: record
    valid: boolean;
    cross: cross_t;
    value: list_t;
  end;

  list_msg_t: record
    list: list_t;
    expected: trace_t;
  end;

var
  -- Ingress stream
  stream_count: stream_count_t;
  stream: array [0..STREAM_DEPTH - 1] of stream_msg_t;
  close_next: cross_t;

  -- Allocator and free list
  fresh: count_t;
  pool_count: pool_count_t;
  pool: array [pool_index_t] of entry_t;
  free_empty: boolean;
  free_head: entry_t;
  free_tail: entry_t;
  free_count: count_t;
  prefetch_valid: boolean;
  prefetch_recent: read_t;
  prefetch_due: read_t;
  splice_count: splice_count_t;
  splices: array [0..SPLICE_DEPTH - 1] of list_msg_t;

  -- Bucket
  directory: array [cross_t] of list_t;
  stage_read: stage_t;
  stage_modify: stage_t;
  stage_write: stage_t;
  retired: retired_t;

  -- Link RAM
  link: array [entry_t] of entry_t;

  -- Held row and walk
  held_valid: boolean;
  held: list_msg_t;
  walk_active: boolean;
  walk_cur: entry_t;
  walk_index: count_t;
  walk_wait: walk_wait_t;
  walk_data: entry_t;

  -- Reference traces
  appended: array [cross_t] of trace_t;
  free_expected: trace_t;

-- Trace procedures

procedure trace_clear(var trace: trace_t);
begin
  trace.len := 0;
  undefine trace.item;
end;

procedure trace_push(var trace: trace_t; entry: entry_t);
begin
  assert trace.len < ENTRIES "trace overflow";
  trace.item[trace.len] := entry;
  trace.len := trace.len + 1;
end;

procedure trace_pop_front(var trace: trace_t);
begin
  assert trace.len > 0 "trace underflow";
  for i: entry_t do
    if i + 1 < trace.len then
      trace.item[i] := trace.item[i + 1];
    end;
  end;
  trace.len := trace.len - 1;
  undefine trace.item[trace.len];
end;

procedure trace_append(var trace: trace_t; other: trace_t);
begin
  for i: entry_t do
    if i < other.len then
      trace_push(trace, other.item[i]);
    end;
  end;
end;

function trace_has(trace: trace_t; entry: entry_t): count_t;
var hits: count_t;
begin
  hits := 0;
  for i: entry_t do
    if i < trace.len then
      if trace.item[i] = entry then
        hits := hits + 1;
      end;
    end;
  end;
  return hits;
end;

function list_matches(list: list_t; trace: trace_t): boolean;
begin
  if list.count != trace.len then
    return false;
  end;
  if list.count = 0 then
    return true;
  end;
  return list.head = trace.item[0] & list.tail = trace.item[trace.len - 1];
end;

procedure list_clear(var list: list_t);
begin
  list.count := 0;
  undefine list.head;
  undefine list.tail;
end;

procedure stage_clear(var stage: stage_t);
begin
  undefine stage;
  stage.valid := false;
end;

procedure read_clear(var read: read_t);
begin
  undefine read;
  read.valid := false;
end;

-- Pool procedures, kept sorted so that equal pools are one state

procedure pool_add(entry: entry_t);
var position: 0..POOL;
begin
  assert pool_count < POOL "pool overflow";

  -- Forget the link of a pooled entry. It is rewritten before it is read
  -- again, so keeping the old value would only multiply the states.
  undefine link[entry];

  position := pool_count;
  while position > 0 & pool[position - 1] > entry do
    pool[position] := pool[position - 1];
    position := position - 1;
  end;
  pool[position] := entry;
  pool_count := pool_count + 1;
end;

procedure pool_remove(index: pool_index_t);
begin
  for i: pool_index_t do
    if i >= index & i + 1 < pool_count then
      pool[i] := pool[i + 1];
    end;
  end;
  pool_count := pool_count - 1;
  undefine pool[pool_count];
end;

procedure splice_push(message: list_msg_t);
begin
  assert splice_count < SPLICE_DEPTH "splice queue overflow";
  splices[splice_count] := message;
  splice_count := splice_count + 1;
end;

procedure splice_pop();
begin
  for i: 0..SPLICE_DEPTH - 2 do
    splices[i] := splices[i + 1];
  end;
  splice_count := splice_count - 1;
  undefine splices[splice_count];
end;

procedure stream_pop();
begin
  for i: 0..STREAM_DEPTH - 2 do
    stream[i] := stream[i + 1];
  end;
  stream_count := stream_count - 1;
  undefine stream[stream_count];
end;

-- Apply the prefetch request rule to the present state
-- A read of list position p, where p is the number of reads in flight,
-- needs p + 2 entries in the list, and the pool count plus the reads in
-- flight must stay below POOL. The variant that reads the tail keeps two
-- entries for the first read, which the one-entry move takes otherwise.

function prefetch_rule(): boolean;
var reads: 0..2;
    need: 0..4;
begin
  reads := 0;
  if prefetch_recent.valid then
    reads := reads + 1;
  end;
  if prefetch_due.valid then
    reads := reads + 1;
  end;
  if READ_SPARES_TAIL | reads = 0 then
    need := reads + 2;
  else
    need := reads + 1;
  end;
  return !free_empty & free_count >= need & pool_count + reads < POOL;
end;

-- Count the closes that will still push a splice

function splice_reserved(): 0..SPLICE_DEPTH + 3;
var total: 0..SPLICE_DEPTH + 3;
begin
  total := splice_count;
  if stage_read.valid & stage_read.kind = OP_DECIDE then
    total := total + 1;
  end;
  if stage_modify.valid & stage_modify.kind = OP_DECIDE then
    total := total + 1;
  end;
  if stage_write.valid & stage_write.kind = OP_DECIDE then
    total := total + 1;
  end;
  return total;
end;

-- Count the places that hold an entry

function stage_places(stage: stage_t; entry: entry_t): count_t;
begin
  if stage.valid & stage.kind = OP_DECIDE then
    return trace_has(stage.expected, entry);
  end;
  return 0;
end;

function places(entry: entry_t): 0..4 * ENTRIES;
var total: 0..4 * ENTRIES;
begin
  total := 0;
  if entry >= fresh then
    total := total + 1;
  end;
  for i: pool_index_t do
    if i < pool_count then
      if pool[i] = entry then
        total := total + 1;
      end;
    end;
  end;
  total := total + trace_has(free_expected, entry);
  for c: cross_t do
    total := total + trace_has(appended[c], entry);
  end;
  total := total + stage_places(stage_read, entry);
  total := total + stage_places(stage_modify, entry);
  total := total + stage_places(stage_write, entry);
  for i: 0..SPLICE_DEPTH - 1 do
    if i < splice_count then
      total := total + trace_has(splices[i].expected, entry);
    end;
  end;
  if held_valid then
    total := total + trace_has(held.expected, entry);
  end;
  return total;
end;

-- Reset

startstate "reset"
begin
  stream_count := 0;
  undefine stream;
  close_next := 0;

  fresh := 0;
  pool_count := 0;
  undefine pool;
  free_empty := true;
  undefine free_head;
  undefine free_tail;
  free_count := 0;
  prefetch_valid := false;
  read_clear(prefetch_recent);
  read_clear(prefetch_due);
  splice_count := 0;
  undefine splices;

  for c: cross_t do
    list_clear(directory[c]);
    trace_clear(appended[c]);
  end;
  stage_clear(stage_read);
  stage_clear(stage_modify);
  stage_clear(stage_write);
  undefine retired;
  retired.valid := false;

  -- Leave every link unwritten, as after a core reset
  undefine link;

  held_valid := false;
  undefine held;
  walk_active := false;
  undefine walk_cur;
  undefine walk_index;
  walk_wait := 0;
  undefine walk_data;

  trace_clear(free_expected);
end;

-- One clock cycle. The rule parameters are the inputs of the cycle: the
-- ingress offer, the pool entry picked, the trigger decision of a close,
-- and which reader wins the link read port.

ruleset offer: offer_t; pick: pool_index_t; trigger: boolean;
        walk_first: boolean do
rule "cycle"
  (offer = 0 | stream_count < STREAM_DEPTH)
  & (pick = 0 | pick < pool_count)
  & (!trigger | (stage_write.valid & stage_write.kind = OP_DECIDE & !held_valid))
  & (!walk_first | walk_active)
==>
var
  link_start: array [entry_t] of entry_t;
  directory_start: array [cross_t] of list_t;
  read_start: stage_t;
  modify_start: stage_t;
  write_start: stage_t;
  retired_start: retired_t;
  held_start: boolean;
  reserved: 0..SPLICE_DEPTH + 3;
  written: list_t;
  value: list_t;
  next_stage: stage_t;
  decided: list_msg_t;
  decide_out: boolean;
  release_now: boolean;
  allocated: boolean;
  entry: entry_t;
  cross: cross_t;
  prefetch_request: boolean;
  read_addr: entry_t;
  walk_request: boolean;
  grant_walk: boolean;
  grant_prefetch: boolean;
begin
  -- Sample the start of the cycle
  link_start := link;
  directory_start := directory;
  read_start := stage_read;
  modify_start := stage_modify;
  write_start := stage_write;
  retired_start := retired;
  held_start := held_valid;
  reserved := splice_reserved();
  decide_out := false;
  release_now := false;
  undefine decided;
  undefine written;
  undefine read_addr;

  -- Write back the directory slot and the append link
  if write_start.valid then
    if write_start.kind = OP_APPEND then
      written := write_start.result;
    else
      list_clear(written);
      decided.list := write_start.result;
      decided.expected := write_start.expected;
      assert list_matches(decided.list, decided.expected)
        "decided sublist does not match the appends";
      decide_out := true;
    end;
    directory[write_start.cross] := written;
    if write_start.write_valid then
      link[write_start.write.addr] := write_start.write.data;
    end;
    retired.valid := true;
    retired.cross := write_start.cross;
    retired.value := written;
  else
    undefine retired;
    retired.valid := false;
  end;

  -- Modify with forwarding from the operations ahead
  stage_clear(next_stage);
  if modify_start.valid then
    value := modify_start.read;
    if FORWARD_RETIRED & retired_start.valid
       & retired_start.cross = modify_start.cross then
      value := retired_start.value;
    end;
    if write_start.valid & write_start.cross = modify_start.cross then
      value := written;
    end;

    next_stage.valid := true;
    next_stage.kind := modify_start.kind;
    next_stage.cross := modify_start.cross;
    next_stage.write_valid := false;
    if modify_start.kind = OP_APPEND then
      next_stage.entry := modify_start.entry;
      if value.count = 0 then
        next_stage.result.head := modify_start.entry;
        next_stage.result.tail := modify_start.entry;
        next_stage.result.count := 1;
      else
        next_stage.result.head := value.head;
        next_stage.result.tail := modify_start.entry;
        next_stage.result.count := value.count + 1;
        next_stage.write_valid := true;
        next_stage.write.addr := value.tail;
        next_stage.write.data := modify_start.entry;
      end;
    else
      next_stage.expected := modify_start.expected;
      next_stage.result := value;
    end;
  end;
  stage_write := next_stage;

  -- Read the directory slot; the RAM returns old data on a same-cycle write
  stage_clear(next_stage);
  if read_start.valid then
    next_stage.valid := true;
    next_stage.kind := read_start.kind;
    next_stage.cross := read_start.cross;
    if read_start.kind = OP_APPEND then
      next_stage.entry := read_start.entry;
    else
      next_stage.expected := read_start.expected;
    end;
    next_stage.read := directory_start[read_start.cross];
  end;
  stage_modify := next_stage;

  -- Advance the walk
  walk_request := false;
  if walk_wait = 1 then
    walk_cur := walk_data;
    walk_index := walk_index + 1;
    undefine walk_data;
  end;
  if walk_wait > 0 then
    walk_wait := walk_wait - 1;
  end;
  if walk_active & walk_wait = 0 then
    assert held.expected.item[walk_index] = walk_cur
      "walk reads an entry out of append order";
    if walk_index + 1 = held.list.count then
      if reserved < SPLICE_DEPTH then
        assert walk_cur = held.list.tail "walk ends away from the tail";
        release_now := true;
        walk_active := false;
        undefine walk_cur;
        undefine walk_index;
      end;
    else
      walk_request := true;
    end;
  end;

  -- Take the head of the stream
  allocated := false;
  stage_clear(next_stage);
  if stream_count > 0 then
    cross := stream[0].cross;
    if stream[0].kind = STREAM_RECORD then
      if fresh < ENTRIES then
        entry := fresh;
        fresh := fresh + 1;
        allocated := true;
      elsif pool_count > 0 then
        entry := pool[pick];
        pool_remove(pick);
        allocated := true;
      elsif free_empty & splice_count = 0 then
        -- Drop the record so that a close behind it can proceed
        stream_pop();
      end;
      if allocated then
        next_stage.valid := true;
        next_stage.kind := OP_APPEND;
        next_stage.cross := cross;
        next_stage.entry := entry;
        trace_push(appended[cross], entry);
        stream_pop();
      end;
    elsif reserved < SPLICE_DEPTH & !release_now then
      next_stage.valid := true;
      next_stage.kind := OP_DECIDE;
      next_stage.cross := cross;
      next_stage.expected := appended[cross];
      trace_clear(appended[cross]);
      stream_pop();
    end;
  end;
  stage_read := next_stage;

  -- Take the prefetch response and pool the old head
  if prefetch_due.valid then
    if free_empty | prefetch_due.addr != free_head then
      error "prefetch data returns for an entry that is not the head";
    end;
    assert free_expected.len >= 2 & free_expected.item[1] = prefetch_due.data
      "prefetch link disagrees with the free list";
    pool_add(free_head);
    free_head := prefetch_due.data;
    free_count := free_count - 1;
    trace_pop_front(free_expected);
  end;

  -- Request a link read or pop a one-entry list
  -- The request comes from a register that the previous cycle set from the
  -- state it left, as the o_pf_valid flop of tgr_alloc does. Every read
  -- after the first follows the latest response. The bucket takes the
  -- pointer of a read granted in the previous cycle from its decoder and
  -- that of the read answered now from its response register.
  prefetch_request := prefetch_valid;
  if prefetch_request then
    if prefetch_recent.valid then
      read_addr := prefetch_recent.data;
    elsif prefetch_due.valid then
      read_addr := prefetch_due.data;
    else
      read_addr := free_head;
    end;
  elsif !free_empty & !prefetch_recent.valid & pool_count < POOL
        & free_count = 1 & TAIL_JOINS_POOL then
    assert free_expected.len = 1 "single-entry list does not match its trace";
    pool_add(free_head);
    free_empty := true;
    undefine free_head;
    undefine free_tail;
    free_count := 0;
    trace_clear(free_expected);
  end;

  -- Arbitrate the link read port
  grant_walk := walk_request & (walk_first | !prefetch_request);
  grant_prefetch := prefetch_request & !grant_walk;
  prefetch_due := prefetch_recent;
  read_clear(prefetch_recent);
  if grant_prefetch then
    if read_addr = free_tail then
      error "prefetch reads the free-list tail";
    end;
    if isundefined(link_start[read_addr]) then
      error "prefetch reads a link never written";
    end;
    prefetch_recent.valid := true;
    prefetch_recent.addr := read_addr;
    prefetch_recent.data := link_start[read_addr];
  end;
  if grant_walk then
    if isundefined(link_start[walk_cur]) then
      error "walk reads a link never written";
    end;
    walk_wait := 2;
    walk_data := link_start[walk_cur];
  end;

  -- Splice in the same stage, after the pop
  -- A splice that writes a link is taken only while the bucket leaves the
  -- write port free, and a read in this cycle still gets the old word.
  if splice_count > 0 then
    alias message: splices[0] do
      if message.list.count = 0 then
        error "splice of an empty list";
      end;
      if free_empty then
        free_head := message.list.head;
        free_tail := message.list.tail;
        free_count := message.list.count;
        free_empty := false;
        trace_append(free_expected, message.expected);
        splice_pop();
      elsif !(write_start.valid & write_start.write_valid) then
        link[free_tail] := message.list.head;
        free_tail := message.list.tail;
        free_count := free_count + message.list.count;
        trace_append(free_expected, message.expected);
        splice_pop();
      end;
    end;
  end;

  -- Expire the decided crossing and the released row
  if decide_out & decided.list.count > 0 then
    if trigger & !held_start then
      held := decided;
      held_valid := true;
      walk_active := true;
      walk_cur := decided.list.head;
      walk_index := 0;
    else
      splice_push(decided);
    end;
  end;
  if release_now then
    splice_push(held);
    held_valid := false;
    undefine held;
  end;

  -- Accept the ingress offer
  if offer > 0 then
    if offer <= CROSSINGS then
      stream[stream_count].kind := STREAM_RECORD;
      stream[stream_count].cross := offer - 1;
    else
      stream[stream_count].kind := STREAM_CLOSE;
      stream[stream_count].cross := close_next;
      close_next := (close_next + 1) % CROSSINGS;
    end;
    stream_count := stream_count + 1;
  end;

  -- Decide the request of the next cycle from the state left by this one
  prefetch_valid := prefetch_rule();
end;
end;

-- Ownership

invariant "every entry in exactly one place"
  forall e: entry_t do places(e) = 1 end;

-- Free list against its trace, with each link in the RAM
invariant "free list matches its trace"
  (free_empty -> free_expected.len = 0)
  & (!free_empty ->
      (free_expected.len > 0
       & free_count = free_expected.len
       & free_head = free_expected.item[0]
       & free_tail = free_expected.item[free_expected.len - 1]
       & forall i: entry_t do
           i + 1 < free_expected.len ->
             (!isundefined(link[free_expected.item[i]])
              & link[free_expected.item[i]] = free_expected.item[i + 1])
         end));

-- Prefetch reads in flight hold the first list positions, ahead of the tail
invariant "prefetch reads follow the free list"
  (prefetch_due.valid ->
     (free_expected.len >= 2 & prefetch_due.addr = free_expected.item[0]))
  & ((prefetch_recent.valid & !prefetch_due.valid) ->
     (free_expected.len >= 2 & prefetch_recent.addr = free_expected.item[0]))
  & ((prefetch_recent.valid & prefetch_due.valid) ->
     (free_expected.len >= 3 & prefetch_recent.addr = free_expected.item[1]));

-- Registered request against the rule on the present state
invariant "prefetch request matches the list state"
  prefetch_valid = prefetch_rule();

-- Progress

liveness "every record stored and every close decided"
  stream_count = 0 & !stage_read.valid & !stage_modify.valid
  & !stage_write.valid & splice_count = 0
  & !held_valid & !walk_active
  & !prefetch_recent.valid & !prefetch_due.valid
  & forall c: cross_t do directory[c].count = 0 end;
