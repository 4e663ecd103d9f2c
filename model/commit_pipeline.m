-- SIZES
const
  NUM_TAGS:    3;
  NUM_STREAMS: 1;
  MAX_FAILS:   1;   -- failures queued in containment at one time

  -- cycles the hold stays up after the abort broadcast cycle
  HOLD_AFTER_BROADCAST: 1;

type
  tag_t:    0..NUM_TAGS-1;
  stream_t: 0..NUM_STREAMS-1;

  wt_state_e: enum {
    WT_FREE,
    WT_READY,     -- allocated, request not sent
    WT_WAIT,      -- request sent, no completion yet
    WT_CMP        -- completion held, waiting pick
  };

  -- one tracker event per cycle: the response channel carries one completion a cycle
  event_e: enum { EV_NONE, EV_SEND, EV_CMP_OK, EV_CMP_ERR, EV_FAIL };

  tag_rec: record
    state:    wt_state_e;
    stream:   stream_t;
    relaxed:  boolean;
    cmp_ok:   boolean;              -- completion status, valid in WT_CMP
    failed:   boolean;
    aborted:  boolean;
    picked:   boolean;
    row:      array [tag_t] of boolean;
    older:    array [tag_t] of boolean;  -- live writes of the stream allocated before this one
    doomed:   boolean;                   -- an older write of the stream has failed
  end;

  ack_rec: record
    valid:  boolean;
    tag:    tag_t;
    commit: boolean;
  end;

  fail_rec: record
    stream: stream_t;
    tag:    tag_t;
  end;

  fence_rec: record
    valid:   boolean;
    stream:  stream_t;
    err:     boolean;               -- marked by an abort broadcast
    vec:     array [tag_t] of boolean;
    older:   array [tag_t] of boolean;  -- writes of the stream live at the snapshot
    lost:    boolean;                   -- one of them retired without commit
  end;

var
  wr:          array [tag_t] of tag_rec;
  ack_q:       ack_rec;
  fence:       fence_rec;
  fail_queue:  array [0..MAX_FAILS-1] of fail_rec;
  fail_count:  0..MAX_FAILS;
  abort_q:     record valid: boolean; stream: stream_t; tag: tag_t; end;
  post_q:      array [stream_t] of 0..HOLD_AFTER_BROADCAST;
  marked:      array [stream_t] of boolean;  -- front end marks every later burst

  -- derived from the state above at the end of every cycle, to keep rule guards cheap
  pending:     array [stream_t] of boolean;
  ready:       array [tag_t] of boolean;      -- commit or abort candidate unless a failure arrives
  has_free:    boolean;

  drain:       boolean;                       -- environment serves every write until idle

-- WRITE TRACKER VECTORS
function live(t: tag_t): boolean;
begin
  return wr[t].state != WT_FREE;
end;

function cmp_ok_vec(t: tag_t): boolean;
begin
  return wr[t].state = WT_CMP & wr[t].cmp_ok & !wr[t].failed & !wr[t].aborted;
end;

function abort_ack_vec(t: tag_t): boolean;
begin
  return wr[t].state = WT_CMP & (wr[t].failed | wr[t].aborted);
end;

function drop_vec(t: tag_t): boolean;
begin
  return wr[t].state = WT_READY & wr[t].aborted;
end;

function lowest_drop(): tag_t;
begin
  for t: tag_t do
    if drop_vec(t) then return t; endif;
  end;
  error "no write to drop";
end;

function any_drop(): boolean;
begin
  return exists t: tag_t do drop_vec(t) end;
end;

function lowest_free(): tag_t;
begin
  for t: tag_t do
    if wr[t].state = WT_FREE then return t; endif;
  end;
  error "no free tag";
end;

function any_free(): boolean;
begin
  return exists t: tag_t do wr[t].state = WT_FREE end;
end;

-- CONTAINMENT
function failure_pending(s: stream_t): boolean;
begin
  return (exists i: 0..MAX_FAILS-1 do i < fail_count & fail_queue[i].stream = s end)
    | (abort_q.valid & abort_q.stream = s)
    | post_q[s] > 0;
end;

-- COMMIT PICK
function row_clear(t: tag_t): boolean;
begin
  return forall j: tag_t do !(wr[t].row[j] & !wr[j].picked) end;
end;

function commit_candidate(t: tag_t; hold: boolean): boolean;
begin
  return cmp_ok_vec(t) & !wr[t].picked & (wr[t].relaxed | row_clear(t)) & !hold;
end;

