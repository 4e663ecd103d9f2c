-- SIZES
const
  NUM_HOME:   2;     -- home trackers
  NUM_WAYS:   2;     -- one set of the snoop filter
  NUM_LINES:  3;     -- every line maps to that set
  NUM_AGENTS: 2;
  Q_DEPTH:    2;     -- update writes one bank queue holds
  REQUESTS:   4;     -- new requests over a run

  -- Pipeline rules under test. With one set to false the model must find the case it guards.
  HEAD_WAITS_FOR_LOOKUP:  true;   -- no queued write leaves for the RAM between read and merge
  EXCLUDE_WRITTEN_WAYS:   true;   -- ways written after the merge are not free or victims
  EXCLUDE_DECIDE_WAYS:    true;   -- the ways of the item in decide are not free or victims
  VICTIM_SKIPS_FLIGHT:    true;   -- lines in hazard, read and correct are not victims
  VICTIM_SKIPS_ENTERING:  true;   -- the line entering hazard in the decide cycle is not a victim

  EVICT:      NUM_HOME;           -- the eviction tracker
  NUM_TRK:    NUM_HOME + 1;
  NONE:       NUM_TRK;
  BRIDGE:     NUM_AGENTS;         -- requester index of the bridge

type
  trk_t:   0..NUM_TRK-1;
  link_t:  0..NUM_TRK;
  home_t:  0..NUM_HOME-1;
  way_t:   0..NUM_WAYS-1;
  line_t:  0..NUM_LINES-1;
  agent_t: 0..NUM_AGENTS-1;
  req_t:   0..NUM_AGENTS;         -- agents and the bridge
  count_t: 0..REQUESTS;
  level_t: 0..Q_DEPTH;

  kind_e: enum {
    K_READ,      -- ReadShared from an agent, allocates on a miss
    K_DROP,      -- WriteBack or Evict from an agent
    K_WRITE,     -- bridge write, frees the entry
    K_EVICT      -- back-invalidation of a victim
  };

  state_e: enum {
    T_FREE,
    T_WAIT,      -- in a wait chain behind the line's holder
    T_READY,     -- leads its chain, waits for the pick into hazard
    T_PARKED,    -- found no way, re-enters on a free or a filter write
    T_PIPE,      -- in a pipeline stage
    T_EVWAIT,    -- waits for its victim way to be written invalid
    T_LOADED,    -- flow running, filter write to come
    T_DONE       -- filter write taken or none needed
  };

  entry_rec: record
    valid: boolean;
    line:  line_t;
    pres:  array [agent_t] of boolean;
  end;

  set_rec: array [way_t] of entry_rec;

  trk_rec: record
    state:     state_e;
    kind:      kind_e;
    who:       req_t;
    line:      line_t;
    succ:      link_t;
    hold:      boolean;    -- the tracker will write way
    way:       way_t;
    rec:       boolean;    -- way record: way is where the line lives
    hit:       boolean;    -- the line had an entry at decide
    pres:      array [agent_t] of boolean;   -- presence loaded at decide
    victim_of: link_t;     -- eviction tracker: the requester waiting on it
    lead:      boolean;    -- re-enters at the head of its chain
  end;

  write_rec: record
    way:   way_t;
    entry: entry_rec;
  end;

  item_rec: record
    valid: boolean;
    trk:   trk_t;
  end;

  match_rec: record
    hit:          boolean;
    hit_way:      way_t;
    free_found:   boolean;
    free_way:     way_t;
    victim_found: boolean;
    victim_way:   way_t;
    next_found:   boolean;    -- the candidate after the victim
    next_way:     way_t;
  end;

