-- Message-level model of one stream: parser, window, reorder, playout, unpack
-- and cell manager exchanging descriptors, verdicts, decisions and chains

const
  SEQ_MOD: 8;
  SLOTS: 4;
  BEHIND: 1;
  NMSG: 5;
  NPOS: 5;
  SEQ0: 6;
  CELLS: 3;
  AIR0: 2;
  EARLY: 2;
  LATE: 1;
  GUARD: 2;
  TMAX: 7;
  ZMAX: 2;
  PORTS: 2;
  COPIES: 2;
  UNPACK_DEPTH: 1;

type
  msg_t: 0..NMSG;
  cell_t: 0..CELLS-1;
  seq_t: 0..SEQ_MOD-1;
  slot_t: 0..SLOTS-1;
  pos_t: 0..NPOS;
  time_t: 0..TMAX;
  port_t: 0..PORTS-1;
  copies_t: 0..COPIES;
  count_t: 0..15;
  zero_t: 0..ZMAX;
  queue_index_t: 0..UNPACK_DEPTH-1;
  queue_count_t: 0..UNPACK_DEPTH;

  desc_t: record
    msg: msg_t;
    cell: cell_t;
    arrival: time_t;
  end;

  owner_t: enum { O_FREE, O_PARSER, O_WINDOW, O_REORDER, O_PLAYOUT, O_UNPACK };
  verdict_t: enum { V_INSERTED, V_DUPLICATE, V_OUTSIDE };
  outcome_t: enum { D_NONE, D_RELEASE, D_ZERO, D_DISCARD };
  playout_t: enum { P_IDLE, P_WAIT, P_STOP_IDLE, P_STOP_WAIT, P_STOP_DRAIN, P_STOPPED };

  insert_rsp_t: record
    verdict: verdict_t;
    desc: desc_t;
  end;

  decide_req_t: record
    cursor: pos_t;
    ready: zero_t;
    stopping: boolean;
  end;

  decide_rsp_t: record
    outcome: outcome_t;
    zero: zero_t;
    desc: desc_t;
    empty: boolean;
  end;

var
  now: time_t;
  owner: array [cell_t] of owner_t;
  copies: array [msg_t] of copies_t;

  port_queue: array [port_t] of desc_t;

  window_desc: desc_t;
  window_waiting: boolean;
  insert_channel: desc_t;
  insert_response: insert_rsp_t;

  head: seq_t;
  anchored: boolean;
  slot_valid: array [slot_t] of boolean;
  slot_desc: array [slot_t] of desc_t;

  active: boolean;
  playout: playout_t;
  cursor: pos_t;
  decide_channel: decide_req_t;
  decide_response: decide_rsp_t;

  unpack_queue: array [queue_index_t] of desc_t;
  unpack_count: queue_count_t;
  unpack_drop: boolean;


  accepted: count_t;
  classed: count_t;

-- Stream facts
function copies_allowed(m: msg_t): copies_t;
begin
  return (m = 0 ? COPIES : 1);
end;

function seq_of(m: msg_t): seq_t;
begin
  return (SEQ0 + m) % SEQ_MOD;
end;

function air_of(m: msg_t): 0..NMSG+AIR0;
begin
  return AIR0 + m;
end;

function gate_passed(x: pos_t; t: time_t): boolean;
begin
  return AIR0 + x - LATE + GUARD <= t;
end;

function offset_of(s: seq_t): seq_t;
begin
  return (s + SEQ_MOD - head) % SEQ_MOD;
end;

function stored_count(): 0..SLOTS;
var n: 0..SLOTS;
begin
  n := 0;
  for i: slot_t do
    if slot_valid[i] then n := n + 1; end;
  end;
  return n;
end;

-- Ownership
procedure move(c: cell_t; holder: owner_t; taker: owner_t);
begin
  if owner[c] != holder then
    error "cell is not held by the unit that hands it on";
  end;
  owner[c] := taker;
end;

procedure send_return(d: desc_t; holder: owner_t);
begin
  move(d.cell, holder, O_FREE);