function abort_candidate(t: tag_t; hold: boolean): boolean;
begin
  return abort_ack_vec(t) & !wr[t].picked & !hold;
end;

-- The oldest write of its stream that has not been picked.
function oldest_unpicked(t: tag_t): boolean;
begin
  return live(t) & !wr[t].picked
    & forall j: tag_t do !(wr[t].older[j] & !wr[j].picked) end;
end;

procedure derive();
begin
  for s: stream_t do pending[s] := failure_pending(s); end;
  for t: tag_t do
    ready[t] := live(t)
      & (commit_candidate(t, pending[wr[t].stream]) | abort_candidate(t, pending[wr[t].stream]));
  end;
  has_free := any_free();
end;

-- STARTSTATE
procedure clear_tag(t: tag_t);
begin
  wr[t].state := WT_FREE;
  undefine wr[t].stream;
  wr[t].relaxed := false;
  wr[t].cmp_ok := false;
  wr[t].failed := false;
  wr[t].aborted := false;
  wr[t].picked := false;
  for j: tag_t do
    wr[t].row[j] := false;
    wr[t].older[j] := false;
  end;
  wr[t].doomed := false;
end;

procedure clear_fence();
begin
  fence.valid := false;
  undefine fence.stream;
  fence.err := false;
  for j: tag_t do
    fence.vec[j] := false;
    fence.older[j] := false;
  end;
  fence.lost := false;
end;

startstate "reset"
begin
  for t: tag_t do clear_tag(t); end;
  ack_q.valid := false;
  undefine ack_q.tag;
  ack_q.commit := false;
  clear_fence();
  for i: 0..MAX_FAILS-1 do undefine fail_queue[i]; end;
  fail_count := 0;
  abort_q.valid := false;
  undefine abort_q.stream;
  undefine abort_q.tag;
  for s: stream_t do
    post_q[s] := 0;
    marked[s] := false;
  end;
  derive();
  drain := false;
end;

-- FAILURES SEEN THIS CYCLE
-- A completion error for a write that already failed is not a new failure.
function new_failure(event: event_e; event_tag: tag_t): boolean;
begin
  return event = EV_FAIL | (event = EV_CMP_ERR & !wr[event_tag].failed);
end;

-- The hold is registered: a failure holds its stream from the next cycle, when it is in
-- the queue, and never in the cycle it is seen.
function hold(s: stream_t): boolean;
begin
  return pending[s];
end;

-- ONE CLOCK CYCLE
procedure clock(alloc_in: 0..2*NUM_STREAMS; event: event_e; event_tag: tag_t;
                pick_in: 0..NUM_TAGS; fence_in: 0..NUM_STREAMS; broadcast: boolean);
var
  retire:      array [tag_t] of boolean;
  held:        array [stream_t] of boolean;
  pick:        tag_t;
  pick_commit: boolean;
  alloc_tag:   tag_t;
  alloc_stream:  stream_t;
  abort_vec:   array [tag_t] of boolean;
  new_row:     array [tag_t] of boolean;
  drop_tag:    tag_t;
  fail_valid:  boolean;
  snapshot_stream:   stream_t;
  released:    boolean;