var
  ram:      set_rec;
  queue:    array [0..Q_DEPTH-1] of write_rec;
  level:    level_t;
  pointer:  way_t;                       -- victim pointer of the set
  trk:      array [trk_t] of trk_rec;
  cached:   array [line_t] of array [agent_t] of boolean;   -- what the agents hold
  busy_req: array [req_t] of array [line_t] of boolean;     -- one request per line each
  issued:   count_t;

  h_item:   item_rec;                    -- hazard
  r_item:   item_rec;                    -- read
  r_ways:   set_rec;
  c_item:   item_rec;                    -- correct
  c_ways:   set_rec;
  m_item:   item_rec;                    -- compare
  m_ways:   set_rec;
  m_dirty:  array [way_t] of boolean;
  d_item:   item_rec;                    -- decide
  d_match:  match_rec;
  d_ways:   set_rec;

  drain:    boolean;
  rest:     boolean;

-- HELPERS
procedure clear_entry(var e: entry_rec);
begin
  e.valid := false;
  e.line := 0;
  for a: agent_t do e.pres[a] := false; end;
end;

procedure clear_trk(t: trk_t);
begin
  trk[t].state := T_FREE;
  trk[t].kind := K_READ;
  trk[t].who := 0;
  trk[t].line := 0;
  trk[t].succ := NONE;
  trk[t].hold := false;
  trk[t].way := 0;
  trk[t].rec := false;
  trk[t].hit := false;
  for a: agent_t do trk[t].pres[a] := false; end;
  trk[t].victim_of := NONE;
  trk[t].lead := false;
end;

procedure clear_item(var i: item_rec);
begin
  i.valid := false;
  i.trk := 0;
end;

procedure clear_set(var s: set_rec);
begin
  for w: way_t do clear_entry(s[w]); end;
end;

procedure clear_match(var m: match_rec);
begin
  m.hit := false;
  m.hit_way := 0;
  m.free_found := false;
  m.free_way := 0;
  m.victim_found := false;
  m.victim_way := 0;
  m.next_found := false;
  m.next_way := 0;
end;

function busy(t: trk_t): boolean;
begin
  return trk[t].state != T_FREE;
end;

-- The filter as the next lookup would see it: the RAM under every queued write.
function effective(): set_rec;
var s: set_rec;
begin
  s := ram;
  for i: 0..Q_DEPTH-1 do
    if i < level then s[queue[i].way] := queue[i].entry; endif;
  end;
  return s;
end;

function eff_valid(w: way_t): boolean;
var s: set_rec;
begin
  s := effective();
  return s[w].valid;
end;

function eff_line(w: way_t): line_t;
var s: set_rec;
begin
  s := effective();
  return s[w].line;
end;

function eff_pres(w: way_t; a: agent_t): boolean;
var s: set_rec;
begin
  s := effective();
  return s[w].pres[a];
end;

function line_busy(l: line_t): boolean;
begin
  return exists t: trk_t do busy(t) & trk[t].line = l end;
end;

-- A new request joins its line's chain in the hazard stage.
function chained(t: trk_t): boolean;
begin
  return busy(t) & !(h_item.valid & h_item.trk = t & !trk[t].lead);
end;

function chain_tail(l: line_t; self: trk_t): link_t;
var tail: link_t;
begin
  tail := NONE;
  for t: trk_t do
    if t != self & busy(t) & trk[t].line = l & trk[t].succ = NONE then tail := t; endif;
  end;
  return tail;
end;

function holds_way(w: way_t): boolean;
begin
  return exists t: trk_t do busy(t) & trk[t].hold & trk[t].way = w end;
end;

function recorded_way(w: way_t): boolean;
begin
  return exists t: trk_t do busy(t) & trk[t].rec & trk[t].way = w end;
end;

function in_flight(l: line_t): boolean;
begin
  return (h_item.valid & trk[h_item.trk].line = l)
       | (r_item.valid & trk[r_item.trk].line = l)
       | (c_item.valid & trk[c_item.trk].line = l);
end;

function decide_way(w: way_t): boolean;
begin
  return d_item.valid
       & ((d_match.hit & d_match.hit_way = w)
          | (d_match.free_found & d_match.free_way = w)
          | (d_match.victim_found & d_match.victim_way = w));
