-- SIZES AND SCENARIO
const
  -- 1: one line, 1 write tag, bridge writes, reads and writes again
  -- 2: two lines in the one-way set, 2 write tags, the victim case
  -- 3: two lines in the one-way set, 1 write tag, read and write refusals together
  SCENARIO:        2;

  NUM_AGENTS:      2;
  NUM_LINES:       (SCENARIO = 1) ? 1 : 2;
  NUM_WR_TAGS:     (SCENARIO = 2) ? 2 : 1;
  NUM_OPS:         (SCENARIO = 2) ? 2 : 3;
  SHARED_TRACKERS: 1;
  SF_WAYS:         1;

  CPU_REQUESTS:    (SCENARIO = 1) ? 3 : 2;   -- requests of both agents together
  STORES:          1;
  ABORTS:          1;
  LINK_RESETS:     (SCENARIO = 1) ? 1 : 0;

  CAP:             4;     -- messages one channel holds in the model

  -- Home rules under test. With one set to false the model must find the case it guards.
  VICTIM_SKIPS_BUSY_LINE: true;
  HOME_WAITS_ON_AGENT_TAG: true;
  IO_GRANTS_IN_REFUSAL_ORDER: true;

  IO_PORT:    NUM_AGENTS;
  NUM_PORTS:  NUM_AGENTS + 1;
  READ_TAG:   NUM_WR_TAGS;

  -- tracker identities
  IO_READ_TXN:  NUM_AGENTS * NUM_LINES;
  IO_WRITE_TXN: IO_READ_TXN + 1;
  EVICT_TXN:    IO_WRITE_TXN + NUM_WR_TAGS;
  NUM_TXNS:     EVICT_TXN + 1;

  BAD:        STORES + NUM_OPS + 1;    -- a merge over stale data

type
  agent_t:  0..NUM_AGENTS-1;
  port_t:   0..NUM_PORTS-1;
  pool_t:   0..NUM_PORTS;              -- 0 shared, 1 + p reserve of port p
  line_t:   0..NUM_LINES-1;
  way_t:    0..SF_WAYS-1;
  op_t:     1..NUM_OPS;
  op_ref_t: 0..NUM_OPS;
  io_tag_t: 0..NUM_WR_TAGS;
  wr_tag_t: 0..NUM_WR_TAGS-1;
  txn_t:    0..NUM_TXNS-1;
  value_t:  0..BAD;

  cache_e: enum { C_I, C_S, C_UC, C_UD };
  req_e:   enum { R_NONE, R_RS, R_RU, R_CU, R_WB, R_EV };

  chan_e: enum {
    RX_REQ,      -- agent request, bridge write lane
    RX_REQ_RD,   -- bridge read lane
    RX_RSP,
    RX_DAT,
    TX_REQ,
    TX_RSP,
    TX_DAT
  };

  msg_e: enum {
    M_READ_SHARED, M_READ_UNIQUE, M_CLEAN_UNIQUE, M_WRITE_BACK, M_EVICT,
    M_SNP_RSP, M_COMP_ACK, M_SNP_DATA, M_WB_DATA,
    M_IO_READ, M_IO_WRITE, M_IO_ACK, M_IO_DATA,
    M_SNP_SHARED, M_SNP_UNIQUE, M_SNP_ONCE, M_GRANT, M_CREDIT_GRANT,
    M_COMP, M_RETRY, M_DATA
  };

  msg_rec: record
    kind:    msg_e;
    line:    line_t;     -- a caching agent's tag is its line
    tag:     io_tag_t;   -- bridge tag
    txn:     txn_t;      -- snoops and their answers name the home tracker
    resend:  boolean;
    commit:  boolean;
    state:   cache_e;    -- snoop response: state left in; data: state granted
    follows: boolean;    -- snoop response: data follows
    value:   value_t;
  end;

  fifo_rec: record
    len:  0..CAP;
    slot: array [0..CAP-1] of msg_rec;
  end;

  agent_line_rec: record
    cache: cache_e;
    value: value_t;
    req:   req_e;
  end;

  agent_rec: record
    line:      array [line_t] of agent_line_rec;
    refusals:  array [0..NUM_LINES-1] of line_t;
    refused:   0..NUM_LINES;
    unmatched: 0..NUM_LINES;
  end;

  op_state_e: enum {
    OP_NEW,
    OP_READY,     -- holds a tag, waits for older ops of its line
    OP_SENT,
    OP_REFUSED,   -- on the refusal list
    OP_DATA,      -- data sent, waits for the completion
    OP_DONE,      -- completion in, waits for its acknowledge
    OP_RETIRED
  };

  op_rec: record
    state: op_state_e;
    tag:   io_tag_t;
  end;

  kind_e: enum { K_RS, K_RU, K_CU, K_WB, K_EV, K_IO_READ, K_IO_WRITE, K_EVICT };

  txn_rec: record
    busy:       boolean;
    kind:       kind_e;
    line:       line_t;
    tag:        io_tag_t;
    pool:       pool_t;
    queued:     boolean;    -- behind another transaction of its line
    started:    boolean;    -- past lookup and decide
    victim:     boolean;    -- waits for the eviction of its victim
    holds_way:  boolean;
    snoop:      array [agent_t] of boolean;   -- response outstanding
    snoop_data: array [agent_t] of boolean;   -- data outstanding
    data_early: array [agent_t] of boolean;   -- data in ahead of its response
    kept:       array [agent_t] of boolean;   -- not snooped, or answered S
    holder:     boolean;    -- requester in the presence vector at lookup
    data:       value_t;    -- data buffer, old line of a bridge write
    dirty:      boolean;
    has_new:    boolean;    -- bridge write data in
    answered:   boolean;
    wait_ack:   boolean;
    acked:      boolean;
    wait_b:     boolean;
    mem_value:  value_t;
    mem_merge:  boolean;    -- memory merges the new bytes over its own contents
    expect:     value_t;    -- bridge read: value at its point of serialization
    abandoned:  boolean;    -- bridge transaction dropped by a link reset
  end;

  way_rec: record
    valid:    boolean;
    line:     line_t;
    presence: array [agent_t] of boolean;
    unique:   boolean;
    held:     boolean;
  end;

  chain_rec: record
    len:  0..NUM_TXNS;
    slot: array [0..NUM_TXNS-1] of txn_t;
  end;

