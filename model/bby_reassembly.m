-- Reassembly table with its join writes and chain returns

const
  STREAMS: 2;
  SEQ_MOD: 4;
  HALF: 2;
  STALE: 1;
  -- Stream 0 uses sequence numbers 0 and 1, the other streams 0 only
  SEQS: 2;
  FRAGS: 3;
  ENTRIES: 2;
  PORTS: 2;
  RET_DEPTH: 1;
  -- Set JOIN_WAIT to false to let a dropped entry return chains while its
  -- joins are still on their way to the link RAM
  JOIN_WAIT: true;
  -- Set DESC_WAIT to false to let a complete entry leave with joins pending
  DESC_WAIT: true;
  -- Fragment 0 of the last stream may carry a sample count that the
  -- message's bytes do not match, and fragment 1 may carry a second E
  MALFORMED: false;

type
  stream_t: 0..STREAMS-1;
  seq_t: 0..SEQ_MOD-1;
  sub_t: 0..FRAGS-1;
  entry_t: 0..ENTRIES-1;
  port_t: 0..PORTS-1;
  ret_count_t: 0..RET_DEPTH;
  joins_t: 0..FRAGS-1;
  run_e: enum { RUNNING, STOPPING, STOPPED };
  state_e: enum { E_FREE, E_ACTIVE, E_COMPLETE, E_DROPPED };

  input_r: record
    stream: stream_t;
    seq: seq_t;
    sub: sub_t;
    last: boolean;
    length_ok: boolean;
  end;

  -- A fragment's chain is named by its place in the table. The join of
  -- fragments k and k + 1 is pending from the table's write until the link
  -- RAM takes it.
  entry_r: record
    state: state_e;
    stream: stream_t;
    seq: seq_t;
    held: array [sub_t] of boolean;
    pending: array [sub_t] of boolean;
    landed: joins_t;
    last: sub_t;
    length_ok: boolean;
    claimed: boolean;
  end;

var
  run: array [stream_t] of run_e;
  newest: array [stream_t] of seq_t;

  waiting: array [port_t] of input_r;
  entry: array [entry_t] of entry_r;
  oldest: entry_t;
  ret_count: ret_count_t;

-- Helpers
function live(e: entry_t): boolean;
begin
  return entry[e].state = E_ACTIVE | entry[e].state = E_COMPLETE;
end;

function stale(s: stream_t; q: seq_t): boolean;
var d: seq_t;
begin
  if isundefined(newest[s]) then return false; end;
  d := (newest[s] + SEQ_MOD - q) % SEQ_MOD;
  return d >= STALE & d <= HALF;
end;

function newer(s: stream_t; q: seq_t): boolean;
var d: seq_t;
begin
  if isundefined(newest[s]) then return true; end;
  d := (q + SEQ_MOD - newest[s]) % SEQ_MOD;
  return d >= 1 & d < HALF;
end;

function joins_pending(e: entry_t): boolean;
begin
  return exists k: sub_t do entry[e].pending[k] end;
end;

function complete(e: entry_t): boolean;
begin
  if isundefined(entry[e].last) then return false; end;
  return forall k: sub_t do k <= entry[e].last -> entry[e].held[k] end;
end;

function highest_held(e: entry_t): sub_t;
var h: sub_t;
begin
  h := 0;
  for k: sub_t do
    if entry[e].held[k] then h := k; end;
  end;
  return h;
end;

function busy(s: stream_t): boolean;
var b: boolean;
begin
  b := false;
  for e: entry_t do
    if entry[e].state != E_FREE then
      if entry[e].stream = s then b := true; end;
    end;
  end;
  for p: port_t do
    if !isundefined(waiting[p].stream) then
      if waiting[p].stream = s then b := true; end;
    end;
  end;
  return b;
end;

procedure clear_entry(e: entry_t);
begin
  if joins_pending(e) then
    error "entry freed before its joins have landed";
  end;
  undefine entry[e];
  entry[e].state := E_FREE;
  entry[e].claimed := false;
  entry[e].landed := 0;
  for k: sub_t do
    entry[e].held[k] := false;
    entry[e].pending[k] := false;
  end;
end;

procedure drop_entry(e: entry_t);
begin
  entry[e].state := E_DROPPED;
  undefine entry[e].last;
  undefine entry[e].length_ok;
  undefine oldest;
end;

procedure push_join(e: entry_t; k: sub_t);
begin
  if entry[e].pending[k] then
    error "fragments joined twice";
  end;
  entry[e].pending[k] := true;
end;

procedure push_return();
begin
  if ret_count = RET_DEPTH then
    error "return queue overflows";
  end;
  ret_count := ret_count + 1;
end;