end;

-- Parked requests try again once a way could have come free.
procedure wake_parked();
begin
  for t: trk_t do
    if trk[t].state = T_PARKED then trk[t].state := T_READY; endif;
  end;
end;

startstate "reset"
begin
  clear_set(ram);
  for i: 0..Q_DEPTH-1 do
    queue[i].way := 0;
    clear_entry(queue[i].entry);
  end;
  level := 0;
  pointer := 0;
  for t: trk_t do clear_trk(t); end;
  for l: line_t do
    for a: agent_t do cached[l][a] := false; end;
  end;
  for r: req_t do
    for l: line_t do busy_req[r][l] := false; end;
  end;
  issued := 0;
  clear_item(h_item);
  clear_item(r_item);
  clear_set(r_ways);
  clear_item(c_item);
  clear_set(c_ways);
  clear_item(m_item);
  clear_set(m_ways);
  for w: way_t do m_dirty[w] := false; end;
  clear_item(d_item);
  clear_match(d_match);
  clear_set(d_ways);
  drain := false;
  rest := false;
end;

-- DECIDE
-- Runs on the compare results of the cycle before. The tracker's view of its line must be
-- what the agents hold, because the line is held and only its holder writes its entry.
procedure decide();
var t: trk_t; l: line_t; e: trk_t; tail: link_t; victim_line: line_t;
begin
  t := d_item.trk;
  l := trk[t].line;
  for u: trk_t do
    assert u = t | !busy(u) | trk[u].line != l
           | trk[u].state = T_WAIT | trk[u].state = T_READY | trk[u].state = T_PIPE
           "two transactions hold one line";
  end;

  if d_match.hit then
    for a: agent_t do
      assert d_ways[d_match.hit_way].pres[a] = cached[l][a] "lookup presence differs from the caches";
    end;
  else
    for a: agent_t do
      assert !cached[l][a] "lookup missed a line an agent holds";
    end;
  endif;

  if d_match.hit then
    trk[t].hit := true;
    trk[t].way := d_match.hit_way;
    trk[t].hold := true;
    trk[t].rec := true;
    for a: agent_t do trk[t].pres[a] := d_ways[d_match.hit_way].pres[a]; end;
    trk[t].state := T_LOADED;
  elsif trk[t].kind != K_READ then
    trk[t].state := T_DONE;
  elsif d_match.free_found then
    assert !holds_way(d_match.free_way) "free way is held";
    trk[t].way := d_match.free_way;
    trk[t].hold := true;
    trk[t].rec := true;
    trk[t].state := T_LOADED;
  elsif d_match.victim_found & !busy(EVICT) then
    victim_line := d_ways[d_match.victim_way].line;
    for u: trk_t do
      assert !busy(u) | trk[u].line != victim_line "victim line has a transaction";
    end;
    assert !holds_way(d_match.victim_way) "victim way is held";
    pointer := (d_match.victim_way + 1) % NUM_WAYS;
    e := EVICT;
    trk[e].state := T_LOADED;
    trk[e].kind := K_EVICT;
    trk[e].who := 0;
    trk[e].line := victim_line;
    trk[e].succ := NONE;
    trk[e].way := d_match.victim_way;
    trk[e].hold := false;
    trk[e].rec := true;
    trk[e].hit := true;
    for a: agent_t do trk[e].pres[a] := d_ways[d_match.victim_way].pres[a]; end;
    trk[e].victim_of := t;
    trk[t].way := d_match.victim_way;
    trk[t].hold := true;
    trk[t].rec := true;
    trk[t].state := T_EVWAIT;
  else
    -- no way: hand the line on and go to the tail, or park with no one behind
    if trk[t].succ != NONE then
      trk[trk[t].succ].state := T_READY;
      tail := chain_tail(l, t);
      assert tail != NONE "give-up finds no tail";
      trk[t].succ := NONE;
      trk[tail].succ := t;
      trk[t].state := T_WAIT;
    else
      trk[t].state := T_PARKED;
    endif;
  endif;
