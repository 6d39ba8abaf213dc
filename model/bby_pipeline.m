-- Cycle model of the reorder pipeline with its tables, the insert and
-- decide channels, and the cell manager's two free lists

const
  STREAMS: 2;
  SEQ_MOD: 4;
  SLOTS: 2;
  BEHIND: 0;
  CELLS: 2;
  PORTS: 2;
  LISTS: 2;
  STAGES: 4;
  WAIT_MAX: 12;
  -- Set LOCK to false to see both review findings on the per-stream lock
  LOCK: true;
  -- Set BYPASS to false to see a one-cell list read the link a splice writes
  BYPASS: true;

type
  stream_t: 0..STREAMS-1;
  seq_t: 0..SEQ_MOD-1;
  slot_t: 0..SLOTS-1;
  cell_t: 0..CELLS-1;
  port_t: 0..PORTS-1;
  list_t: 0..LISTS-1;
  stage_t: 1..STAGES;
  count_t: 0..CELLS;
  wait_t: 0..WAIT_MAX;

  kind_t: enum { K_INSERT, K_DECIDE };
  owner_t: enum { O_LIST0, O_LIST1, O_PARSER, O_WINDOW, O_REORDER, O_RETURN };
  arrival_t: enum { A_NONE, A_PORT0, A_PORT1 };
  request_t: enum { Q_NONE, Q_DECIDE, Q_STOP };

  desc_t: record
    stream: stream_t;
    seq: seq_t;
    cell: cell_t;
  end;

  op_t: record
    kind: kind_t;
    desc: desc_t;
    stopping: boolean;
    -- state read in stage 1
    head: seq_t;
    anchored: boolean;
    occupied: array [slot_t] of boolean;
    -- decide result
    found: boolean;
    slot: slot_t;
    cell: cell_t;
  end;

  list_state_t: record
    count: count_t;
    head: cell_t;
    tail: cell_t;
    next: cell_t;
    next_valid: boolean;
    read_pending: boolean;
    read_data: cell_t;
  end;

var
  owner: array [cell_t] of owner_t;
  link: array [cell_t] of cell_t;
  list: array [list_t] of list_state_t;

  port_desc: array [port_t] of desc_t;
  window_turn: port_t;
  decide_turn: boolean;
  insert_channel: desc_t;
  decide_channel: record stream: stream_t; stopping: boolean; end;
  insert_wait: wait_t;
  decide_wait: wait_t;

  head: array [stream_t] of seq_t;
  anchored: array [stream_t] of boolean;
  occupied: array [stream_t] of array [slot_t] of boolean;
  ram: array [stream_t] of array [slot_t] of cell_t;
  locked: array [stream_t] of boolean;
  stage: array [stage_t] of op_t;

  window_return: cell_t;
  playout_return: cell_t;

function list_owner(l: list_t): owner_t;
begin
  return (l = 0 ? O_LIST0 : O_LIST1);
end;

procedure move(c: cell_t; holder: owner_t; taker: owner_t);
begin
  if owner[c] != holder then
    error "cell is not held by the unit that hands it on";
  end;
  owner[c] := taker;
end;

function offset(s: stream_t; q: seq_t): seq_t;
begin
  return (q + SEQ_MOD - head[s]) % SEQ_MOD;
end;

function seq_in_slot(s: stream_t; i: slot_t): seq_t;
begin
  return (head[s] + (i + SLOTS - head[s] % SLOTS) % SLOTS) % SEQ_MOD;
end;

function in_pipeline(s: stream_t): 0..STAGES+1;
var n: 0..STAGES+1;
begin
  n := 0;
  for i: stage_t do
    if !isundefined(stage[i].kind) & stage[i].desc.stream = s then n := n + 1; end;
  end;
  return n;
end;

-- Cell manager, one clock
procedure pop(l: list_t; var c: cell_t);
begin
  c := list[l].head;
  -- An empty list keeps no registers in the model, so its stale head
  -- and tail cannot be told apart from the reset values
  if list[l].count = 1 then
    undefine list[l].head;
    undefine list[l].tail;
    undefine list[l].next;
    list[l].next_valid := false;
  else
    list[l].head := list[l].next;
    list[l].next_valid := false;
    undefine list[l].next;
    if list[l].count > 2 then
      list[l].read_pending := true;
      list[l].read_data := link[list[l].head];
    end;
  end;
  list[l].count := list[l].count - 1;
