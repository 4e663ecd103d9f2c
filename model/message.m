-- SIZES AND SCENARIO
const
  NUM_STREAMS:  2;
  NUM_HOMES:    2;
  NUM_LINES:    3;
  NUM_OPS:      5;
  NUM_WR_TAGS:  3;
  READ_TAG:     NUM_WR_TAGS;  -- fabric tag of the one read tracker
  MAX_FAILS:    2;
  MAX_RETRIES:  1;

  -- Home rules under test. With one set to false its wait becomes an assertion, which shows
  -- that the crossing it guards is reachable.
  HOME_WAITS_ON_LINE: true;
  HOME_WAITS_ON_TAG:  true;

  LINE_A: 0;  -- data, home 0
  LINE_F: 1;  -- flag, home 1
  LINE_B: 2;  -- second line of home 0

  FLAG_OP: 2;
  DATA_OP: 1;

type
  stream_t: 0..NUM_STREAMS-1;
  home_t:   0..NUM_HOMES-1;
  line_t:   0..NUM_LINES-1;
  op_t:     1..NUM_OPS;
  op_ref_t:  0..NUM_OPS;       -- 0 is no op, or the initial contents of a line
  tag_t:    0..NUM_WR_TAGS;
  write_tag_t:   0..NUM_WR_TAGS-1;
  count_t:  0..NUM_OPS;
  stamp_t:  0..NUM_OPS;

  op_state_e: enum {
    OP_NEW,        -- not yet accepted or split
    OP_FENCED,     -- strict read waiting on its fence vector
    OP_READY,      -- holds a tag, requests once unblocked
    OP_SENT,       -- request out, waiting grant, retry or read data
    OP_RETRY,      -- on the retry list of its home
    OP_DATA_SENT,  -- waiting completion
    OP_DONE,       -- completion held, waiting pick
    OP_RETIRED
  };

  cmp_e:   enum { CMP_NONE, CMP_OK, CMP_ERR };
  response_e:   enum { RSP_NONE, RSP_RETRY, RSP_CMP_OK, RSP_CMP_ERR };
  ack_e:   enum { ACK_NONE, ACK_COMMIT, ACK_ABORT };
  home_tag_e:  enum { HT_IDLE, HT_GRANTED, HT_BLOCKED };
  observer_e:   enum { OBS_WAIT_FLAG, OBS_READ_DATA, OBS_DONE };

  op_rec: record
    state:     op_state_e;
    tag:       tag_t;
    predecessor:      op_ref_t;      -- same-line predecessor still in flight
    tail:      boolean;      -- newest op of its line in the hazard CAM
    cmp:       cmp_e;
    failed:    boolean;
    aborted:   boolean;      -- marked by an abort broadcast
    fence:     array [op_t] of boolean;
    responses: count_t;      -- AXI responses given
    answered_err:  boolean;
    committed: boolean;
    stamp:     stamp_t;      -- merge order on its line, 0 until merged
  end;

  request_rec: record
    op:       op_ref_t;
    reserved: boolean;
  end;

  line_rec: record
    value:   op_ref_t;
    saved:   op_ref_t;        -- contents to restore on abort
    blocked: boolean;
    blocker: tag_t;
    merges:  stamp_t;
  end;

  home_tag_rec: record
    state: home_tag_e;
    line:  line_t;
  end;