begin
  -- retire: registered acknowledge and one drop
  for t: tag_t do retire[t] := false; end;
  if ack_q.valid then
    assert live(ack_q.tag) & wr[ack_q.tag].picked "acknowledge of a tag that was not picked";
    retire[ack_q.tag] := true;
  endif;
  if any_drop() then
    drop_tag := lowest_drop();
    retire[drop_tag] := true;
  endif;

  fail_valid := new_failure(event, event_tag);
  for s: stream_t do held[s] := hold(s); end;

  if pick_in != 0 then
    pick := pick_in - 1;
    pick_commit := cmp_ok_vec(pick);
  endif;

  -- the oldest write of a stream, once ready, is always a candidate
  for t: tag_t do
    if oldest_unpicked(t) & cmp_ok_vec(t) & !held[wr[t].stream] then
      assert ready[t] "oldest ready write of a stream is not a candidate";
    endif;
  end;

  -- abort broadcast from the register
  for j: tag_t do abort_vec[j] := false; end;
  if abort_q.valid then
    for j: tag_t do
      abort_vec[j] := live(j) & !retire[j] & wr[j].row[abort_q.tag] & !wr[j].picked;
    end;
  endif;

  -- CHECKS ON THIS CYCLE
  -- a failure counts from the cycle after it is seen
  if pick_in != 0 & pick_commit then
    assert !wr[pick].doomed "commit after an older write of the stream failed";
    cover "commit picked in the failure cycle of an older write"
      fail_valid & wr[pick].older[event_tag];
  endif;

  -- fence release uses the registered vector
  released := false;
  if fence.valid then
    if fence.err then
      released := true;
    elsif !held[fence.stream] & (forall j: tag_t do !fence.vec[j] end) then
      assert !fence.lost "fenced read released after an older write was aborted";
      for j: tag_t do
        if fence.older[j] then
          assert cmp_ok_vec(j) "fenced read released before an older write completed OK";
        endif;
      end;
      released := true;
    endif;
  endif;

  -- NEXT STATE

  -- fence entry
  if released then
    clear_fence();
  elsif fence.valid then
    for j: tag_t do
      fence.vec[j] := fence.vec[j] & !cmp_ok_vec(j) & !retire[j];
      if retire[j] & fence.older[j] then
        if !(ack_q.valid & ack_q.tag = j & ack_q.commit) then
          fence.lost := true;
        endif;
        fence.older[j] := false;
      endif;
    end;
    if abort_q.valid & abort_q.stream = fence.stream then
      fence.err := true;
    endif;
  endif;
  if fence_in != 0 then
    snapshot_stream := fence_in - 1;
    fence.valid := true;
    fence.stream := snapshot_stream;
    fence.err := false;
    fence.lost := false;
    for j: tag_t do
      fence.vec[j] := live(j) & !retire[j] & wr[j].stream = snapshot_stream
                      & !cmp_ok_vec(j) & !wr[j].picked;
      fence.older[j] := live(j) & !retire[j] & wr[j].stream = snapshot_stream;
    end;
  endif;

  -- tracker events
  if event = EV_SEND then
    wr[event_tag].state := WT_WAIT;
  elsif event = EV_CMP_OK | event = EV_CMP_ERR then
    wr[event_tag].state := WT_CMP;
    wr[event_tag].cmp_ok := event = EV_CMP_OK;
  endif;
  if fail_valid then
    wr[event_tag].failed := true;
    for j: tag_t do
      if live(j) & wr[j].older[event_tag] & wr[j].stream = wr[event_tag].stream then
        wr[j].doomed := true;
      endif;
    end;
  endif;

  -- abort marks registered in the tracker
  for j: tag_t do
    if abort_vec[j] then wr[j].aborted := true; endif;
  end;

  -- pick
  for j: tag_t do
    if wr[j].picked then
      assert retire[j] "picked write did not retire the next cycle";
    endif;
  end;
  if pick_in != 0 then
    cover "one stream commits in back-to-back cycles"
      pick_commit & ack_q.valid & ack_q.commit & wr[ack_q.tag].stream = wr[pick].stream;
    wr[pick].picked := true;
    ack_q.valid := true;
    ack_q.tag := pick;
    ack_q.commit := pick_commit;
  else
    ack_q.valid := false;
    undefine ack_q.tag;
    ack_q.commit := false;
  endif;

  -- new write, its age row built from next-cycle state
  if alloc_in != 0 then
    alloc_tag := lowest_free();
    alloc_stream := (alloc_in - 1) / 2;
    for j: tag_t do
      new_row[j] := live(j) & !retire[j] & wr[j].stream = alloc_stream;
    end;
  endif;

  -- retire clears the column and frees the tag
  for j: tag_t do
    if retire[j] then
      clear_tag(j);
      for i: tag_t do
        wr[i].row[j] := false;
        wr[i].older[j] := false;
      end;
    endif;
  end;
  if alloc_in != 0 then
    wr[alloc_tag].state := WT_READY;
    wr[alloc_tag].stream := alloc_stream;
    wr[alloc_tag].relaxed := (alloc_in - 1) % 2 = 1;
    for j: tag_t do
      wr[alloc_tag].row[j] := new_row[j];
      wr[alloc_tag].older[j] := live(j) & j != alloc_tag & wr[j].stream = alloc_stream;
      if new_row[j] & (wr[j].failed | wr[j].doomed) then
        wr[alloc_tag].doomed := true;
      endif;
    end;
  endif;

  -- containment queue, broadcast register and hold
  for s: stream_t do
    if post_q[s] > 0 then post_q[s] := post_q[s] - 1; endif;
  end;
  if abort_q.valid then
    marked[abort_q.stream] := true;
    post_q[abort_q.stream] := HOLD_AFTER_BROADCAST;
  endif;
  if fail_valid then
    fail_queue[fail_count].stream := wr[event_tag].stream;
    fail_queue[fail_count].tag := event_tag;
    fail_count := fail_count + 1;
  endif;
  if broadcast then
    abort_q.valid := true;
    abort_q.stream := fail_queue[0].stream;
    abort_q.tag := fail_queue[0].tag;
    for i: 0..MAX_FAILS-1 do
      if i + 1 < fail_count then
        fail_queue[i] := fail_queue[i + 1];
      else
        undefine fail_queue[i];
      endif;
    end;
    fail_count := fail_count - 1;
  else
    abort_q.valid := false;
    undefine abort_q.stream;
    undefine abort_q.tag;
  endif;

  derive();