end;

-- COMPARE
procedure compare(var match: match_rec);
var t: trk_t; l: line_t; exclude: array [way_t] of boolean; w: way_t;
begin
  t := m_item.trk;
  l := trk[t].line;
  clear_match(match);
  for v: way_t do
    exclude[v] := holds_way(v) | recorded_way(v)
                 | (EXCLUDE_WRITTEN_WAYS & m_dirty[v])
                 | (EXCLUDE_DECIDE_WAYS & decide_way(v));
    if m_ways[v].valid & m_ways[v].line = l then
      match.hit := true;
      match.hit_way := v;
    endif;
  end;
  for v: way_t do
    if !match.free_found & !m_ways[v].valid & !exclude[v] then
      match.free_found := true;
      match.free_way := v;
    endif;
  end;
  for i: 0..NUM_WAYS-1 do
    w := (pointer + i) % NUM_WAYS;
    if m_ways[w].valid & !exclude[w]
       & !(VICTIM_SKIPS_FLIGHT & in_flight(m_ways[w].line)) then
      if !match.victim_found then
        match.victim_found := true;
        match.victim_way := w;
      elsif !match.next_found then
        match.next_found := true;
        match.next_way := w;
      endif;
    endif;
  end;

  -- only an allocation in a full set uses the next candidate
  if match.hit | match.free_found | trk[t].kind != K_READ then
    match.next_found := false;
    match.next_way := 0;
  endif;
end;

-- FILTER WRITE
-- A tracker's write fixes the line's new presence, and the agents change with it.
function write_entry(t: trk_t): entry_rec;
var e: entry_rec; l: line_t; any: boolean;
begin
  l := trk[t].line;
  clear_entry(e);
  if trk[t].kind = K_READ then
    e.valid := true;
    e.line := l;
    for a: agent_t do e.pres[a] := trk[t].pres[a] | a = trk[t].who; end;
  elsif trk[t].kind = K_DROP then
    any := false;
    for a: agent_t do
      e.pres[a] := trk[t].pres[a] & a != trk[t].who;
      any := any | e.pres[a];
    end;
    if any then
      e.valid := true;
      e.line := l;
    else
      clear_entry(e);
    endif;
  endif;
  return e;
end;

procedure apply_write(t: trk_t; var pushed: boolean; var pushed_way: way_t);
var e: entry_rec; l: line_t;
begin
  l := trk[t].line;
  e := write_entry(t);
  queue[level].way := trk[t].way;
  queue[level].entry := e;
  level := level + 1;
  pushed := true;
  pushed_way := trk[t].way;
  trk[t].hold := false;
  if !e.valid then trk[t].rec := false; endif;

  if trk[t].kind = K_READ then
    cached[l][trk[t].who] := true;
  elsif trk[t].kind = K_DROP then
    cached[l][trk[t].who] := false;
  else
    for a: agent_t do cached[l][a] := false; end;
  endif;

  if trk[t].kind = K_EVICT then
    trk[trk[t].victim_of].state := T_LOADED;
    trk[t].victim_of := NONE;
  endif;
  trk[t].state := T_DONE;
  wake_parked();
end;

procedure free_trk(t: trk_t);
var s: link_t;
begin
  s := trk[t].succ;
  if s != NONE then
    trk[s].state := T_READY;
    if trk[t].rec then
      trk[s].rec := true;
      trk[s].way := trk[t].way;
    endif;
  endif;
  if trk[t].kind != K_EVICT then busy_req[trk[t].who][trk[t].line] := false; endif;
  clear_trk(t);
  wake_parked();
end;