var
  -- bridge
  op:                       array [op_t] of op_rec;
  relaxed_flag:             boolean;
  tag_holder:               array [tag_t] of op_ref_t;
  retry_list:               array [home_t] of array [0..NUM_WR_TAGS] of tag_t;
  retry_len:                array [home_t] of 0..NUM_WR_TAGS+1;
  unmatched:                array [home_t] of 0..MAX_RETRIES;
  contained:                array [stream_t] of boolean;
  fail_queue:               array [stream_t] of array [0..MAX_FAILS-1] of op_ref_t;
  fail_count:               array [stream_t] of 0..MAX_FAILS;

  -- Each channel is a set of per-tag slots with no order, and every message waits an
  -- unbounded time. Credits are left out because no channel ever runs short.

  -- bridge to home
  request_in_flight:        array [tag_t] of request_rec;
  write_data_in_flight:     array [write_tag_t] of op_ref_t;
  ack_in_flight:            array [home_t] of array [write_tag_t] of ack_e;

  -- home to bridge
  grant_in_flight:          array [write_tag_t] of boolean;
  response_in_flight:       array [tag_t] of response_e;
  read_data_in_flight:      array [tag_t] of boolean;
  read_data_value:          op_ref_t;
  credit_grants_in_flight:  array [home_t] of 0..MAX_RETRIES;

  -- homes
  mem:                      array [line_t] of line_rec;
  home_tag:                 array [home_t] of array [write_tag_t] of home_tag_rec;
  reserved:                 array [home_t] of 0..MAX_RETRIES;

  -- budgets and observer
  fails_left:               0..MAX_FAILS;
  retries_left:             0..MAX_RETRIES;
  observer:                 observer_e;

-- SCENARIO TABLE
-- Program order inside a stream is op order.
--   op 1  stream 0  write  line A  data
--   op 2  stream 0  write  line F  flag, strict or relaxed
--   op 3  stream 1  write  line B  can reuse the tag of op 1 at home 0
--   op 4  stream 1  write  line A  meets op 1 on the line
--   op 5  stream 0  read   line A  strict, fenced on ops 1 and 2
function op_stream(o: op_t): stream_t;
begin
  if o = 3 | o = 4 then return 1; else return 0; endif;
end;

function op_line(o: op_t): line_t;
begin
  if o = 2 then return LINE_F;
  elsif o = 3 then return LINE_B;
  else return LINE_A;
  endif;
end;

function op_is_read(o: op_t): boolean;
begin
  return o = NUM_OPS;
end;

function op_relaxed(o: op_t): boolean;
begin
  return o = FLAG_OP & relaxed_flag;
end;

function line_home(l: line_t): home_t;
begin
  if l = LINE_F then return 1; else return 0; endif;
end;

function op_home(o: op_t): home_t;
begin
  return line_home(op_line(o));
end;

-- HELPERS
function older(i: op_t; j: op_t): boolean;
begin
  return op_stream(i) = op_stream(j) & i < j;
end;

function pending(s: stream_t): boolean;
begin
  return fail_count[s] > 0;
end;

function live(o: op_t): boolean;
begin
  return op[o].state != OP_NEW & op[o].state != OP_RETIRED & op[o].state != OP_FENCED;
end;

function cmp_ok(o: op_t): boolean;
begin
  return op[o].cmp = CMP_OK & !op[o].failed & !op[o].aborted;
end;

function free_write_tag_exists(): boolean;
begin
  return exists t: write_tag_t do tag_holder[t] = 0 end;
end;

function lowest_free_write_tag(): write_tag_t;
begin
  for t: write_tag_t do
    if tag_holder[t] = 0 then return t; endif;
  end;
  error "no free write tag";
end;

function stamp_of(v: op_ref_t): stamp_t;
begin
  if v = 0 then return 0; else return op[v].stamp; endif;
end;

function committed_or_init(v: op_ref_t): boolean;
begin
  return v = 0 | op[v].committed;
end;

procedure respond(o: op_t; err: boolean);
begin
  assert op[o].responses = 0 "second AXI response for one transaction";
  op[o].responses := 1;
  op[o].answered_err := err;
end;

-- Take the tail bit of the line and wait on its holder.
procedure hazard_insert(o: op_t);
begin
  op[o].predecessor := 0;
  for p: op_t do
    if p != o & op[p].tail & op_line(p) = op_line(o) then
      op[o].predecessor := p;
      op[p].tail := false;
    endif;
  end;
  op[o].tail := true;
end;

procedure hazard_leave(o: op_t);
begin
  for s: op_t do
    if op[s].predecessor = o then op[s].predecessor := 0; endif;
  end;
  op[o].tail := false;
end;

procedure clear_fences(o: op_t);
begin
  for r: op_t do
    if op[r].state = OP_FENCED then op[r].fence[o] := false; endif;
  end;