var
  chan:              array [port_t] of array [chan_e] of fifo_rec;

  -- agents
  agent:             array [agent_t] of agent_rec;
  requests_left:     0..CPU_REQUESTS;
  stores_left:       0..STORES;

  -- bridge
  op:                array [op_t] of op_rec;
  tag_holder:        array [io_tag_t] of op_ref_t;
  io_refusals:       array [0..NUM_WR_TAGS] of io_tag_t;
  io_refused:        0..NUM_WR_TAGS+1;
  io_unmatched:      0..NUM_WR_TAGS+1;
  failed_op:         op_ref_t;
  aborts_left:       0..ABORTS;
  link_resets_left:  0..LINK_RESETS;
  link_down:         boolean;

  -- home
  txn:               array [txn_t] of txn_rec;
  chain:             array [line_t] of chain_rec;
  way:               array [way_t] of way_rec;
  mem:               array [line_t] of value_t;
  shared_free:       0..SHARED_TRACKERS;
  reserve_free:      array [port_t] of boolean;
  granted:           array [port_t] of array [pool_t] of 0..NUM_TXNS;
  refusal_queue:     array [0..NUM_TXNS-1] of port_t;
  refusal_len:       0..NUM_TXNS;
  wt_free:           0..NUM_WR_TAGS;
  wt_waiting:        0..NUM_WR_TAGS+1;
  wt_granted:        0..NUM_WR_TAGS+1;
  io_grant_order:    array [0..NUM_WR_TAGS+1] of boolean;   -- refusals of the I/O port, true for a write
  io_grant_len:      0..NUM_WR_TAGS+2;
  io_ready_read:     0..NUM_TXNS;       -- trackers reserved for the bridge, grant not yet sent
  io_ready_write:    0..NUM_WR_TAGS+1;

  -- last committed value of each line
  latest:            array [line_t] of value_t;

-- SCENARIO TABLE
--   scenario 1: op 1 write X, op 2 read X, op 3 write X (reuses tag 0)
--   scenario 2: op 1 write Y, op 2 write V, both strict
--   scenario 3: op 1 write Y, op 2 write V (reuses tag 0), op 3 read Y
function op_is_read(o: op_t): boolean;
begin
  if SCENARIO = 1 then return o = 2;
  elsif SCENARIO = 3 then return o = 3;
  else return false;
  endif;
end;

function op_line(o: op_t): line_t;
begin
  if SCENARIO = 1 then return 0;
  elsif o = 2 then return NUM_LINES - 1;
  else return 0;
  endif;
end;

-- CHANNELS
procedure send(p: port_t; c: chan_e; m: msg_rec);
begin
  assert chan[p][c].len < CAP "channel full, raise CAP";
  chan[p][c].slot[chan[p][c].len] := m;
  chan[p][c].len := chan[p][c].len + 1;
end;

procedure pop(p: port_t; c: chan_e);
begin
  for i: 0..CAP-2 do
    if i + 1 < chan[p][c].len then
      chan[p][c].slot[i] := chan[p][c].slot[i + 1];
    endif;
  end;
  chan[p][c].len := chan[p][c].len - 1;
  undefine chan[p][c].slot[chan[p][c].len];
end;

procedure clear_chan(p: port_t; c: chan_e);
begin
  chan[p][c].len := 0;
  undefine chan[p][c].slot;
end;

function blank(k: msg_e): msg_rec;
var m: msg_rec;
begin
  undefine m;
  m.kind := k;
  return m;
end;

function chan_empty(): boolean;
begin
  return forall p: port_t do forall c: chan_e do chan[p][c].len = 0 end end;
end;

-- TRACKER IDENTITIES
function cpu_txn(a: agent_t; l: line_t): txn_t;
begin
  return a * NUM_LINES + l;
end;

function txn_agent(t: txn_t): agent_t;
begin
  return t / NUM_LINES;
end;

function txn_port(t: txn_t): port_t;
begin
  if t < IO_READ_TXN then return txn_agent(t); else return IO_PORT; endif;
end;

function is_io(t: txn_t): boolean;
begin
  return t >= IO_READ_TXN & t < EVICT_TXN;
end;

function is_cpu(t: txn_t): boolean;
begin
  return t < IO_READ_TXN;
end;

-- SNOOP FILTER
function way_of(l: line_t): 0..SF_WAYS;   -- SF_WAYS when the line has no entry
begin
  for w: way_t do
    if way[w].valid & way[w].line = l then return w; endif;
  end;
  return SF_WAYS;
end;

function presence(l: line_t; a: agent_t): boolean;
var w: 0..SF_WAYS;
begin
  w := way_of(l);
  return w < SF_WAYS & way[w].presence[a];
end;

function unique_owner(l: line_t): 0..NUM_AGENTS;   -- NUM_AGENTS when none
var w: 0..SF_WAYS;
begin
  w := way_of(l);
  if w < SF_WAYS & way[w].unique then
    for a: agent_t do
      if way[w].presence[a] then return a; endif;
    end;
  endif;
  return NUM_AGENTS;
end;

procedure clear_way(w: way_t);
begin
  way[w].valid := false;
  undefine way[w].line;
  for a: agent_t do way[w].presence[a] := false; end;
  way[w].unique := false;
end;

-- Drop an agent from the entry and free the entry when nobody is left.
procedure remove_presence(l: line_t; a: agent_t);
var w: 0..SF_WAYS;
begin
  w := way_of(l);
  if w < SF_WAYS then
    way[w].presence[a] := false;
    way[w].unique := false;
    if forall b: agent_t do !way[w].presence[b] end then
      clear_way(w);
    endif;
  endif;
end;

-- HAZARD CHAINS
procedure chain_append(l: line_t; t: txn_t);
begin
  chain[l].slot[chain[l].len] := t;
  chain[l].len := chain[l].len + 1;
end;

function chain_head(l: line_t; t: txn_t): boolean;
begin
  return chain[l].len > 0 & chain[l].slot[0] = t;
end;

procedure chain_remove(l: line_t; t: txn_t);
var j: 0..NUM_TXNS;
begin
  j := 0;
  for i: 0..NUM_TXNS-1 do
    if i < chain[l].len & chain[l].slot[i] != t then
      chain[l].slot[j] := chain[l].slot[i];
      j := j + 1;
    endif;
  end;
  assert j + 1 = chain[l].len "transaction not in its chain";
  chain[l].len := j;
  undefine chain[l].slot[j];
end;

-- TRACKER POOLS
procedure credit_grant(p: port_t);
begin
  send(p, TX_REQ, blank(M_CREDIT_GRANT));
end;

-- The bridge resends the head of one refusal list for reads and writes alike, so its
-- grants leave in the order of its refusals, each once its pool has a tracker for it.
procedure io_send_grants();
var ready: boolean;
begin
  ready := true;
  while ready & io_grant_len > 0 do
    if io_grant_order[0] then ready := io_ready_write > 0; else ready := io_ready_read > 0; endif;
    if ready then
      if io_grant_order[0] then
        io_ready_write := io_ready_write - 1;
      else
        io_ready_read := io_ready_read - 1;
      endif;
      for i: 0..NUM_WR_TAGS do
        if i + 1 < io_grant_len then io_grant_order[i] := io_grant_order[i + 1]; endif;
      end;
      io_grant_len := io_grant_len - 1;
      undefine io_grant_order[io_grant_len];
      credit_grant(IO_PORT);
    endif;
  end;
end;