-- The newest sequence number moves, and every entry now behind it goes
procedure advance(s: stream_t; q: seq_t);
begin
  if newer(s, q) then
    newest[s] := q;
    for e: entry_t do
      if entry[e].state = E_ACTIVE then
        if entry[e].stream = s & stale(s, entry[e].seq) then
          drop_entry(e);
        end;
      end;
    end;
  end;
end;

-- One fragment through the read-modify-write stage. It returns false while
-- the fragment waits for the entry it evicted to be freed.
function take_fragment(f: input_r): boolean;
var
    found: boolean;
    e: entry_t;
    slot_found: boolean;
    waiting: boolean;
    victim_found: boolean;
    victim: entry_t;
    k: sub_t;
begin
  k := f.sub;

  -- Not running, or stale
  if run[f.stream] != RUNNING | stale(f.stream, f.seq) then
    push_return();
    return true;
  end;
  advance(f.stream, f.seq);

  -- Lookup
  found := false;
  for i: entry_t do
    if live(i) then
      if entry[i].stream = f.stream & entry[i].seq = f.seq then
        if found then error "two entries hold one message"; end;
        found := true;
        e := i;
      end;
    end;
  end;

  if found then
    -- Duplicate, or anything for an entry that is already complete
    if entry[e].held[k] | entry[e].state = E_COMPLETE then
      push_return();
      return true;
    end;

    entry[e].held[k] := true;

    -- Second E, E below a held subsequence, or past the last
    if f.last & !isundefined(entry[e].last) then
      drop_entry(e);
      return true;
    end;
    if f.last & highest_held(e) > k then
      drop_entry(e);
      return true;
    end;
    if !isundefined(entry[e].last) then
      if entry[e].last < k then
        drop_entry(e);
        return true;
      end;
    end;
  else
    slot_found := false;
    waiting := false;
    for i: entry_t do
      if entry[i].state = E_FREE & !slot_found then
        slot_found := true;
        e := i;
      end;
      if entry[i].state = E_DROPPED & entry[i].claimed then waiting := true; end;
    end;

    if !slot_found then
      if waiting then return false; end;

      -- Evict the oldest entry still in progress, then wait for its slot
      victim_found := false;
      if !isundefined(oldest) then
        if entry[oldest].state = E_ACTIVE then
          victim_found := true;
          victim := oldest;
        end;
      end;
      for i: entry_t do
        if entry[i].state = E_ACTIVE & !victim_found then
          victim_found := true;
          victim := i;
        end;
      end;
      if victim_found then
        drop_entry(victim);
        entry[victim].claimed := true;
        return false;
      end;

      -- Every entry is complete or being freed
      push_return();
      return true;
    end;

    -- Create
    for i: entry_t do
      if i != e & entry[i].state != E_FREE then oldest := i; end;
    end;
    entry[e].state := E_ACTIVE;
    entry[e].stream := f.stream;
    entry[e].seq := f.seq;
    entry[e].claimed := false;
    entry[e].landed := 0;
    entry[e].held[k] := true;
  end;

  if f.last then entry[e].last := k; end;
  if k = 0 then entry[e].length_ok := f.length_ok; end;

  -- Join to the neighbours already held
  if k > 0 then
    if entry[e].held[k - 1] then push_join(e, k - 1); end;
  end;
  if k < FRAGS - 1 then
    if entry[e].held[k + 1] then push_join(e, k); end;
  end;

  -- Complete, length checked
  if complete(e) then
    if entry[e].length_ok then
      entry[e].state := E_COMPLETE;
      undefine oldest;
    else
      drop_entry(e);
    end;
  end;
  return true;
end;

-- Arrivals, each taken by the read-modify-write stage as it comes. A
-- fragment that has evicted an entry waits on its port.
ruleset p: port_t; s: stream_t; q: 0..SEQS-1; k: sub_t; last: boolean;
        length_ok: boolean do
  rule "table takes a fragment"
    isundefined(waiting[p].stream) & ret_count < RET_DEPTH & (s > 0 -> q = 0)
    & (k = FRAGS - 1 -> last) & (k = 0 -> !last) & ((last & k < FRAGS - 1) -> MALFORMED)
    & (!length_ok -> (MALFORMED & k = 0 & s = STREAMS - 1))
  ==>
  var f: input_r;
  begin
    f.stream := s;
    f.seq := q;
    f.sub := k;
    f.last := last;
    f.length_ok := length_ok;
    if !take_fragment(f) then
      waiting[p] := f;
    end;
  end;
end;

ruleset p: port_t do
  rule "table retries a waiting fragment"
    !isundefined(waiting[p].stream) & ret_count < RET_DEPTH
  ==>
  begin
    if take_fragment(waiting[p]) then
      undefine waiting[p];
    end;
  end;
end;