end;

procedure free_tag(o: op_t);
begin
  tag_holder[op[o].tag] := 0;
  undefine op[o].tag;
end;

-- Retire a write: the pick has been made or the write was dropped.
procedure retire_write(o: op_t);
begin
  hazard_leave(o);
  clear_fences(o);
  free_tag(o);
  op[o].state := OP_RETIRED;
  op[o].cmp := CMP_NONE;
  op[o].aborted := false;
  op[o].predecessor := 0;
end;

procedure send_request(o: op_t; resend: boolean);
begin
  for p: op_t do
    assert !(p != o & op_line(p) = op_line(o)
             & (op[p].state = OP_SENT | op[p].state = OP_DATA_SENT | op[p].state = OP_DONE))
      "two ops of one line in flight at the homes";
  end;
  assert request_in_flight[op[o].tag].op = 0 "request slot busy";
  request_in_flight[op[o].tag].op := o;
  request_in_flight[op[o].tag].reserved := resend;
  op[o].state := OP_SENT;
end;

-- Failure-pending holds the stream until this failure has had its own broadcast.
procedure fail(o: op_t);
var s: stream_t;
begin
  s := op_stream(o);
  op[o].failed := true;
  fail_queue[s][fail_count[s]] := o;
  fail_count[s] := fail_count[s] + 1;
  contained[s] := true;
end;

-- STARTSTATE
ruleset relaxed: boolean do
  startstate "reset"
  begin
    for o: op_t do
      op[o].state := OP_NEW;
      undefine op[o].tag;
      op[o].predecessor := 0;
      op[o].tail := false;
      op[o].cmp := CMP_NONE;
      op[o].failed := false;
      op[o].aborted := false;
      for p: op_t do op[o].fence[p] := false; end;
      op[o].responses := 0;
      op[o].answered_err := false;
      op[o].committed := false;
      op[o].stamp := 0;
    end;
    relaxed_flag := relaxed;
    for t: tag_t do
      tag_holder[t] := 0;
      request_in_flight[t].op := 0;
      request_in_flight[t].reserved := false;
      response_in_flight[t] := RSP_NONE;
      read_data_in_flight[t] := false;
    end;
    undefine read_data_value;
    for t: write_tag_t do
      write_data_in_flight[t] := 0;
      grant_in_flight[t] := false;
    end;
    for h: home_t do
      for i: 0..NUM_WR_TAGS do undefine retry_list[h][i]; end;
      retry_len[h] := 0;
      unmatched[h] := 0;
      credit_grants_in_flight[h] := 0;
      reserved[h] := 0;
      for t: write_tag_t do
        ack_in_flight[h][t] := ACK_NONE;
        home_tag[h][t].state := HT_IDLE;
        undefine home_tag[h][t].line;
      end;
    end;
    for s: stream_t do
      contained[s] := false;
      for i: 0..MAX_FAILS-1 do fail_queue[s][i] := 0; end;
      fail_count[s] := 0;
    end;
    for l: line_t do
      mem[l].value := 0;
      undefine mem[l].saved;
      mem[l].blocked := false;
      undefine mem[l].blocker;
      mem[l].merges := 0;
    end;
    fails_left := MAX_FAILS;
    retries_left := MAX_RETRIES;
    observer := OBS_WAIT_FLAG;
  end;
end;