-- ONE CLOCK CYCLE
-- new_kind/new_who/new_line: a new request, if one is offered. event: the one tracker that
-- writes the filter or frees this cycle, if any.
procedure clock(offer: boolean; new_kind: kind_e; new_who: req_t; new_line: line_t;
                act: boolean; act_trk: trk_t);
var
  lookup:     boolean;
  h_stall:    boolean;
  pushed:     boolean;
  pushed_way: way_t;
  next_match: match_rec;
  next_ways:  set_rec;
  merged:     set_rec;
  t:          trk_t;
  tail:       link_t;
  picked:     boolean;
  home:       link_t;
begin
  pushed := false;
  pushed_way := 0;

  -- the correct stage merges the queue as it stands at the start of the cycle
  merged := c_ways;
  for i: 0..Q_DEPTH-1 do
    if i < level then merged[queue[i].way] := queue[i].entry; endif;
  end;

  -- decide victim test
  -- Decide takes the next candidate when the victim's line enters hazard now, because that
  -- request was not in flight when the decide item compared. The test runs ahead of compare,
  -- which excludes the ways decide takes.
  if d_item.valid & d_match.victim_found & VICTIM_SKIPS_ENTERING & h_item.valid
     & trk[h_item.trk].line = d_ways[d_match.victim_way].line then
    d_match.victim_found := d_match.next_found;
    d_match.victim_way := d_match.next_way;
  endif;

  -- compare on the holds the decide item saw, then decide
  clear_match(next_match);
  clear_set(next_ways);
  if m_item.valid then
    compare(next_match);
    next_ways := m_ways;
  endif;
  if d_item.valid then decide(); endif;

  -- tracker event: a filter write or a free
  if act then
    if trk[act_trk].state = T_LOADED then
      apply_write(act_trk, pushed, pushed_way);
    else
      free_trk(act_trk);
    endif;
  endif;

  -- hazard: a waiter goes behind the line's holder, a holder looks up unless the queue is full
  lookup := false;
  h_stall := false;
  if h_item.valid then
    t := h_item.trk;
    tail := chain_tail(trk[t].line, t);
    if !trk[t].lead & tail != NONE then
      -- new request on a busy line
      trk[tail].succ := t;
      trk[t].state := T_WAIT;
    elsif level = Q_DEPTH then
      h_stall := true;
    else
      lookup := true;
    endif;
  endif;

  -- bank: the lookup reads, otherwise the queue head is written
  if !lookup & level > 0
     & !(HEAD_WAITS_FOR_LOOKUP & (r_item.valid | c_item.valid)) then
    ram[queue[0].way] := queue[0].entry;
    for i: 0..Q_DEPTH-2 do queue[i] := queue[i+1]; end;
    queue[Q_DEPTH-1].way := 0;
    clear_entry(queue[Q_DEPTH-1].entry);
    level := level - 1;
  endif;

  -- advance the stages
  d_item := m_item;
  d_match := next_match;
  d_ways := next_ways;

  m_item := c_item;
  if c_item.valid then
    m_ways := merged;
    for w: way_t do m_dirty[w] := pushed & pushed_way = w; end;
  else
    clear_set(m_ways);
    for w: way_t do m_dirty[w] := false; end;
  endif;

  c_item := r_item;
  c_ways := r_ways;

  if lookup then
    r_item := h_item;
    r_ways := ram;
  else
    clear_item(r_item);
    clear_set(r_ways);
  endif;

  -- hazard entry: a released waiter first, then a new request
  if !h_stall then
    clear_item(h_item);
    picked := false;
    for u: trk_t do
      if !picked & trk[u].state = T_READY then
        picked := true;
        trk[u].state := T_PIPE;
        trk[u].lead := true;
        h_item.valid := true;
        h_item.trk := u;
      endif;
    end;
    if !picked & offer then
      home := NONE;
      for u: home_t do
        if home = NONE & !busy(u) then home := u; endif;
      end;
      if home != NONE then
        trk[home].state := T_PIPE;
        trk[home].kind := new_kind;
        trk[home].who := new_who;
        trk[home].line := new_line;
        trk[home].succ := NONE;
        h_item.valid := true;
        h_item.trk := home;
        busy_req[new_who][new_line] := true;
        issued := issued + 1;
      endif;
    endif;
  endif;