procedure io_grant_push(is_write: boolean);
begin
  if IO_GRANTS_IN_REFUSAL_ORDER then
    io_grant_order[io_grant_len] := is_write;
    io_grant_len := io_grant_len + 1;
  endif;
end;

procedure grant_reserved(p: port_t; x: pool_t);
begin
  granted[p][x] := granted[p][x] + 1;
  if p = IO_PORT & IO_GRANTS_IN_REFUSAL_ORDER then
    io_ready_read := io_ready_read + 1;
    io_send_grants();
  else
    credit_grant(p);
  endif;
end;

procedure refusal_pop();
begin
  for i: 0..NUM_TXNS-2 do
    if i + 1 < refusal_len then refusal_queue[i] := refusal_queue[i + 1]; endif;
  end;
  refusal_len := refusal_len - 1;
  undefine refusal_queue[refusal_len];
end;

-- A freed home tracker goes to the oldest refusal, else back to its own pool.
procedure home_tracker_free(x: pool_t);
var q: port_t;
begin
  if refusal_len > 0 then
    q := refusal_queue[0];
    refusal_pop();
    grant_reserved(q, x);
  elsif x = 0 then
    shared_free := shared_free + 1;
  else
    reserve_free[x - 1] := true;
  endif;
end;

procedure write_tracker_free();
begin
  if wt_waiting > 0 then
    wt_waiting := wt_waiting - 1;
    wt_granted := wt_granted + 1;
    if IO_GRANTS_IN_REFUSAL_ORDER then
      io_ready_write := io_ready_write + 1;
      io_send_grants();
    else
      credit_grant(IO_PORT);
    endif;
  else
    wt_free := wt_free + 1;
  endif;
end;

-- A refusal takes the port's reserve when it is free and is granted at once.
procedure refuse_home(p: port_t);
begin
  if p = IO_PORT then io_grant_push(false); endif;
  if reserve_free[p] then
    reserve_free[p] := false;
    grant_reserved(p, 1 + p);
  else
    refusal_queue[refusal_len] := p;
    refusal_len := refusal_len + 1;
  endif;
end;

function take_granted(p: port_t): pool_t;
begin
  for x: pool_t do
    if granted[p][x] > 0 then return x; endif;
  end;
  error "resend without a tracker reserved for it";
end;

-- TRANSACTIONS
procedure clear_txn(t: txn_t);
begin
  undefine txn[t];
  txn[t].busy := false;
end;

procedure open_txn(t: txn_t; k: kind_e; l: line_t);
begin
  assert !txn[t].busy "second transaction on one tracker";
  undefine txn[t];
  txn[t].busy := true;
  txn[t].kind := k;
  txn[t].line := l;
  txn[t].queued := false;
  txn[t].started := false;
  txn[t].victim := false;
  txn[t].holds_way := false;
  for a: agent_t do
    txn[t].snoop[a] := false;
    txn[t].snoop_data[a] := false;
    txn[t].data_early[a] := false;
    txn[t].kept[a] := true;
  end;
  txn[t].holder := false;
  txn[t].dirty := false;
  txn[t].has_new := false;
  txn[t].answered := false;
  txn[t].wait_ack := false;
  txn[t].acked := false;
  txn[t].wait_b := false;
  txn[t].mem_merge := false;
  txn[t].abandoned := false;
end;

function snoops_done(t: txn_t): boolean;
begin
  return forall a: agent_t do !txn[t].snoop[a] & !txn[t].snoop_data[a] end;
end;

procedure snoop(t: txn_t; a: agent_t; k: msg_e);
var m: msg_rec;
begin
  m := blank(k);
  m.line := txn[t].line;
  m.txn := t;
  send(a, TX_REQ, m);
  txn[t].snoop[a] := true;
end;

procedure memory_write(t: txn_t; v: value_t; merge: boolean);
begin
  txn[t].wait_b := true;
  txn[t].mem_value := v;
  txn[t].mem_merge := merge;
end;

procedure answer_agent(t: txn_t; k: msg_e; st: cache_e; v: value_t);
var m: msg_rec;
begin
  m := blank(k);
  m.line := txn[t].line;
  if k = M_DATA then
    m.state := st;
    m.value := v;
    send(txn_agent(t), TX_DAT, m);
  elsif k = M_GRANT then
    send(txn_agent(t), TX_REQ, m);
  else
    send(txn_agent(t), TX_RSP, m);
  endif;
end;

procedure io_response(k: msg_e; tag: io_tag_t);
var m: msg_rec;
begin
  m := blank(k);
  m.tag := tag;
  send(IO_PORT, TX_RSP, m);
end;

procedure free_tracker(t: txn_t);
var k: kind_e; x: pool_t;
begin
  k := txn[t].kind;
  if k = K_IO_WRITE then
    clear_txn(t);
    write_tracker_free();
  elsif k = K_EVICT then
    clear_txn(t);
  else
    x := txn[t].pool;
    clear_txn(t);
    home_tracker_free(x);
  endif;
end;

-- Release the line to the next waiter and free the tracker.
procedure finish(t: txn_t);
var l: line_t;
begin
  l := txn[t].line;
  assert chain_head(l, t) "finishing transaction does not hold its line";
  assert !txn[t].holds_way "finishing transaction still holds a way";
  chain_remove(l, t);
  free_tracker(t);
  if chain[l].len > 0 then txn[chain[l].slot[0]].queued := false; endif;
end;

function needs_new_entry(t: txn_t): boolean;
begin
  return (txn[t].kind = K_RS | txn[t].kind = K_RU | txn[t].kind = K_CU)
         & !txn[t].holds_way & way_of(txn[t].line) = SF_WAYS;
end;

-- A new entry takes an invalid way nobody holds, or the victim: a way nobody holds
-- whose line has no transaction, while the eviction tracker is free.
function free_way_exists(): boolean;
begin
  return exists w: way_t do !way[w].valid & !way[w].held end;
end;

function victim_ok(w: way_t): boolean;
begin
  return way[w].valid & !way[w].held & !txn[EVICT_TXN].busy
         & (VICTIM_SKIPS_BUSY_LINE -> chain[way[w].line].len = 0);
end;

function way_available(): boolean;
begin
  return free_way_exists() | exists w: way_t do victim_ok(w) end;
end;

-- Whether the transaction at the head of its chain can pass the pipeline now.
function can_start(t: txn_t): boolean;
begin
  return txn[t].busy & !txn[t].queued & !txn[t].started & !txn[t].victim
         & (needs_new_entry(t) -> way_available());
end;

procedure take_way(t: txn_t);
var done: boolean; v: line_t;
begin
  done := false;
  for w: way_t do
    if !done & !way[w].valid & !way[w].held then
      way[w].held := true;
      txn[t].holds_way := true;
      done := true;
    endif;
  end;
  for w: way_t do
    if !done & victim_ok(w) then
      way[w].held := true;
      txn[t].holds_way := true;
      txn[t].victim := true;
      done := true;
      v := way[w].line;
      open_txn(EVICT_TXN, K_EVICT, v);
      chain_append(v, EVICT_TXN);
      txn[EVICT_TXN].queued := chain[v].len > 1;
    endif;
  end;
  assert done "no way although one was available";