-- BRIDGE: ACCEPT AND SPLIT
ruleset o: op_t do
  rule "split write with a tag"
    !op_is_read(o) & op[o].state = OP_NEW
    & (forall p: op_t do older(p, o) -> op[p].state != OP_NEW end)
    & !op[o].aborted & (!contained[op_stream(o)] | pending(op_stream(o)))
    & free_write_tag_exists()
  ==>
  var t: write_tag_t;
  begin
    t := lowest_free_write_tag();
    tag_holder[t] := o;
    op[o].tag := t;
    hazard_insert(o);
    op[o].state := OP_READY;
  end;

  -- A burst accepted while contained, or marked before it was split, takes no tag.
  rule "split write without a tag"
    !op_is_read(o) & op[o].state = OP_NEW
    & (forall p: op_t do older(p, o) -> op[p].state != OP_NEW end)
    & (op[o].aborted | contained[op_stream(o)])
  ==>
  begin
    respond(o, true);
    op[o].state := OP_RETIRED;
    op[o].aborted := false;
  end;

  rule "accept strict read"
    op_is_read(o) & op[o].state = OP_NEW
    & (forall p: op_t do older(p, o) -> op[p].state != OP_NEW end)
  ==>
  begin
    if op[o].aborted | contained[op_stream(o)] then
      respond(o, true);
      op[o].state := OP_RETIRED;
      op[o].aborted := false;
    else
      for p: op_t do
        op[o].fence[p] := !op_is_read(p) & older(p, o) & live(p) & !cmp_ok(p);
      end;
      op[o].state := OP_FENCED;
    endif;
  end;

  rule "release fenced read"
    op[o].state = OP_FENCED & !pending(op_stream(o))
    & (forall p: op_t do !op[o].fence[p] end)
  ==>
  begin
    assert tag_holder[READ_TAG] = 0 "read tag busy";
    tag_holder[READ_TAG] := o;
    op[o].tag := READ_TAG;
    hazard_insert(o);
    op[o].state := OP_READY;
  end;
end;

-- BRIDGE: REQUEST, DATA AND DROP
ruleset o: op_t do
  rule "send request"
    op[o].state = OP_READY & op[o].predecessor = 0 & !op[o].aborted
  ==>
  begin
    send_request(o, false);
  end;

  -- An aborted write that never requested leaves once its predecessor has released it.
  rule "drop aborted write"
    op[o].state = OP_READY & op[o].aborted & op[o].predecessor = 0
  ==>
  begin
    respond(o, true);
    retire_write(o);
  end;

  -- Buffer double-bit error at data send, or a timeout: the write fails before its completion.
  rule "local failure"
    !op_is_read(o) & fails_left > 0 & !op[o].failed
    & (op[o].state = OP_SENT | op[o].state = OP_RETRY | op[o].state = OP_DATA_SENT)
  ==>
  begin
    fails_left := fails_left - 1;
    fail(o);
  end;
end;

-- BRIDGE: COMMIT AND ABORT PICKS
ruleset o: op_t do
  rule "pick commit"
    !op_is_read(o) & op[o].state = OP_DONE & cmp_ok(o) & !pending(op_stream(o))
    & (op_relaxed(o) | forall p: op_t do older(p, o) -> op[p].state = OP_RETIRED end)
  ==>
  var h: home_t;
  begin
    for p: op_t do
      assert !(older(p, o) & op[p].failed) "commit after an older write of the stream failed";
      assert !(older(p, o) & !op_relaxed(o) & op[p].state != OP_RETIRED)
        "strict write committed ahead of an older write of its stream";
    end;
    assert mem[op_line(o)].blocked & mem[op_line(o)].value = o "commit of a write the home has not merged";
    h := op_home(o);
    assert ack_in_flight[h][op[o].tag] = ACK_NONE "acknowledge slot busy";
    ack_in_flight[h][op[o].tag] := ACK_COMMIT;
    op[o].committed := true;
    respond(o, false);
    retire_write(o);
  end;

  rule "pick abort acknowledge"
    !op_is_read(o) & op[o].state = OP_DONE & (op[o].failed | op[o].aborted)
    & !pending(op_stream(o))
  ==>
  var h: home_t;
  begin
    h := op_home(o);
    assert ack_in_flight[h][op[o].tag] = ACK_NONE "acknowledge slot busy";
    ack_in_flight[h][op[o].tag] := ACK_ABORT;
    respond(o, true);
    retire_write(o);
  end;
end;