end;

function occurrences(c: cell_t): 0..20;
var n: 0..20;
begin
  n := 0;
  if owner[c] = O_FREE then n := n + 1; end;
  for p: port_t do
    if !isundefined(port_queue[p].msg) & port_queue[p].cell = c then n := n + 1; end;
  end;
  if !isundefined(window_desc.msg) & !window_waiting & window_desc.cell = c then n := n + 1; end;
  if !isundefined(insert_channel.msg) & insert_channel.cell = c then n := n + 1; end;
  if !isundefined(insert_response.desc.msg) & insert_response.verdict != V_INSERTED
     & insert_response.desc.cell = c then n := n + 1; end;
  for i: slot_t do
    if slot_valid[i] & slot_desc[i].cell = c then n := n + 1; end;
  end;
  if !isundefined(decide_response.desc.msg) & decide_response.desc.cell = c then n := n + 1; end;
  for i: queue_index_t do
    if i < unpack_count & unpack_queue[i].cell = c then n := n + 1; end;
  end;
  return n;
end;

function free_cells(): 0..CELLS;
var n: 0..CELLS;
begin
  n := 0;
  for c: cell_t do
    if owner[c] = O_FREE then n := n + 1; end;
  end;
  return n;
end;

function in_flight(): 0..8;
var n: 0..8;
begin
  n := 0;
  for p: port_t do
    if !isundefined(port_queue[p].msg) then n := n + 1; end;
  end;
  if !isundefined(window_desc.msg) then n := n + 1; end;
  return n;
end;

function window_busy(): boolean;
begin
  return !isundefined(window_desc.msg);
end;

function quiet(): boolean;
begin
  return in_flight() = 0
       & isundefined(insert_channel.msg)
       & isundefined(insert_response.desc.msg)
       & isundefined(decide_channel.cursor)
       & isundefined(decide_response.outcome)
       & unpack_count = 0;
end;

-- Parser: one arrival per port at a time, the lowest free cell
ruleset m: msg_t; p: port_t do
  rule "arrive"
    isundefined(port_queue[p].msg)
    & copies[m] < copies_allowed(m)
    & p = copies[m]
    & now + EARLY + 1 >= air_of(m)
    & now <= air_of(m) - LATE + 1
  ==>
  var found: boolean;
  begin
    copies[m] := copies[m] + 1;
    found := false;
    for c: cell_t do
      if !found & owner[c] = O_FREE then
        found := true;
        owner[c] := O_PARSER;
        port_queue[p].msg := m;
        port_queue[p].cell := c;
        port_queue[p].arrival := now;
        accepted := accepted + 1;
      end;
    end;
  end;
end;

-- Window: class by time, then insert and class from the verdict
ruleset p: port_t do
  rule "window accepts"
    !isundefined(port_queue[p].msg)
    & isundefined(window_desc.msg)
  ==>
  var d: desc_t;
  begin
    d := port_queue[p];
    undefine port_queue[p];
    move(d.cell, O_PARSER, O_WINDOW);
    if !active | d.msg = NMSG
       | air_of(d.msg) > d.arrival + EARLY
       | air_of(d.msg) < d.arrival + LATE then
      classed := classed + 1;
      send_return(d, O_WINDOW);
    else
      window_desc := d;
      insert_channel := d;
      window_waiting := true;
    end;
  end;
end;

rule "window takes verdict"
  !isundefined(insert_response.desc.msg)
==>
var r: insert_rsp_t;
begin
  r := insert_response;
  undefine insert_response;
  if !window_waiting | r.desc.cell != window_desc.cell then
    error "insert response without a matching request";
  end;
  classed := classed + 1;
  if r.verdict != V_INSERTED then
    move(r.desc.cell, O_REORDER, O_WINDOW);
    send_return(r.desc, O_WINDOW);
  end;
  undefine window_desc;
  window_waiting := false;
end;

-- Reorder: one request at a time, either channel
rule "reorder inserts"
  !isundefined(insert_channel.msg)