end;

procedure splice(l: list_t; c: cell_t);
begin
  if list[l].count = 0 then
    list[l].head := c;
    list[l].tail := c;
  else
    -- The head of a one-cell list is the tail whose link this splice
    -- writes, so its next is taken from the splice, not from a read
    if list[l].count = 1 then
      if BYPASS then
        list[l].next := c;
        list[l].next_valid := true;
      else
        list[l].read_pending := true;
        list[l].read_data := link[list[l].head];
      end;
    end;
    link[list[l].tail] := c;
    list[l].tail := c;
  end;
  list[l].count := list[l].count + 1;
end;

function can_pop(l: list_t): boolean;
begin
  return list[l].count = 1 | (list[l].count >= 2 & list[l].next_valid);
end;

-- One clock of the whole block; the parameters are the inputs of the cycle
ruleset arrival: arrival_t; stream: stream_t; seq: seq_t;
        request: request_t; decide_stream: stream_t do
  rule "clock"
    (arrival = A_NONE -> (stream = 0 & seq = 0))
    & (stream = 1 -> seq < 2)
    & (request = Q_NONE -> decide_stream = 0)
    & (arrival != A_NONE -> (can_pop(0) | can_pop(1))
                            & isundefined(port_desc[(arrival = A_PORT0 ? 0 : 1)].stream))
  ==>
  var p: port_t;
      c: cell_t;
      pop_list: list_t;
      op: op_t;
      done: op_t;
      was_locked: array [stream_t] of boolean;
      take_insert: boolean;
      take_decide: boolean;
      verdict_inserted: boolean;
      slot: slot_t;
      k: seq_t;
      first: slot_t;
      found: boolean;
      empty: boolean;
  begin
    for s: stream_t do was_locked[s] := locked[s]; end;

    -- Stage 1 reads the tables as they stand at the start of the cycle
    op := stage[1];
    if !isundefined(op.kind) then
      op.anchored := anchored[op.desc.stream];
      if op.anchored then
        op.head := head[op.desc.stream];
      end;
      for i: slot_t do
        op.occupied[i] := occupied[op.desc.stream][i];
      end;
      if op.kind = K_DECIDE then
        found := false;
        if op.anchored then
          for j: slot_t do
            if !found & op.occupied[(op.head + j) % SLOTS] then
              found := true;
              op.slot := (op.head + j) % SLOTS;
            end;
          end;
        end;
        op.found := found;
      end;
    end;

    -- Link reads issued last cycle land
    for i: list_t do
      if list[i].read_pending then
        list[i].next := list[i].read_data;
        list[i].next_valid := true;
        list[i].read_pending := false;
        undefine list[i].read_data;
      end;
    end;

    -- A message ends on a port and pops a cell
    if arrival != A_NONE then
      p := (arrival = A_PORT0 ? 0 : 1);
      if isundefined(port_desc[p].stream) then
        pop_list := (can_pop(0) ? 0 : 1);
        pop(pop_list, c);
        move(c, list_owner(pop_list), O_PARSER);
        port_desc[p].stream := stream;
        port_desc[p].seq := seq;
        port_desc[p].cell := c;
      end;
    end;

    -- Last cycle's returns splice in the same cycle, window onto list 0
    if !isundefined(window_return) then
      move(window_return, O_RETURN, O_LIST0);
      splice(0, window_return);
      undefine window_return;
    end;
    if !isundefined(playout_return) then
      move(playout_return, O_RETURN, O_LIST1);
      splice(1, playout_return);
      undefine playout_return;
    end;

    -- Stage 4: decide commit
    if !isundefined(stage[4].kind) then
      done := stage[4];
      if done.found then
        if !occupied[done.desc.stream][done.slot]
           | ram[done.desc.stream][done.slot] != done.cell then
          error "decide releases a slot that no longer holds its message";
        end;
        found := false;
        for j: slot_t do
          if !found & occupied[done.desc.stream][(head[done.desc.stream] + j) % SLOTS] then
            found := true;
            first := (head[done.desc.stream] + j) % SLOTS;
          end;
        end;
        if first != done.slot then
          error "release out of sequence order";
        end;
        k := seq_in_slot(done.desc.stream, done.slot);
        occupied[done.desc.stream][done.slot] := false;
        undefine ram[done.desc.stream][done.slot];
        head[done.desc.stream] := (k + 1) % SEQ_MOD;
        move(done.cell, O_REORDER, O_RETURN);
        playout_return := done.cell;
        empty := true;
        for i: slot_t do
          if occupied[done.desc.stream][i] then empty := false; end;
        end;
        if empty then
          anchored[done.desc.stream] := false;
          undefine head[done.desc.stream];
        end;
      else
        for i: slot_t do
          if occupied[done.desc.stream][i] then
            error "decide found nothing in a stream that holds a message";
          end;
        end;
      end;
      if LOCK then locked[done.desc.stream] := false; end;
    end;

    -- Stage 2: the one RAM access, insert write or decide read
    if !isundefined(stage[2].kind) then
      done := stage[2];
      if done.kind = K_DECIDE then
        if done.found then
          stage[2].cell := ram[done.desc.stream][done.slot];
        end;
      else
        verdict_inserted := false;
        slot := done.desc.seq % SLOTS;
        if !done.anchored then
          verdict_inserted := true;
          head[done.desc.stream] := (done.desc.seq + SEQ_MOD - BEHIND) % SEQ_MOD;
          anchored[done.desc.stream] := true;
        elsif (done.desc.seq + SEQ_MOD - done.head) % SEQ_MOD < SLOTS & !done.occupied[slot] then
          verdict_inserted := true;
        end;
        if verdict_inserted then
          if occupied[done.desc.stream][slot] then
            error "insert overwrites a stored message";
          end;
          occupied[done.desc.stream][slot] := true;
          ram[done.desc.stream][slot] := done.desc.cell;
          move(done.desc.cell, O_WINDOW, O_REORDER);
        else
          move(done.desc.cell, O_WINDOW, O_RETURN);
          window_return := done.desc.cell;
        end;
        if LOCK then locked[done.desc.stream] := false; end;
      end;
    end;

    -- Advance, an insert leaves after stage 2
    stage[4] := stage[3];
    stage[3] := stage[2];
    if !isundefined(stage[3].kind) then
      if stage[3].kind = K_INSERT then
        undefine stage[3];
      else
        undefine stage[3].head;
        undefine stage[3].anchored;
        undefine stage[3].occupied;
        undefine stage[3].desc.seq;
        undefine stage[3].desc.cell;
      end;
    end;
    stage[2] := op;
    undefine stage[1];

    -- Admission, one operation a cycle, never a stream locked at the start of the cycle
    take_insert := !isundefined(insert_channel.stream) & !(was_locked[insert_channel.stream] | locked[insert_channel.stream]);
    take_decide := !isundefined(decide_channel.stream) & !(was_locked[decide_channel.stream] | locked[decide_channel.stream]);
    if take_insert & take_decide then
      take_insert := !decide_turn;
      take_decide := decide_turn;
    end;
    if take_insert | take_decide then
      decide_turn := take_insert;
    end;
    if take_insert then
      stage[1].kind := K_INSERT;
      stage[1].desc := insert_channel;
      stage[1].stopping := false;
      if LOCK then locked[insert_channel.stream] := true; end;
      undefine insert_channel;
    elsif take_decide then
      stage[1].kind := K_DECIDE;
      stage[1].desc.stream := decide_channel.stream;
      stage[1].stopping := decide_channel.stopping;
      if LOCK then locked[decide_channel.stream] := true; end;
      undefine decide_channel;
    end;

    -- A request left waiting too long means the pipeline is stuck
    if isundefined(insert_channel.stream) then
      insert_wait := 0;
    elsif insert_wait = WAIT_MAX then
      error "an insert waits forever";
    else
      insert_wait := insert_wait + 1;
    end;
    if isundefined(decide_channel.stream) then
      decide_wait := 0;
    elsif decide_wait = WAIT_MAX then
      error "a decide waits forever";
    else
      decide_wait := decide_wait + 1;
    end;

    -- Window merge, one descriptor a cycle, alternating ports
    if isundefined(insert_channel.stream) then
      for j: port_t do
        p := (window_turn + j) % PORTS;
        if isundefined(insert_channel.stream) & !isundefined(port_desc[p].stream) then
          insert_channel := port_desc[p];
          move(port_desc[p].cell, O_PARSER, O_WINDOW);
          undefine port_desc[p];
          window_turn := (p + 1) % PORTS;
        end;
      end;
    end;

    -- Playout asks and holds its request until it is taken
    if request != Q_NONE & isundefined(decide_channel.stream) then
      decide_channel.stream := decide_stream;
      decide_channel.stopping := (request = Q_STOP);
    end;
  end;