-- CONTAINMENT: ABORT BROADCAST
ruleset s: stream_t do
  rule "abort broadcast"
    pending(s)
  ==>
  var f: op_t;
  begin
    f := fail_queue[s][0];
    for j: op_t do
      if op_stream(j) = s then
        if !op_is_read(j) & live(j) & older(f, j) then
          op[j].aborted := true;
        elsif op[j].state = OP_NEW then
          op[j].aborted := true;
        elsif op[j].state = OP_FENCED then
          respond(j, true);
          op[j].state := OP_RETIRED;
          for p: op_t do op[j].fence[p] := false; end;
        endif;
      endif;
    end;
    for i: 0..MAX_FAILS-1 do
      if i + 1 < fail_count[s] then
        fail_queue[s][i] := fail_queue[s][i + 1];
      else
        fail_queue[s][i] := 0;
      endif;
    end;
    fail_count[s] := fail_count[s] - 1;
  end;
end;

-- BRIDGE: RECEIVE FROM HOMES
ruleset t: write_tag_t do
  rule "bridge takes data-buffer grant"
    grant_in_flight[t]
  ==>
  var o: op_ref_t;
  begin
    grant_in_flight[t] := false;
    o := tag_holder[t];
    assert o != 0 & op[o].state = OP_SENT "unexpected data-buffer grant";
    assert write_data_in_flight[t] = 0 "data slot busy";
    write_data_in_flight[t] := o;
    op[o].state := OP_DATA_SENT;
  end;
end;

ruleset t: tag_t do
  rule "bridge takes response"
    response_in_flight[t] != RSP_NONE
  ==>
  var o: op_ref_t; h: home_t; response: response_e;
  begin
    response := response_in_flight[t];
    response_in_flight[t] := RSP_NONE;
    o := tag_holder[t];
    assert o != 0 "response for a free tag";
    if response = RSP_RETRY then
      assert op[o].state = OP_SENT "unexpected retry";
      h := op_home(o);
      if unmatched[h] > 0 then
        unmatched[h] := unmatched[h] - 1;
        send_request(o, true);
      else
        retry_list[h][retry_len[h]] := t;
        retry_len[h] := retry_len[h] + 1;
        op[o].state := OP_RETRY;
      endif;
    else
      assert !op_is_read(o) & op[o].state = OP_DATA_SENT "unexpected completion";
      op[o].state := OP_DONE;
      if response = RSP_CMP_OK then
        op[o].cmp := CMP_OK;
        if cmp_ok(o) then clear_fences(o); endif;
      else
        op[o].cmp := CMP_ERR;
        if !op[o].failed then
          assert fails_left < MAX_FAILS "error completion outside the budget";
          fail(o);
        endif;
      endif;
    endif;
  end;
end;

ruleset h: home_t do
  rule "bridge takes credit grant"
    credit_grants_in_flight[h] > 0
  ==>
  var t: tag_t;
  begin
    credit_grants_in_flight[h] := credit_grants_in_flight[h] - 1;
    if retry_len[h] > 0 then
      t := retry_list[h][0];
      for i: 0..NUM_WR_TAGS-1 do
        if i + 1 < retry_len[h] then
          retry_list[h][i] := retry_list[h][i + 1];
        else
          undefine retry_list[h][i];
        endif;
      end;
      undefine retry_list[h][NUM_WR_TAGS];
      retry_len[h] := retry_len[h] - 1;
      assert op[tag_holder[t]].state = OP_RETRY "retry list holds a tag not waiting";
      send_request(tag_holder[t], true);
    else
      assert unmatched[h] < MAX_RETRIES "more credit grants than retries";
      unmatched[h] := unmatched[h] + 1;
    endif;
  end;
end;

rule "bridge takes read data"
  read_data_in_flight[READ_TAG]
==>
var o: op_ref_t; v: op_ref_t;
begin
  read_data_in_flight[READ_TAG] := false;
  v := read_data_value;
  undefine read_data_value;
  o := tag_holder[READ_TAG];
  assert o != 0 & op[o].state = OP_SENT "unexpected read data";
  assert committed_or_init(v) "read returned data that was never committed";
  for p: op_t do
    if !op_is_read(p) & older(p, o) & op_line(p) = op_line(o) then
      assert op[p].committed & stamp_of(v) >= op[p].stamp "strict read missed an older write of its stream";
    endif;
  end;
  respond(o, false);
  hazard_leave(o);
  free_tag(o);
  op[o].state := OP_RETIRED;
  op[o].predecessor := 0;