==>
var d: desc_t;
    s: seq_t;
    v: verdict_t;
begin
  d := insert_channel;
  undefine insert_channel;
  if !isundefined(insert_response.desc.msg) then
    error "insert response lost";
  end;
  if gate_passed(d.msg, now) | d.msg < cursor then
    error "on-time message reaches reorder after its position was decided";
  end;
  move(d.cell, O_WINDOW, O_REORDER);
  s := seq_of(d.msg);
  if !anchored then
    head := (s + SEQ_MOD - BEHIND) % SEQ_MOD;
    anchored := true;
  end;
  if offset_of(s) >= SLOTS then
    v := V_OUTSIDE;
  elsif slot_valid[s % SLOTS] then
    v := V_DUPLICATE;
  else
    v := V_INSERTED;
    slot_valid[s % SLOTS] := true;
    slot_desc[s % SLOTS] := d;
  end;
  insert_response.verdict := v;
  insert_response.desc := d;
end;

rule "reorder decides"
  !isundefined(decide_channel.cursor)
==>
var q: decide_req_t;
    found: boolean;
    first: slot_t;
    s: seq_t;
    d: desc_t;
    gap: 0..NPOS;
begin
  q := decide_channel;
  undefine decide_channel;
  if !isundefined(decide_response.outcome) then
    error "decide response lost";
  end;
  found := false;
  if anchored then
    for k: slot_t do
      if !found & slot_valid[(head + k) % SLOTS] then
        found := true;
        first := (head + k) % SLOTS;
      end;
    end;
  end;
  if found then
    d := slot_desc[first];
    s := seq_of(d.msg);
  end;
  if !found then
    if q.stopping then
      decide_response.outcome := D_NONE;
    else
      decide_response.outcome := D_ZERO;
      decide_response.zero := q.ready;
    end;
  elsif q.stopping | d.msg < q.cursor then
    decide_response.outcome := D_DISCARD;
  elsif d.msg = q.cursor then
    decide_response.outcome := D_RELEASE;
  else
    gap := d.msg - q.cursor;
    decide_response.outcome := D_ZERO;
    decide_response.zero := (gap < q.ready ? gap : q.ready);
  end;
  if decide_response.outcome = D_RELEASE | decide_response.outcome = D_DISCARD then
    move(d.cell, O_REORDER, O_PLAYOUT);
    decide_response.desc := d;
    slot_valid[first] := false;
    undefine slot_desc[first];
    head := (s + 1) % SEQ_MOD;
  end;
  decide_response.empty := stored_count() = 0;
  if stored_count() = 0 then
    anchored := false;
    undefine head;
  end;
end;

-- Playout
rule "playout decides"
  playout = P_IDLE & active & cursor < NPOS
  & gate_passed(cursor, now)
  & unpack_count < UNPACK_DEPTH
==>
var ready: zero_t;
begin
  ready := 0;
  for x: pos_t do
    if x >= cursor & x < NPOS & gate_passed(x, now) & ready < ZMAX then
      ready := ready + 1;
    end;
  end;
  decide_channel.cursor := cursor;
  decide_channel.ready := ready;
  decide_channel.stopping := false;
  playout := P_WAIT;
end;

rule "playout starts the flush"
  playout = P_STOP_IDLE & !window_busy()
==>
begin
  decide_channel.cursor := cursor;
  decide_channel.ready := 0;
  decide_channel.stopping := true;
  playout := P_STOP_WAIT;
end;

rule "playout takes decision"
  !isundefined(decide_response.outcome)