end;

-- FREE-RUNNING CYCLES
-- Inputs: a write op allocated (stream, relaxed), one tracker event, the arbiter's choice
-- among candidates, a strict read taking the fence entry, and whether containment loads
-- its next broadcast this cycle.
ruleset
  alloc_in:   0..2*NUM_STREAMS;
  event:      event_e;
  event_tag:  tag_t;
  pick_in:    0..NUM_TAGS;
  fence_in:   0..NUM_STREAMS;
  broadcast:  boolean
do
  rule "cycle"
    !drain
    & (broadcast -> (fail_count > 0 | event = EV_FAIL | event = EV_CMP_ERR))
    & (event = EV_NONE -> event_tag = 0)
    & (event = EV_SEND -> (wr[event_tag].state = WT_READY & !wr[event_tag].aborted))
    & (event = EV_CMP_OK -> wr[event_tag].state = WT_WAIT)
    & ((event = EV_CMP_ERR | event = EV_FAIL)
       -> (wr[event_tag].state = WT_WAIT & fail_count < MAX_FAILS))
    & (event = EV_FAIL -> !wr[event_tag].failed)
    & ((broadcast & fail_count = 0) -> (event = EV_FAIL | !wr[event_tag].failed))

    -- front end stops a stream's splitting in its broadcast cycle and after
    & (alloc_in != 0
       -> (has_free & !marked[(alloc_in - 1) / 2]
           & !(abort_q.valid & abort_q.stream = (alloc_in - 1) / 2)))
    & (fence_in != 0
       -> (!fence.valid & !marked[fence_in - 1]
           & !(abort_q.valid & abort_q.stream = fence_in - 1)))

    -- no pick is also the cycle where the response credit runs out
    & (pick_in != 0 -> ready[pick_in - 1])
  ==>
  begin
    clock(alloc_in, event, event_tag, pick_in, fence_in, broadcast);
  end;
end;

-- DRAIN
-- From any reachable state the environment may stop allocating and serve every write at
-- once: send, complete OK, grant the credit, broadcast without delay, pick the lowest
-- candidate. These cycles only move state forward, so a drain that cannot finish shows up
-- as a cycle that changes nothing, which the stuttering check reports as a deadlock.
function quiescent(): boolean;
begin
  return (forall t: tag_t do wr[t].state = WT_FREE end)
    & !fence.valid & !ack_q.valid & fail_count = 0 & !abort_q.valid
    & (forall s: stream_t do post_q[s] = 0 end);
end;

rule "start drain"
  !drain
==>
begin
  drain := true;
end;

rule "drain cycle"
  drain & !quiescent()
==>
var event: event_e; event_tag: tag_t; pick_in: 0..NUM_TAGS;
begin
  event := EV_NONE;
  event_tag := 0;
  for t: tag_t do
    if event = EV_NONE & wr[t].state = WT_WAIT then
      event := EV_CMP_OK;
      event_tag := t;
    endif;
  end;
  for t: tag_t do
    if event = EV_NONE & wr[t].state = WT_READY & !wr[t].aborted then
      event := EV_SEND;
      event_tag := t;
    endif;
  end;
  pick_in := 0;
  for t: tag_t do
    if pick_in = 0 & ready[t] then pick_in := t + 1; endif;
  end;
  clock(0, event, event_tag, pick_in, 0, fail_count > 0);
end;

rule "drained"
  drain & quiescent()
==>
begin
  drain := false;
end;

-- INVARIANTS
invariant "age rows point only at live older writes of the stream"
  forall i: tag_t do forall j: tag_t do
    wr[i].row[j] -> (live(i) & live(j) & wr[i].older[j])
  end end;

invariant "fence bits point only at live older writes of the stream"
  forall j: tag_t do
    fence.vec[j] -> (fence.valid & live(j) & fence.older[j] & wr[j].stream = fence.stream)
  end;

invariant "ghost age order is a strict order"
  forall i: tag_t do forall j: tag_t do
    !(wr[i].older[j] & wr[j].older[i]) & !wr[i].older[i]
  end end;