end;

-- HOMES
ruleset t: tag_t do
  rule "home takes request"
    request_in_flight[t].op != 0
    & (HOME_WAITS_ON_LINE -> !mem[op_line(request_in_flight[t].op)].blocked)
    & (HOME_WAITS_ON_TAG & t != READ_TAG -> home_tag[op_home(request_in_flight[t].op)][t].state = HT_IDLE)
  ==>
  var o: op_t; h: home_t; l: line_t;
  begin
    o := request_in_flight[t].op;
    h := op_home(o);
    l := op_line(o);
    assert !mem[l].blocked "bridge request reached a line the bridge still holds blocked";
    if t != READ_TAG then
      assert home_tag[h][t].state = HT_IDLE "request for a tag the home still holds";
    endif;
    if request_in_flight[t].reserved then
      assert reserved[h] > 0 "resend without a reserved credit";
      reserved[h] := reserved[h] - 1;
    endif;
    request_in_flight[t].op := 0;
    request_in_flight[t].reserved := false;
    if op_is_read(o) then
      read_data_in_flight[t] := true;
      read_data_value := mem[l].value;
    else
      grant_in_flight[t] := true;
      home_tag[h][t].state := HT_GRANTED;
      home_tag[h][t].line := l;
    endif;
  end;

  rule "home refuses request"
    request_in_flight[t].op != 0 & !request_in_flight[t].reserved & retries_left > 0
    & (HOME_WAITS_ON_LINE -> !mem[op_line(request_in_flight[t].op)].blocked)
    & (HOME_WAITS_ON_TAG & t != READ_TAG -> home_tag[op_home(request_in_flight[t].op)][t].state = HT_IDLE)
  ==>
  var h: home_t;
  begin
    h := op_home(request_in_flight[t].op);
    retries_left := retries_left - 1;
    request_in_flight[t].op := 0;
    request_in_flight[t].reserved := false;
    response_in_flight[t] := RSP_RETRY;
    credit_grants_in_flight[h] := credit_grants_in_flight[h] + 1;
    reserved[h] := reserved[h] + 1;
  end;
end;

ruleset t: write_tag_t; ok: boolean do
  rule "home merges data and completes"
    write_data_in_flight[t] != 0 & (ok | fails_left > 0)
  ==>
  var o: op_t; h: home_t; l: line_t;
  begin
    o := write_data_in_flight[t];
    write_data_in_flight[t] := 0;
    h := op_home(o);
    assert home_tag[h][t].state = HT_GRANTED "data without a grant";
    l := home_tag[h][t].line;
    assert !mem[l].blocked "merge into a blocked line";
    mem[l].saved := mem[l].value;
    mem[l].value := o;
    mem[l].blocked := true;
    mem[l].blocker := t;
    mem[l].merges := mem[l].merges + 1;
    op[o].stamp := mem[l].merges;
    home_tag[h][t].state := HT_BLOCKED;
    if ok then
      response_in_flight[t] := RSP_CMP_OK;
    else
      fails_left := fails_left - 1;
      response_in_flight[t] := RSP_CMP_ERR;
    endif;
  end;
end;

ruleset h: home_t; t: write_tag_t do
  rule "home takes acknowledge"
    ack_in_flight[h][t] != ACK_NONE
  ==>
  var l: line_t;
  begin
    assert home_tag[h][t].state = HT_BLOCKED "acknowledge for a tag the home does not hold";
    l := home_tag[h][t].line;
    assert mem[l].blocked & mem[l].blocker = t "acknowledge does not match the blocked line";
    if ack_in_flight[h][t] = ACK_ABORT then
      mem[l].value := mem[l].saved;
    endif;
    undefine mem[l].saved;
    mem[l].blocked := false;
    undefine mem[l].blocker;
    ack_in_flight[h][t] := ACK_NONE;
    home_tag[h][t].state := HT_IDLE;
    undefine home_tag[h][t].line;
  end;
end;