end;

function legal_offer(k: kind_e; who: req_t; l: line_t): boolean;
begin
  if issued = REQUESTS | busy_req[who][l] then return false; endif;
  if k = K_READ then return who != BRIDGE & !cached[l][who]; endif;
  if k = K_DROP then return who != BRIDGE & cached[l][who]; endif;
  if k = K_WRITE then return who = BRIDGE; endif;
  return false;
end;

function can_act(t: trk_t): boolean;
begin
  return (trk[t].state = T_LOADED & level < Q_DEPTH) | trk[t].state = T_DONE;
end;

ruleset
  offer:    boolean;
  new_kind: kind_e;
  new_who:  req_t;
  new_line: line_t;
  act:      boolean;
  act_trk:  trk_t
do
  rule "cycle"
    !drain
    & (offer -> legal_offer(new_kind, new_who, new_line))
    & (!offer -> (new_kind = K_READ & new_who = 0 & new_line = 0))
    & (act -> can_act(act_trk))
    & (!act -> act_trk = 0)
  ==>
  begin
    clock(offer, new_kind, new_who, new_line, act, act_trk);
  end;
end;

-- DRAIN
-- From any reachable state the environment may stop offering and serve the lowest tracker
-- that can act in every cycle. A drain that cannot finish is a cycle that changes nothing,
-- which the stuttering check reports as a deadlock.
function quiescent(): boolean;
begin
  return (forall t: trk_t do !busy(t) end) & level = 0
       & !h_item.valid & !r_item.valid & !c_item.valid & !m_item.valid & !d_item.valid;
end;

rule "start drain"
  !drain & !quiescent()
==>
begin
  drain := true;
end;

rule "drain cycle"
  drain & !quiescent()
==>
var act: boolean; act_trk: trk_t;
begin
  act := false;
  act_trk := 0;
  for t: trk_t do
    if !act & can_act(t) then
      act := true;
      act_trk := t;
    endif;
  end;
  clock(false, K_READ, 0, 0, act, act_trk);
end;

rule "drained"
  drain & quiescent()
==>
begin
  drain := false;
end;

-- A finished run only toggles rest, so the stuttering check does not take it for a deadlock.
rule "rest"
  !drain & quiescent() & issued = REQUESTS
==>
begin
  rest := !rest;
end;

-- INVARIANTS
invariant "two ways hold one line"
  forall v: way_t do forall w: way_t do
    (v != w & eff_valid(v) & eff_valid(w)) -> eff_line(v) != eff_line(w)
  end end;

invariant "the filter is exact for every line with no transaction"
  forall l: line_t do
    !line_busy(l)
    -> ((exists a: agent_t do cached[l][a] end)
        -> exists w: way_t do
             eff_valid(w) & eff_line(w) = l
             & forall a: agent_t do eff_pres(w, a) = cached[l][a] end
           end)
       & ((forall a: agent_t do !cached[l][a] end)
          -> forall w: way_t do !(eff_valid(w) & eff_line(w) = l) end)
  end;

invariant "a held way is held by one tracker"
  forall s: trk_t do forall t: trk_t do
    (s != t & busy(s) & busy(t) & trk[s].hold & trk[t].hold) -> trk[s].way != trk[t].way
  end end;

invariant "a line has one chain"
  forall s: trk_t do forall t: trk_t do
    (s != t & chained(s) & chained(t) & trk[s].line = trk[t].line)
    -> (trk[s].succ != NONE | trk[t].succ != NONE)
       & ((exists u: trk_t do busy(u) & trk[u].succ = s end)
          | (exists u: trk_t do busy(u) & trk[u].succ = t end))
  end end;