end;

-- Give the line to the next waiter and go behind it.
procedure rotate(t: txn_t);
var l: line_t;
begin
  l := txn[t].line;
  chain_remove(l, t);
  chain_append(l, t);
  txn[t].queued := true;
  txn[chain[l].slot[0]].queued := false;
end;

-- Lookup and decide: send the snoops of the flow.
procedure start(t: txn_t);
var l: line_t; a: agent_t; o: 0..NUM_AGENTS; w: 0..SF_WAYS;
begin
  l := txn[t].line;
  txn[t].started := true;
  w := way_of(l);
  if is_cpu(t) then
    a := txn_agent(t);
    txn[t].holder := presence(l, a);
  endif;
  switch txn[t].kind
  case K_RS:
    assert !txn[t].holder "ReadShared from a holder";
    o := unique_owner(l);
    if o < NUM_AGENTS then snoop(t, o, M_SNP_SHARED); endif;
  case K_RU, K_CU:
    if w < SF_WAYS then
      for b: agent_t do
        if b != a & way[w].presence[b] then snoop(t, b, M_SNP_UNIQUE); endif;
      end;
    endif;
  case K_WB:
    if txn[t].holder then
      remove_presence(l, a);
      answer_agent(t, M_GRANT, C_I, 0);
    endif;
  case K_EV:
    if txn[t].holder then remove_presence(l, a); endif;
  case K_IO_READ:
    o := unique_owner(l);
    if o < NUM_AGENTS then snoop(t, o, M_SNP_ONCE); else txn[t].expect := latest[l]; endif;
  case K_IO_WRITE, K_EVICT:
    if w < SF_WAYS then
      for b: agent_t do
        if way[w].presence[b] then snoop(t, b, M_SNP_UNIQUE); endif;
      end;
    endif;
  endswitch;
end;

-- Take every step the transaction can take now, then those of the line's next waiter.
procedure advance(t: txn_t);
var l: line_t; a: agent_t; st: cache_e; w: 0..SF_WAYS; v: value_t; requester: txn_t;
    found: boolean; next: txn_t; done: boolean;
begin
  if !txn[t].busy | txn[t].queued then return; endif;
  l := txn[t].line;
  if !txn[t].started then
    if needs_new_entry(t) then
      if !way_available() then
        -- the next waiter takes the line, and whoever is left at the head retries later
        if chain[l].len > 1 then
          rotate(t);
          next := chain[l].slot[0];
          if can_start(next) then advance(next); endif;
        endif;
        return;
      endif;
      take_way(t);
      if txn[EVICT_TXN].busy & !txn[EVICT_TXN].queued & !txn[EVICT_TXN].started then
        advance(EVICT_TXN);
      endif;
    endif;
    if txn[t].victim then return; endif;
    start(t);
  endif;
  if txn[t].victim | !snoops_done(t) then return; endif;

  done := false;
  switch txn[t].kind
  case K_RS, K_RU, K_CU:
    a := txn_agent(t);
    if !txn[t].answered then
      w := way_of(l);
      if w = SF_WAYS then
        -- the held way becomes the new entry
        for i: way_t do
          if way[i].held & !way[i].valid then w := i; endif;
        end;
        assert w < SF_WAYS & txn[t].holds_way "no way for a new entry";
        way[w].valid := true;
        way[w].line := l;
        way[w].held := false;
        txn[t].holds_way := false;
        for b: agent_t do way[w].presence[b] := false; end;
        way[w].unique := false;
        st := C_UC;
      else
        st := C_S;
      endif;
      if txn[t].kind = K_RS then
        for b: agent_t do
          way[w].presence[b] := way[w].presence[b] & txn[t].kept[b];
        end;
        way[w].presence[a] := true;
        way[w].unique := st = C_UC;
        if txn[t].dirty then memory_write(t, txn[t].data, false); endif;
      else
        for b: agent_t do way[w].presence[b] := b = a; end;
        way[w].unique := true;
        if txn[t].dirty then st := C_UD; else st := C_UC; endif;
      endif;
      if txn[t].kind = K_CU & txn[t].holder then
        assert !txn[t].dirty "dirty snoop data for a CleanUnique from a holder";
        answer_agent(t, M_COMP, C_UC, 0);
      else
        if txn[t].dirty then v := txn[t].data; else v := mem[l]; endif;
        answer_agent(t, M_DATA, st, v);
      endif;
      txn[t].answered := true;
      txn[t].wait_ack := true;
    endif;
    done := !txn[t].wait_ack & !txn[t].wait_b;

  case K_WB:
    if !txn[t].answered & (!txn[t].holder | (txn[t].has_new & !txn[t].wait_b)) then
      answer_agent(t, M_COMP, C_I, 0);
      txn[t].answered := true;
    endif;
    done := txn[t].answered;

  case K_EV:
    answer_agent(t, M_COMP, C_I, 0);
    done := true;

  case K_IO_READ:
    if !txn[t].abandoned then
      if txn[t].dirty then v := txn[t].data; else v := mem[l]; endif;
      assert v = txn[t].expect "bridge read returned a value other than the last committed one";
      send(IO_PORT, TX_DAT, blank(M_DATA));
      chan[IO_PORT][TX_DAT].slot[chan[IO_PORT][TX_DAT].len - 1].tag := txn[t].tag;
    endif;
    done := true;

  case K_IO_WRITE:
    if !txn[t].answered then
      w := way_of(l);
      if w < SF_WAYS then clear_way(w); endif;
    endif;
    if !txn[t].answered & txn[t].has_new & !txn[t].abandoned then
      io_response(M_COMP, txn[t].tag);
      txn[t].answered := true;
      txn[t].wait_ack := true;
    endif;
    if txn[t].abandoned & !txn[t].acked then
      -- rolled back as an abort would roll it back
      txn[t].answered := true;
      txn[t].wait_ack := false;
      txn[t].acked := true;
      if txn[t].dirty then memory_write(t, txn[t].data, false); endif;
    endif;
    done := txn[t].acked & !txn[t].wait_b;

  case K_EVICT:
    if !txn[t].answered then
      txn[t].answered := true;
      w := way_of(l);
      if w < SF_WAYS then
        -- invalid but still held by the requester, so a new request for the victim misses
        way[w].valid := false;
        undefine way[w].line;
        for b: agent_t do way[w].presence[b] := false; end;
        way[w].unique := false;
      endif;
      if txn[t].dirty then memory_write(t, txn[t].data, false); endif;
    endif;
    done := !txn[t].wait_b;
  endswitch;

  if done then
    found := false;
    if txn[t].kind = K_EVICT then
      for r: txn_t do
        if txn[r].busy & txn[r].victim then requester := r; found := true; endif;
      end;
      assert found "eviction without a requester";
    endif;
    finish(t);
    if chain[l].len > 0 then
      next := chain[l].slot[0];
      if can_start(next) | txn[next].started then advance(next); endif;
    endif;
    if found then
      txn[requester].victim := false;
      advance(requester);
    endif;
  endif;