ruleset s: stream_t; q: 0..SEQS-1 do
  rule "table passes a message"
    s > 0 -> q = 0
  ==>
  begin
    if run[s] = RUNNING then advance(s, q); end;
  end;
end;

ruleset s: stream_t do
  -- The table drops the stream's entries in the cycle it sees the stop
  rule "stream stops"
    run[s] = RUNNING
  ==>
  begin
    run[s] := STOPPING;
    for e: entry_t do
      if entry[e].state = E_ACTIVE then
        if entry[e].stream = s then drop_entry(e); end;
      end;
    end;
  end;

  rule "stop finishes"
    run[s] = STOPPING & !busy(s)
  ==>
  begin
    run[s] := STOPPED;
    undefine newest[s];
  end;

  rule "stream starts"
    run[s] = STOPPED
  ==>
  begin
    run[s] := RUNNING;
  end;
end;

ruleset e: entry_t do
  rule "table times out an entry"
    entry[e].state = E_ACTIVE
  ==>
  begin
    drop_entry(e);
  end;

  rule "table completes an entry"
    entry[e].state = E_COMPLETE & (DESC_WAIT -> !joins_pending(e))
  ==>
  begin
    if joins_pending(e) then
      error "descriptor leaves before its joins have landed";
    end;
    if entry[e].landed != entry[e].last then
      error "descriptor leaves with a fragment not joined";
    end;
    clear_entry(e);
  end;

  rule "table returns a chain"
    entry[e].state = E_DROPPED & ret_count < RET_DEPTH
    & (JOIN_WAIT -> !joins_pending(e))
  ==>
  var k: sub_t;
      found: boolean;
  begin
    found := false;
    for j: sub_t do
      if entry[e].held[j] & !found then
        found := true;
        k := j;
      end;
    end;
    if entry[e].pending[k] then
      error "chain returned before its join has landed";
    end;
    if k > 0 then
      if entry[e].pending[k - 1] then
        error "chain returned before its join has landed";
      end;
    end;
    push_return();
    entry[e].held[k] := false;
    if forall j: sub_t do !entry[e].held[j] end then
      clear_entry(e);
    end;
  end;
end;

-- Cell manager and window, which take requests in some later cycle
ruleset e: entry_t; k: sub_t do
  rule "join lands"
    entry[e].pending[k]
  ==>
  begin
    if k = FRAGS - 1 then
      error "join of the last fragment";
    elsif entry[e].state = E_FREE | !entry[e].held[k] | !entry[e].held[k + 1] then
      error "join lands on a chain the table does not hold";
    end;
    entry[e].pending[k] := false;
    entry[e].landed := entry[e].landed + 1;
  end;
end;

rule "return lands"
  ret_count > 0
==>
begin
  ret_count := ret_count - 1;
end;

startstate
begin
  for s: stream_t do
    run[s] := RUNNING;
    undefine newest[s];
  end;
  for p: port_t do
    undefine waiting[p];
  end;
  for e: entry_t do
    undefine entry[e];
    entry[e].state := E_FREE;
    entry[e].claimed := false;
    entry[e].landed := 0;
    for k: sub_t do
      entry[e].held[k] := false;
      entry[e].pending[k] := false;
    end;
  end;
  undefine oldest;
  ret_count := 0;
end;

invariant "one entry per message"
  forall e1: entry_t do
    forall e2: entry_t do
      (e1 != e2 & live(e1) & live(e2))
        -> !(entry[e1].stream = entry[e2].stream & entry[e1].seq = entry[e2].seq)
    end
  end;

invariant "no entry in progress lies behind the newest"
  forall e: entry_t do
    entry[e].state = E_ACTIVE -> !stale(entry[e].stream, entry[e].seq)
  end;

invariant "a stopped stream has no entry"
  forall s: stream_t do
    run[s] = STOPPED
      -> (isundefined(newest[s])
          & forall e: entry_t do entry[e].state != E_FREE -> entry[e].stream != s end)
  end;

invariant "a complete entry holds its whole message"
  forall e: entry_t do
    entry[e].state = E_COMPLETE -> (complete(e) & entry[e].length_ok)
  end;

invariant "an entry in the table holds a chain"
  forall e: entry_t do
    entry[e].state != E_FREE -> exists k: sub_t do entry[e].held[k] end
  end;

invariant "a free entry holds nothing"
  forall e: entry_t do
    entry[e].state = E_FREE
      -> forall k: sub_t do
           !entry[e].held[k] & !entry[e].pending[k]
         end
  end;

invariant "a join is made only between two held fragments"
  forall e: entry_t do
    !entry[e].pending[FRAGS - 1]
    & forall k: 0..FRAGS-2 do
        entry[e].pending[k] -> (entry[e].held[k] & entry[e].held[k + 1])
      end
  end;