==>
var r: decide_rsp_t;
begin
  r := decide_response;
  undefine decide_response;
  if playout != P_WAIT & playout != P_STOP_WAIT then
    error "decision without a request";
  end;
  switch r.outcome
  case D_RELEASE:
    if playout = P_STOP_WAIT | r.desc.msg != cursor then
      error "release away from the cursor";
    end;
    move(r.desc.cell, O_PLAYOUT, O_UNPACK);
    unpack_queue[unpack_count] := r.desc;
    unpack_count := unpack_count + 1;
    cursor := cursor + 1;
  case D_ZERO:
    if playout = P_STOP_WAIT | r.zero = 0 then
      error "bad zero run";
    end;
    for x: pos_t do
      if x >= cursor & x < cursor + r.zero & !gate_passed(x, now) then
        error "zero run before the gate";
      end;
    end;
    cursor := cursor + r.zero;
  case D_DISCARD:
    if playout = P_WAIT then
      error "an on-time message was discarded while the stream ran";
    end;
    send_return(r.desc, O_PLAYOUT);
  case D_NONE:
    if playout != P_STOP_WAIT then
      error "none while running";
    end;
  end;
  if playout = P_WAIT then
    playout := (active ? P_IDLE : P_STOP_IDLE);
  elsif r.outcome = D_NONE then
    playout := P_STOP_DRAIN;
    unpack_drop := true;
  else
    playout := P_STOP_IDLE;
  end;
end;

rule "stream disabled"
  active & now < TMAX
==>
begin
  active := false;
  if playout = P_IDLE then
    playout := P_STOP_IDLE;
  end;
end;

rule "playout stopped"
  playout = P_STOP_DRAIN & unpack_count = 0
==>
begin
  playout := P_STOPPED;
  unpack_drop := false;
end;

-- Unpack plays or drops the oldest command, then returns its chain
rule "unpack returns"
  unpack_count > 0
==>
begin
  send_return(unpack_queue[0], O_UNPACK);
  for i: queue_index_t do
    if i + 1 < unpack_count then
      unpack_queue[i] := unpack_queue[i + 1];
    end;
  end;
  unpack_count := unpack_count - 1;
  undefine unpack_queue[unpack_count];
end;

-- Time moves on only when no descriptor has been on its way for a whole unit
rule "tick"
  now < TMAX
  & forall p: port_t do isundefined(port_queue[p].msg) | port_queue[p].arrival = now end
  & (isundefined(window_desc.msg) | window_desc.arrival = now)
==>
begin
  now := now + 1;
end;

rule "finished"
  now = TMAX & quiet() & (playout = P_STOPPED | (playout = P_IDLE & cursor = NPOS))
==>
begin
end;

startstate
begin
  now := 0;
  for c: cell_t do owner[c] := O_FREE; end;
  for m: msg_t do copies[m] := 0; end;
  for p: port_t do undefine port_queue[p]; end;
  undefine window_desc;
  window_waiting := false;
  undefine insert_channel;
  undefine insert_response;
  undefine head;
  anchored := false;
  for i: slot_t do
    slot_valid[i] := false;
    undefine slot_desc[i];
  end;
  active := true;
  playout := P_IDLE;
  cursor := 0;
  undefine decide_channel;
  undefine decide_response;
  for i: queue_index_t do undefine unpack_queue[i]; end;
  unpack_count := 0;
  unpack_drop := false;
  accepted := 0;
  classed := 0;
end;

invariant "every cell is free or held by exactly one unit"
  forall c: cell_t do occurrences(c) = 1 end;

invariant "every accepted arrival is classed once"
  accepted = classed + in_flight();

invariant "anchored exactly while a message is stored"
  anchored = (stored_count() > 0);

invariant "stored messages lie in the window"
  forall i: slot_t do
    slot_valid[i] -> (offset_of(seq_of(slot_desc[i].msg)) < SLOTS
                      & seq_of(slot_desc[i].msg) % SLOTS = i)
  end;

invariant "stored messages are not behind the cursor"
  forall i: slot_t do
    slot_valid[i] & playout != P_STOP_IDLE & playout != P_STOP_WAIT -> slot_desc[i].msg >= cursor
  end;

invariant "quiet and done means every cell is free"
  (quiet() & (playout = P_STOPPED | (playout = P_IDLE & cursor = NPOS & now = TMAX)))
  -> free_cells() = CELLS;