end;

-- Enter the hazard chain of the line and go as far as possible.
procedure enter(t: txn_t);
var l: line_t;
begin
  l := txn[t].line;
  chain_append(l, t);
  txn[t].queued := chain[l].len > 1;
  if can_start(t) then advance(t); endif;
end;

-- AGENT REQUESTS
procedure agent_request(a: agent_t; l: line_t; resend: boolean);
var m: msg_rec;
begin
  switch agent[a].line[l].req
  case R_RS: m := blank(M_READ_SHARED);
  case R_RU: m := blank(M_READ_UNIQUE);
  case R_CU: m := blank(M_CLEAN_UNIQUE);
  case R_WB: m := blank(M_WRITE_BACK);
  case R_EV: m := blank(M_EVICT);
  else error "request without a kind";
  endswitch;
  m.line := l;
  m.resend := resend;
  send(a, RX_REQ, m);
end;

-- STARTSTATE
startstate "reset"
begin
  for p: port_t do
    for c: chan_e do clear_chan(p, c); end;
  end;
  for a: agent_t do
    for l: line_t do
      agent[a].line[l].cache := C_I;
      undefine agent[a].line[l].value;
      agent[a].line[l].req := R_NONE;
    end;
    undefine agent[a].refusals;
    agent[a].refused := 0;
    agent[a].unmatched := 0;
  end;
  requests_left := CPU_REQUESTS;
  stores_left := STORES;
  for o: op_t do
    op[o].state := OP_NEW;
    undefine op[o].tag;
  end;
  for t: io_tag_t do tag_holder[t] := 0; end;
  undefine io_refusals;
  io_refused := 0;
  io_unmatched := 0;
  failed_op := 0;
  aborts_left := ABORTS;
  link_resets_left := LINK_RESETS;
  link_down := false;
  for t: txn_t do clear_txn(t); end;
  for l: line_t do
    chain[l].len := 0;
    undefine chain[l].slot;
    mem[l] := 0;
    latest[l] := 0;
  end;
  for w: way_t do
    clear_way(w);
    way[w].held := false;
  end;
  shared_free := SHARED_TRACKERS;
  for p: port_t do
    reserve_free[p] := true;
    for x: pool_t do granted[p][x] := 0; end;
  end;
  undefine refusal_queue;
  refusal_len := 0;
  wt_free := NUM_WR_TAGS;
  wt_waiting := 0;
  wt_granted := 0;
  undefine io_grant_order;
  io_grant_len := 0;
  io_ready_read := 0;
  io_ready_write := 0;
end;

-- AGENTS: REQUESTS AND STORES
ruleset a: agent_t; l: line_t; r: req_e do
  rule "agent sends request"
    r != R_NONE & requests_left > 0 & agent[a].line[l].req = R_NONE
    & (r = R_RS -> agent[a].line[l].cache = C_I)
    & (r = R_RU -> (agent[a].line[l].cache = C_I | agent[a].line[l].cache = C_S))
    & (r = R_CU -> agent[a].line[l].cache = C_S)
    & (r = R_WB -> agent[a].line[l].cache = C_UD)
    & (r = R_EV -> (agent[a].line[l].cache = C_S | agent[a].line[l].cache = C_UC))
  ==>
  begin
    requests_left := requests_left - 1;
    agent[a].line[l].req := r;
    -- a clean line is dropped when its Evict goes out
    if r = R_EV then
      agent[a].line[l].cache := C_I;
      undefine agent[a].line[l].value;
    endif;
    agent_request(a, l, false);
  end;
end;

ruleset a: agent_t; l: line_t do
  rule "agent stores"
    stores_left > 0 & agent[a].line[l].req = R_NONE
    & (agent[a].line[l].cache = C_UC | agent[a].line[l].cache = C_UD)
  ==>
  begin
    stores_left := stores_left - 1;
    latest[l] := latest[l] + 1;
    agent[a].line[l].cache := C_UD;
    agent[a].line[l].value := latest[l];
  end;
end;

-- AGENTS: MESSAGES FROM THE HOME
ruleset a: agent_t do
  rule "agent takes snoop or grant"
    chan[a][TX_REQ].len > 0
  ==>
  var m: msg_rec; l: line_t; r: msg_rec; d: msg_rec; c: cache_e; giving_up: boolean;
  begin
    m := chan[a][TX_REQ].slot[0];
    pop(a, TX_REQ);
    if m.kind = M_CREDIT_GRANT then
      if agent[a].refused > 0 then
        l := agent[a].refusals[0];
        for i: 0..NUM_LINES-1 do
          if i + 1 < agent[a].refused then agent[a].refusals[i] := agent[a].refusals[i + 1]; endif;
        end;
        agent[a].refused := agent[a].refused - 1;
        undefine agent[a].refusals[agent[a].refused];
        agent_request(a, l, true);
      else
        agent[a].unmatched := agent[a].unmatched + 1;
      endif;
    elsif m.kind = M_GRANT then
      l := m.line;
      assert agent[a].line[l].req = R_WB "data-buffer grant without a WriteBack";
      assert agent[a].line[l].cache = C_UD "data-buffer grant for a line the agent gave up";
      d := blank(M_WB_DATA);
      d.line := l;
      d.value := agent[a].line[l].value;
      send(a, RX_DAT, d);
      agent[a].line[l].cache := C_I;
      undefine agent[a].line[l].value;
    else
      l := m.line;
      c := agent[a].line[l].cache;
      giving_up := agent[a].line[l].req = R_WB | agent[a].line[l].req = R_EV;
      assert c != C_I | giving_up "snoop for a line the agent neither holds nor gives up";
      r := blank(M_SNP_RSP);
      r.txn := m.txn;
      r.follows := c = C_UD;
      if r.follows then
        d := blank(M_SNP_DATA);
        d.txn := m.txn;
        d.value := agent[a].line[l].value;
      endif;
      if m.kind = M_SNP_ONCE then
        r.state := c;
        -- the bridge read takes the value the owner has when it answers
        txn[m.txn].expect := latest[l];
      elsif m.kind = M_SNP_SHARED & c != C_I & !giving_up then
        r.state := C_S;
        agent[a].line[l].cache := C_S;
      else
        r.state := C_I;
        agent[a].line[l].cache := C_I;
        undefine agent[a].line[l].value;
      endif;
      send(a, RX_RSP, r);
      if r.follows then send(a, RX_DAT, d); endif;
    endif;
  end;

  rule "agent takes response"
    chan[a][TX_RSP].len > 0
  ==>
  var m: msg_rec; l: line_t; ack: msg_rec;
  begin
    m := chan[a][TX_RSP].slot[0];
    pop(a, TX_RSP);
    l := m.line;
    if m.kind = M_RETRY then
      assert agent[a].line[l].req != R_NONE "retry without a request";
      if agent[a].unmatched > 0 then
        agent[a].unmatched := agent[a].unmatched - 1;
        agent_request(a, l, true);
      else
        agent[a].refusals[agent[a].refused] := l;
        agent[a].refused := agent[a].refused + 1;
      endif;
    else
      switch agent[a].line[l].req
      case R_WB, R_EV:
        assert agent[a].line[l].cache = C_I "WriteBack completed while the agent still holds the dirty line";
        agent[a].line[l].req := R_NONE;
      case R_CU:
        assert agent[a].line[l].cache = C_S "CleanUnique completed without data for a line the agent lost";
        agent[a].line[l].cache := C_UC;
        agent[a].line[l].req := R_NONE;
        ack := blank(M_COMP_ACK);
        ack.line := l;
        send(a, RX_RSP, ack);
      else
        error "unexpected completion at an agent";
      endswitch;
    endif;
  end;

  rule "agent takes data"
    chan[a][TX_DAT].len > 0
  ==>
  var m: msg_rec; l: line_t; ack: msg_rec;
  begin
    m := chan[a][TX_DAT].slot[0];
    pop(a, TX_DAT);
    l := m.line;
    assert agent[a].line[l].req = R_RS | agent[a].line[l].req = R_RU | agent[a].line[l].req = R_CU
      "read data without a read";
    assert m.value = latest[l] "read returned a value other than the last committed one";
    assert agent[a].line[l].req = R_RS | m.state != C_S "unique request granted S";
    agent[a].line[l].cache := m.state;
    agent[a].line[l].value := m.value;
    agent[a].line[l].req := R_NONE;
    ack := blank(M_COMP_ACK);
    ack.line := l;
    send(a, RX_RSP, ack);
  end;