-- CPU OBSERVER
-- Polls the flag, then reads the data line behind it. Blocked lines make it wait.
rule "observer sees flag"
  observer = OBS_WAIT_FLAG & !relaxed_flag
  & !mem[LINE_F].blocked & mem[LINE_F].value = FLAG_OP
==>
begin
  observer := OBS_READ_DATA;
end;

rule "observer reads data"
  observer = OBS_READ_DATA & !mem[LINE_A].blocked
==>
var v: op_ref_t;
begin
  v := mem[LINE_A].value;
  assert v != 0 & (v = DATA_OP | stamp_of(v) > op[DATA_OP].stamp) "flag seen over stale data";
  observer := OBS_DONE;
end;

-- QUIESCENCE
function quiescent(): boolean;
begin
  return (forall o: op_t do op[o].state = OP_RETIRED end)
    & (forall t: tag_t do request_in_flight[t].op = 0 & response_in_flight[t] = RSP_NONE & !read_data_in_flight[t] end)
    & (forall t: write_tag_t do write_data_in_flight[t] = 0 & !grant_in_flight[t] end)
    & (forall h: home_t do
         reserved[h] = 0 & credit_grants_in_flight[h] = 0 & unmatched[h] = 0
         & retry_len[h] = 0
         & (forall t: write_tag_t do ack_in_flight[h][t] = ACK_NONE & home_tag[h][t].state = HT_IDLE end)
       end)
    & (forall l: line_t do !mem[l].blocked end)
    & (forall s: stream_t do !pending(s) end);
end;

rule "idle"
  quiescent()
==>
begin
  for o: op_t do
    assert op[o].responses = 1 "transaction finished without an AXI response";
  end;
end;

-- INVARIANTS
invariant "only committed data is readable"
  forall l: line_t do
    (!mem[l].blocked -> committed_or_init(mem[l].value))
    & (mem[l].blocked -> committed_or_init(mem[l].saved))
  end;

invariant "a committed write is never rolled back"
  forall o: op_t do
    (!op_is_read(o) & op[o].committed) ->
      (stamp_of(mem[op_line(o)].value) >= op[o].stamp
       & (mem[op_line(o)].blocked & mem[op_line(o)].value != o
          -> stamp_of(mem[op_line(o)].saved) >= op[o].stamp))
  end;

-- REACHABILITY
-- Each cover must be hit, so a check that passes is not vacuous.
cover "observer checks data behind a strict flag"
  observer = OBS_DONE;

cover "relaxed flag commits ahead of its data"
  relaxed_flag & op[FLAG_OP].committed & op[DATA_OP].state != OP_RETIRED;

cover "strict read returns data"
  op[NUM_OPS].responses = 1 & !op[NUM_OPS].answered_err;

cover "strict read in the fence queue meets a failure"
  op[NUM_OPS].state = OP_FENCED & pending(op_stream(NUM_OPS));

cover "aborted write is dropped before its request"
  exists o: op_t do op[o].state = OP_READY & op[o].aborted & op[o].predecessor = 0 end;

cover "issued write acknowledges abort"
  exists o: op_t do op[o].state = OP_DONE & op[o].aborted end;

cover "credit grant arrives ahead of its retry"
  exists h: home_t do unmatched[h] > 0 end;

cover "request waits on a line the bridge holds blocked"
  exists t: tag_t do request_in_flight[t].op != 0 & mem[op_line(request_in_flight[t].op)].blocked end;

cover "strict read request waits on a blocked line"
  request_in_flight[READ_TAG].op != 0 & mem[op_line(request_in_flight[READ_TAG].op)].blocked;

cover "request waits on a tag the home still holds"
  exists t: write_tag_t do
    request_in_flight[t].op != 0 & home_tag[op_home(request_in_flight[t].op)][t].state != HT_IDLE
  end;

cover "failure after every successor has completed"
  op[DATA_OP].failed & pending(0) & op[FLAG_OP].state = OP_DONE;

cover "retried write older than a successor holding its completion"
  op[DATA_OP].state = OP_RETRY & op[FLAG_OP].state = OP_DONE;

cover "two failures queued in one stream"
  exists s: stream_t do fail_count[s] = MAX_FAILS end;