end;

startstate
begin
  for c: cell_t do undefine link[c]; end;
  -- List 0 holds every cell, list 1 is empty with its registers at reset
  for c: cell_t do
    owner[c] := O_LIST0;
    if c + 1 < CELLS then link[c] := c + 1; end;
  end;
  list[0].count := CELLS;
  list[0].head := 0;
  list[0].tail := CELLS - 1;
  list[0].next := 1;
  list[0].next_valid := true;
  list[0].read_pending := false;
  undefine list[0].read_data;
  list[1].count := 0;
  list[1].head := 0;
  list[1].tail := 0;
  undefine list[1].next;
  list[1].next_valid := false;
  list[1].read_pending := false;
  undefine list[1].read_data;
  for p: port_t do undefine port_desc[p]; end;
  window_turn := 0;
  decide_turn := false;
  undefine insert_channel;
  undefine decide_channel;
  insert_wait := 0;
  decide_wait := 0;
  for s: stream_t do
    undefine head[s];
    anchored[s] := false;
    for i: slot_t do
      occupied[s][i] := false;
      undefine ram[s][i];
    end;
    locked[s] := false;
  end;
  for i: stage_t do undefine stage[i]; end;
  undefine window_return;
  undefine playout_return;
end;

-- Ownership and accounting
function occurrences(c: cell_t): 0..20;
var n: 0..20;
    x: cell_t;