end;

-- BRIDGE
function io_tag_free(t: io_tag_t): boolean;
begin
  return tag_holder[t] = 0;
end;

function older_line_ops_done(o: op_t): boolean;
begin
  return forall p: op_t do (p < o & op_line(p) = op_line(o)) -> op[p].state = OP_RETIRED end;
end;

function may_commit(o: op_t): boolean;
begin
  return (failed_op = 0 | o < failed_op)
         & forall p: op_t do (p < o & !op_is_read(p)) -> op[p].state = OP_RETIRED end;
end;

procedure bridge_retire(o: op_t);
begin
  tag_holder[op[o].tag] := 0;
  undefine op[o].tag;
  op[o].state := OP_RETIRED;
end;

procedure bridge_send(o: op_t; resend: boolean);
var m: msg_rec;
begin
  if op_is_read(o) then m := blank(M_IO_READ); else m := blank(M_IO_WRITE); endif;
  m.line := op_line(o);
  m.tag := op[o].tag;
  m.resend := resend;
  if op_is_read(o) then send(IO_PORT, RX_REQ_RD, m); else send(IO_PORT, RX_REQ, m); endif;
  op[o].state := OP_SENT;
end;

procedure bridge_ack(o: op_t; commit: boolean);
var m: msg_rec;
begin
  m := blank(M_IO_ACK);
  m.tag := op[o].tag;
  m.commit := commit;
  send(IO_PORT, RX_RSP, m);
  bridge_retire(o);
end;

ruleset o: op_t do
  rule "bridge takes a tag"
    op[o].state = OP_NEW & (forall p: op_t do p < o -> op[p].state != OP_NEW end)
    & (failed_op = 0 | o < failed_op)
    & (op_is_read(o) -> io_tag_free(READ_TAG))
    & (!op_is_read(o) -> exists t: wr_tag_t do io_tag_free(t) end)
  ==>
  var found: boolean;
  begin
    found := false;
    if op_is_read(o) then
      op[o].tag := READ_TAG;
    else
      for t: wr_tag_t do
        if !found & io_tag_free(t) then op[o].tag := t; found := true; endif;
      end;
    endif;
    tag_holder[op[o].tag] := o;
    op[o].state := OP_READY;
  end;

  -- ops younger than a failed write take no tag or leave before their request
  rule "bridge drops op"
    (op[o].state = OP_NEW | op[o].state = OP_READY) & failed_op != 0 & o > failed_op
    & older_line_ops_done(o)
  ==>
  begin
    if op[o].state = OP_READY then bridge_retire(o); else op[o].state := OP_RETIRED; endif;
  end;

  rule "bridge sends request"
    op[o].state = OP_READY & !link_down & older_line_ops_done(o) & (failed_op = 0 | o < failed_op)
  ==>
  begin
    bridge_send(o, false);
  end;

  rule "bridge commits"
    op[o].state = OP_DONE & may_commit(o)
  ==>
  begin
    bridge_ack(o, true);
  end;

  -- the write itself fails, or an older write of the stream has failed
  rule "bridge aborts"
    op[o].state = OP_DONE & (aborts_left > 0 | (failed_op != 0 & o > failed_op))
  ==>
  begin
    if failed_op = 0 | o < failed_op then
      aborts_left := aborts_left - 1;
      failed_op := o;
    endif;
    bridge_ack(o, false);
  end;
end;

rule "bridge takes grant"
  chan[IO_PORT][TX_REQ].len > 0
==>
var m: msg_rec; o: op_ref_t; d: msg_rec; t: io_tag_t;
begin
  m := chan[IO_PORT][TX_REQ].slot[0];
  pop(IO_PORT, TX_REQ);
  if m.kind = M_CREDIT_GRANT then
    if io_refused > 0 then
      t := io_refusals[0];
      for i: 0..NUM_WR_TAGS-1 do
        if i + 1 < io_refused then io_refusals[i] := io_refusals[i + 1]; endif;
      end;
      io_refused := io_refused - 1;
      undefine io_refusals[io_refused];
      bridge_send(tag_holder[t], true);
    else
      io_unmatched := io_unmatched + 1;
    endif;
  else
    o := tag_holder[m.tag];
    assert o != 0 "data-buffer grant for a free tag";
    assert op[o].state = OP_SENT & !op_is_read(o) "unexpected data-buffer grant";
    d := blank(M_IO_DATA);
    d.tag := m.tag;
    send(IO_PORT, RX_DAT, d);
    op[o].state := OP_DATA;
  endif;
end;

rule "bridge takes response"
  chan[IO_PORT][TX_RSP].len > 0
==>
var m: msg_rec; o: op_ref_t;
begin
  m := chan[IO_PORT][TX_RSP].slot[0];
  pop(IO_PORT, TX_RSP);
  o := tag_holder[m.tag];
  assert o != 0 "response for a free tag";
  if m.kind = M_RETRY then
    assert op[o].state = OP_SENT "unexpected retry";
    if io_unmatched > 0 then
      io_unmatched := io_unmatched - 1;
      bridge_send(o, true);
    else
      io_refusals[io_refused] := m.tag;
      io_refused := io_refused + 1;
      op[o].state := OP_REFUSED;
    endif;
  else
    assert !op_is_read(o) & op[o].state = OP_DATA "unexpected completion";
    op[o].state := OP_DONE;
  endif;
end;

rule "bridge takes read data"
  chan[IO_PORT][TX_DAT].len > 0
==>
var m: msg_rec; o: op_ref_t;
begin
  m := chan[IO_PORT][TX_DAT].slot[0];
  pop(IO_PORT, TX_DAT);
  o := tag_holder[m.tag];
  assert o != 0 "read data for a free tag";
  assert op_is_read(o) & op[o].state = OP_SENT "unexpected read data";
  bridge_retire(o);
end;

-- HOME: REQUESTS
function io_tag_busy(tag: io_tag_t): boolean;
begin
  return exists i: wr_tag_t do
    txn[IO_WRITE_TXN + i].busy & txn[IO_WRITE_TXN + i].tag = tag & !txn[IO_WRITE_TXN + i].acked
  end;
end;

ruleset a: agent_t do
  -- A request whose tag still names a transaction of the agent waits for it to end.
  rule "home takes agent request"
    chan[a][RX_REQ].len > 0
    & (HOME_WAITS_ON_AGENT_TAG -> !txn[cpu_txn(a, chan[a][RX_REQ].slot[0].line)].busy)
  ==>
  var m: msg_rec; r: msg_rec; t: txn_t; k: kind_e; x: pool_t;
  begin
    m := chan[a][RX_REQ].slot[0];
    pop(a, RX_REQ);
    t := cpu_txn(a, m.line);
    assert !txn[t].busy "agent request reuses a tag the home still holds";
    if m.resend then
      x := take_granted(a);
      granted[a][x] := granted[a][x] - 1;
    elsif shared_free > 0 & refusal_len = 0 then
      x := 0;
      shared_free := shared_free - 1;
    else
      r := blank(M_RETRY);
      r.line := m.line;
      send(a, TX_RSP, r);
      refuse_home(a);
      return;
    endif;
    switch m.kind
    case M_READ_SHARED:  k := K_RS;
    case M_READ_UNIQUE:  k := K_RU;
    case M_CLEAN_UNIQUE: k := K_CU;
    case M_WRITE_BACK:   k := K_WB;
    case M_EVICT:        k := K_EV;
    else error "unexpected message on an agent request channel";
    endswitch;
    open_txn(t, k, m.line);
    txn[t].pool := x;
    enter(t);
  end;
end;

rule "home takes bridge read"
  chan[IO_PORT][RX_REQ_RD].len > 0
==>
var m: msg_rec; x: pool_t;
begin
  m := chan[IO_PORT][RX_REQ_RD].slot[0];
  pop(IO_PORT, RX_REQ_RD);
  assert m.kind = M_IO_READ "unexpected message on the read lane";
  if m.resend then
    assert exists y: pool_t do granted[IO_PORT][y] > 0 end
      "bridge read resent on a grant meant for a write";
    x := take_granted(IO_PORT);
    granted[IO_PORT][x] := granted[IO_PORT][x] - 1;
  elsif shared_free > 0 & refusal_len = 0 then
    x := 0;
    shared_free := shared_free - 1;
  else
    io_response(M_RETRY, m.tag);
    refuse_home(IO_PORT);
    return;
  endif;
  open_txn(IO_READ_TXN, K_IO_READ, m.line);
  txn[IO_READ_TXN].tag := m.tag;
  txn[IO_READ_TXN].pool := x;
  enter(IO_READ_TXN);
end;

-- A write whose tag the home still holds waits for that tag's acknowledge.
rule "home takes bridge write"
  chan[IO_PORT][RX_REQ].len > 0 & !io_tag_busy(chan[IO_PORT][RX_REQ].slot[0].tag)
==>
var m: msg_rec; t: txn_t; found: boolean; g: msg_rec;
begin
  m := chan[IO_PORT][RX_REQ].slot[0];
  pop(IO_PORT, RX_REQ);
  assert m.kind = M_IO_WRITE "unexpected message on the write lane";
  if m.resend then
    assert wt_granted > 0 "bridge write resent on a grant meant for a read";
    wt_granted := wt_granted - 1;
  elsif wt_free > 0 & wt_waiting = 0 then
    wt_free := wt_free - 1;
  else
    io_response(M_RETRY, m.tag);
    io_grant_push(true);
    wt_waiting := wt_waiting + 1;
    return;
  endif;
  found := false;
  for i: wr_tag_t do
    if !found & !txn[IO_WRITE_TXN + i].busy then t := IO_WRITE_TXN + i; found := true; endif;
  end;
  assert found "no write tracker although one was counted free";
  open_txn(t, K_IO_WRITE, m.line);
  txn[t].tag := m.tag;
  g := blank(M_GRANT);
  g.tag := m.tag;
  send(IO_PORT, TX_REQ, g);
  enter(t);
end;

-- A head of a chain that found no way passes the pipeline again once one is there.
ruleset t: txn_t do
  rule "waiter re-enters"
    can_start(t) & txn[t].kind != K_EVICT
  ==>
  begin
    advance(t);
  end;
end;

-- HOME: RESPONSES AND DATA
procedure apply_ack(tag: io_tag_t; commit: boolean);
var t: txn_t; found: boolean; l: line_t; v: value_t;
begin
  found := false;
  for i: wr_tag_t do
    if txn[IO_WRITE_TXN + i].busy & txn[IO_WRITE_TXN + i].tag = tag & txn[IO_WRITE_TXN + i].wait_ack then
      t := IO_WRITE_TXN + i;
      found := true;
    endif;
  end;
  assert found "acknowledge for a tag the home does not hold";
  l := txn[t].line;
  txn[t].wait_ack := false;
  txn[t].acked := true;
  if commit then
    latest[l] := latest[l] + 1;
    v := latest[l];
    if txn[t].dirty then
      -- the merged full line, good only over the last committed value
      if txn[t].data = v - 1 then memory_write(t, v, false); else memory_write(t, BAD, false); endif;
    else
      memory_write(t, v, true);
    endif;
  elsif txn[t].dirty then
    memory_write(t, txn[t].data, false);
  endif;
  advance(t);
end;