begin
  n := 0;
  for l: list_t do
    if list[l].count > 0 then
      x := list[l].head;
      for j: 1..CELLS do
        if j <= list[l].count then
          if x = c then n := n + 1; end;
          if j < list[l].count then
            if j = 1 & list[l].next_valid then
              x := list[l].next;
            else
              x := link[x];
            end;
          end;
        end;
      end;
    end;
  end;
  for p: port_t do
    if !isundefined(port_desc[p].cell) & port_desc[p].cell = c then n := n + 1; end;
  end;
  if !isundefined(insert_channel.cell) & insert_channel.cell = c then n := n + 1; end;
  for i: stage_t do
    if !isundefined(stage[i].kind) & stage[i].kind = K_INSERT & stage[i].desc.cell = c then n := n + 1; end;
  end;
  for s: stream_t do
    for i: slot_t do
      if occupied[s][i] & ram[s][i] = c then n := n + 1; end;
    end;
  end;
  if !isundefined(window_return) & window_return = c then n := n + 1; end;
  if !isundefined(playout_return) & playout_return = c then n := n + 1; end;
  return n;
end;

invariant "every cell is free or held exactly once"
  forall c: cell_t do occurrences(c) = 1 end;

function list_cells(l: list_t): count_t;
var n: count_t;
begin
  n := 0;
  for c: cell_t do
    if owner[c] = list_owner(l) then n := n + 1; end;
  end;
  return n;
end;

invariant "free plus held is the total"
  forall l: list_t do list[l].count = list_cells(l) end;

invariant "a stored link matches the prefetched next"
  forall l: list_t do
    (list[l].count >= 2 & list[l].next_valid) -> link[list[l].head] = list[l].next
  end;

invariant "at most one operation per stream in flight"
  LOCK -> forall s: stream_t do in_pipeline(s) <= 1 end;

invariant "anchored exactly while a message is stored"
  forall s: stream_t do
    anchored[s] = (exists i: slot_t do occupied[s][i] end)
  end;