ruleset p: port_t do
  rule "home takes response"
    chan[p][RX_RSP].len > 0
  ==>
  var m: msg_rec; t: txn_t;
  begin
    m := chan[p][RX_RSP].slot[0];
    pop(p, RX_RSP);
    if p = IO_PORT then
      assert m.kind = M_IO_ACK "unexpected message on the bridge response channel";
      apply_ack(m.tag, m.commit);
    elsif m.kind = M_COMP_ACK then
      t := cpu_txn(p, m.line);
      assert txn[t].busy & txn[t].wait_ack "completion acknowledge nobody waits for";
      txn[t].wait_ack := false;
      advance(t);
    else
      t := m.txn;
      assert txn[t].busy & txn[t].snoop[p] "snoop response nobody waits for";
      txn[t].snoop[p] := false;
      txn[t].kept[p] := m.state != C_I;
      assert m.follows | !txn[t].data_early[p] "snoop data without data in the response";
      txn[t].snoop_data[p] := m.follows & !txn[t].data_early[p];
      txn[t].data_early[p] := false;
      advance(t);
    endif;
  end;

  rule "home takes data"
    chan[p][RX_DAT].len > 0
  ==>
  var m: msg_rec; t: txn_t; found: boolean;
  begin
    m := chan[p][RX_DAT].slot[0];
    pop(p, RX_DAT);
    if m.kind = M_IO_DATA then
      assert p = IO_PORT "bridge data on an agent port";
      found := false;
      for i: wr_tag_t do
        if txn[IO_WRITE_TXN + i].busy & txn[IO_WRITE_TXN + i].tag = m.tag
           & !txn[IO_WRITE_TXN + i].has_new & !txn[IO_WRITE_TXN + i].acked then
          t := IO_WRITE_TXN + i;
          found := true;
        endif;
      end;
      assert found "write data without a grant";
      txn[t].has_new := true;
      advance(t);
    elsif m.kind = M_SNP_DATA then
      t := m.txn;
      assert p != IO_PORT & txn[t].busy & (txn[t].snoop_data[p] | txn[t].snoop[p]) "snoop data nobody waits for";
      if txn[t].snoop[p] then txn[t].data_early[p] := true; endif;
      txn[t].snoop_data[p] := false;
      txn[t].data := m.value;
      txn[t].dirty := true;
      advance(t);
    else
      assert m.kind = M_WB_DATA "unexpected message on an agent data channel";
      t := cpu_txn(p, m.line);
      assert txn[t].busy & txn[t].kind = K_WB & txn[t].holder & !txn[t].has_new "WriteBack data without a grant";
      txn[t].has_new := true;
      memory_write(t, m.value, false);
    endif;
  end;
end;

-- MEMORY
-- A write lands some time after its burst and then returns B. A read takes the
-- contents at once, so it can pass a write that has not landed.
ruleset t: txn_t do
  rule "memory writes and returns B"
    txn[t].busy & txn[t].wait_b
  ==>
  var l: line_t;
  begin
    l := txn[t].line;
    if txn[t].mem_merge then
      if mem[l] = txn[t].mem_value - 1 then mem[l] := txn[t].mem_value; else mem[l] := BAD; endif;
    else
      mem[l] := txn[t].mem_value;
    endif;
    txn[t].wait_b := false;
    undefine txn[t].mem_value;
    txn[t].mem_merge := false;
    advance(t);
  end;
end;

-- LINK RESET OF THE I/O PORT
procedure drop_io_refusals();
var j: 0..NUM_TXNS;
begin
  j := 0;
  for i: 0..NUM_TXNS-1 do
    if i < refusal_len then
      if refusal_queue[i] != IO_PORT then
        refusal_queue[j] := refusal_queue[i];
        j := j + 1;
      endif;
    endif;
  end;
  for i: 0..NUM_TXNS-1 do
    if i >= j then undefine refusal_queue[i]; endif;
  end;
  refusal_len := j;
end;

rule "link reset"
  link_resets_left > 0 & !link_down
==>
var m: msg_rec; l: line_t;
begin
  link_resets_left := link_resets_left - 1;

  -- acknowledges that reached the home are applied first
  while chan[IO_PORT][RX_RSP].len > 0 do
    m := chan[IO_PORT][RX_RSP].slot[0];
    pop(IO_PORT, RX_RSP);
    apply_ack(m.tag, m.commit);
  end;
  for c: chan_e do clear_chan(IO_PORT, c); end;

  -- the bridge loses everything in flight
  for o: op_t do
    if op[o].state != OP_NEW & op[o].state != OP_RETIRED then
      if !isundefined(op[o].tag) then tag_holder[op[o].tag] := 0; endif;
      undefine op[o].tag;
      op[o].state := OP_RETIRED;
    endif;
  end;
  undefine io_refusals;
  io_refused := 0;
  io_unmatched := 0;
  failed_op := 0;

  -- refusals and reserved trackers of the port are dropped
  drop_io_refusals();
  wt_waiting := 0;
  undefine io_grant_order;
  io_grant_len := 0;
  io_ready_read := 0;
  io_ready_write := 0;
  for x: pool_t do
    while granted[IO_PORT][x] > 0 do
      granted[IO_PORT][x] := granted[IO_PORT][x] - 1;
      home_tracker_free(x);
    end;
  end;
  while wt_granted > 0 do
    wt_granted := wt_granted - 1;
    write_tracker_free();
  end;

  -- every bridge transaction not past its acknowledge is abandoned
  for i: txn_t do
    if is_io(i) & txn[i].busy & !txn[i].acked then
      txn[i].abandoned := true;
      if txn[i].queued then
        l := txn[i].line;
        chain_remove(l, i);
        free_tracker(i);
      endif;
    endif;
  end;
  for i: txn_t do
    if is_io(i) & txn[i].busy & txn[i].abandoned then advance(i); endif;
  end;
  link_down := true;
end;

-- credits of the port are returned once nothing of the old link is left
rule "link up"
  link_down & !(exists i: txn_t do is_io(i) & txn[i].busy & txn[i].abandoned end)
==>
begin
  link_down := false;
end;

-- QUIESCENCE
function quiescent(): boolean;
begin
  return chan_empty() & !link_down
    & (forall t: txn_t do !txn[t].busy end)
    & (forall o: op_t do op[o].state = OP_RETIRED end)
    & (forall a: agent_t do forall l: line_t do agent[a].line[l].req = R_NONE end end);
end;

rule "idle"
  quiescent()
==>
begin
  for l: line_t do
    assert mem[l] = latest[l] | (exists a: agent_t do agent[a].line[l].cache = C_UD end)
      "dirty line lost";
    for a: agent_t do
      assert (agent[a].line[l].cache != C_I) = presence(l, a) "snoop filter differs from the caches";
    end;
  end;
  assert shared_free = SHARED_TRACKERS & wt_free = NUM_WR_TAGS
         & (forall p: port_t do reserve_free[p] end) "tracker lost";
end;

-- INVARIANTS
invariant "single writer"
  forall l: line_t do forall a: agent_t do
    (agent[a].line[l].cache = C_UC | agent[a].line[l].cache = C_UD)
    -> forall b: agent_t do b = a | agent[b].line[l].cache = C_I end
  end end;

invariant "every cached copy holds the last committed value"
  forall l: line_t do forall a: agent_t do
    agent[a].line[l].cache != C_I -> agent[a].line[l].value = latest[l]
  end end;

invariant "memory never holds a bad merge"
  forall l: line_t do mem[l] != BAD end;

liveness "every transaction finishes"
  quiescent();
