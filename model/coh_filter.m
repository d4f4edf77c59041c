-- Snoop filter slice pipeline

const
  HOSTS: 2;
  LINES: 3;         -- all three map to the one set
  WAYS: 1;
  MAX_LAT: 2;       -- filter RAM read latency, 1 or 2 by start state
  SNP_CAP: 1;       -- snoops in flight to a host
  QUEUE_CAP: 4;

  HOST_TRK: 2;      -- per host
  POOL_TRK: 3;      -- for both hosts
  NUM_TRK: POOL_TRK + 1;   -- and the eviction tracker

type
  host_t: scalarset(HOSTS);
  line_t: scalarset(LINES);
  trk_t: scalarset(NUM_TRK);
  way_t: 0 .. WAYS - 1;
  lat_t: 1 .. MAX_LAT;
  count_t: 0 .. NUM_TRK;

  cache_t: enum { C_I, C_S, C_EC, C_ED };
  read_t: enum { R_NONE, R_SHARED, R_OWN };
  kind_t: enum { K_RD, K_OWN, K_WB, K_EVICT };
  phase_t: enum { T_FREE, T_CHAIN, T_QUEUE, T_PIPE, T_EVWAIT, T_PARKED,
                  T_SNOOP, T_RESPOND };

  entry_t: record
    valid: boolean;
    tag: line_t;
    holders: array [host_t] of boolean;
    excl: boolean;
    evicting: boolean;
    waiter: trk_t;
  end;

  set_t: array [way_t] of entry_t;

  stage_t: record
    valid: boolean;
    id: trk_t;
    data: set_t;       -- the set as the RAM read it
  end;

  host_state_t: record
    cache: array [line_t] of cache_t;
    rd: array [line_t] of read_t;
    wb: array [line_t] of boolean;
    wb_fresh: array [line_t] of boolean;
    snp: array [0 .. SNP_CAP - 1] of line_t;
    snp_n: 0 .. SNP_CAP;
  end;

  tracker_t: record
    phase: phase_t;
    kind: kind_t;
    host: host_t;
    line: line_t;
    second: boolean;     -- eviction tracker on its install pass
    way: way_t;          -- the eviction's way
    to_send: array [host_t] of boolean;
    pending: array [host_t] of boolean;
    excl: boolean;
    has_data: boolean;
    fresh: boolean;
    written: boolean;
    rd_fresh: boolean;
  end;

  chain_t: record
    q: array [0 .. NUM_TRK - 1] of trk_t;
    n: count_t;
  end;

var
  lat: lat_t;
  set: set_t;
  stage: array [lat_t] of stage_t;
  queue: array [0 .. QUEUE_CAP - 1] of trk_t;
  queue_n: 0 .. QUEUE_CAP;
  trk: array [trk_t] of tracker_t;
  chain: array [line_t] of chain_t;
  host: array [host_t] of host_state_t;
  mem_fresh: array [line_t] of boolean;

function holds(h: host_t; l: line_t): boolean;
begin
  return host[h].cache[l] != C_I;
end;

function named(h: host_t; l: line_t): boolean;
begin
  return exists w: way_t do
    set[w].valid & set[w].tag = l & set[w].holders[h]
  end;
end;

function snoop_pending(h: host_t; l: line_t): boolean;
begin
  if chain[l].n = 0 then
    return false;
  end;
  return trk[chain[l].q[0]].phase = T_SNOOP & trk[chain[l].q[0]].pending[h];
end;

function trk_count(h: host_t): count_t;
var n: count_t;
begin
  n := 0;
  for t: trk_t do
    if trk[t].phase != T_FREE & trk[t].kind != K_EVICT then
      if trk[t].host = h then
        n := n + 1;
      end;
    end;
  end;
  return n;
end;

-- A host may send while it and the pool have a free tracker
function host_busy(h: host_t): boolean;
var n: count_t;
begin
  n := 0;
  for t: trk_t do
    if trk[t].phase != T_FREE & trk[t].kind != K_EVICT then
      n := n + 1;
    end;
  end;
  return n = POOL_TRK | trk_count(h) = HOST_TRK;
end;

function evict_busy(): boolean;
begin
  return exists t: trk_t do trk[t].phase != T_FREE & trk[t].kind = K_EVICT end;
end;

procedure clear_entry(var e: entry_t);
begin
  undefine e;
  e.valid := false;
  e.evicting := false;
  e.excl := false;
  for h: host_t do
    e.holders[h] := false;
  end;
end;

-- Free an entry, keeping the tag and reservation of an evicting way
procedure free_entry(var e: entry_t);
begin
  e.valid := false;
  e.excl := false;
  for h: host_t do
    e.holders[h] := false;
  end;
  if !e.evicting then
    undefine e.tag;
    undefine e.waiter;
  end;
end;

-- Make every other copy of a line stale
procedure stale_copies(l: line_t);
begin
  mem_fresh[l] := false;
  for h: host_t do
    if host[h].wb[l] then
      host[h].wb_fresh[l] := false;
    end;
  end;
  for t: trk_t do
    if trk[t].phase != T_FREE then
      if trk[t].line = l then
        if trk[t].has_data | trk[t].kind = K_WB then
          trk[t].fresh := false;
        end;
      end;
    end;
  end;
end;

procedure pop_snoop(h: host_t);
begin
  for i: 0 .. SNP_CAP - 1 do
    if i + 1 < host[h].snp_n then
      host[h].snp[i] := host[h].snp[i + 1];
    end;
  end;
  host[h].snp_n := host[h].snp_n - 1;
  undefine host[h].snp[host[h].snp_n];
end;

procedure clear_trk(t: trk_t);
begin
  undefine trk[t];
  trk[t].phase := T_FREE;
end;

procedure new_trk(t: trk_t; k: kind_t; l: line_t);
begin
  clear_trk(t);
  trk[t].phase := T_CHAIN;
  trk[t].kind := k;
  trk[t].line := l;
  trk[t].second := false;
  for i: host_t do
    trk[t].to_send[i] := false;
    trk[t].pending[i] := false;
  end;
  trk[t].excl := false;
  trk[t].has_data := false;
  trk[t].written := false;
  chain[l].q[chain[l].n] := t;
  chain[l].n := chain[l].n + 1;
end;

procedure retire(t: trk_t);
var l: line_t;
begin
  l := trk[t].line;
  assert chain[l].n > 0 & chain[l].q[0] = t "retire from the head";
  for i: 0 .. NUM_TRK - 2 do
    if i + 1 < chain[l].n then
      chain[l].q[i] := chain[l].q[i + 1];
    end;
  end;
  chain[l].n := chain[l].n - 1;
  undefine chain[l].q[chain[l].n];
  clear_trk(t);
end;

procedure enqueue(t: trk_t);
begin
  assert queue_n < QUEUE_CAP "coherence queue overflow";
  queue[queue_n] := t;
  queue_n := queue_n + 1;
  trk[t].phase := T_QUEUE;
end;

procedure send_snoops(t: trk_t);
begin
  for h: host_t do
    if trk[t].to_send[h] & host[h].snp_n < SNP_CAP then
      host[h].snp[host[h].snp_n] := trk[t].line;
      host[h].snp_n := host[h].snp_n + 1;
      trk[t].to_send[h] := false;
    end;
  end;
end;

procedure snoop(t: trk_t; h: host_t; e: boolean);
begin
  if e then
    trk[t].excl := true;
  end;
  trk[t].to_send[h] := true;
  trk[t].pending[h] := true;
end;

-- Re-queue the trackers that wait for a way or an eviction tracker
procedure wake_parked();
begin
  for t: trk_t do
    if trk[t].phase = T_PARKED then
      enqueue(t);
    end;
  end;
end;

-- Record the requester of a read in an entry
procedure grant(var e: entry_t; t: trk_t);
begin
  e.holders[trk[t].host] := true;
  e.excl := trk[t].kind = K_OWN;
end;

-- Decide a lookup from the set as read, and write the set
procedure decide(t: trk_t; var data: set_t);
var l: line_t;
    r: host_t;
    hit: boolean;
    w: way_t;
    found: boolean;
    taken: boolean;
    e: trk_t;
begin
  l := trk[t].line;
  hit := false;
  for i: way_t do
    if data[i].valid & data[i].tag = l then
      assert !hit "two ways hold one line";
      hit := true;
      w := i;
    end;
  end;
  trk[t].phase := T_SNOOP;

  switch trk[t].kind
  case K_RD:
    r := trk[t].host;
    if hit then
      if data[w].excl & !data[w].holders[r] then
        for h: host_t do
          if data[w].holders[h] then
            snoop(t, h, true);
            data[w].holders[h] := false;
          end;
        end;
      end;
      grant(data[w], t);
    end;

  case K_OWN:
    r := trk[t].host;
    if hit then
      for h: host_t do
        if h != r & data[w].holders[h] then
          snoop(t, h, data[w].excl);
          data[w].holders[h] := false;
        end;
      end;
      grant(data[w], t);
    end;

  case K_WB:
    r := trk[t].host;
    if hit & data[w].excl & data[w].holders[r] then
      trk[t].written := true;
      free_entry(data[w]);
    end;

  case K_EVICT:
    w := trk[t].way;
    assert data[w].evicting & data[w].waiter != t "evicting way";
    if !trk[t].second then
      -- First pass: snoop the victim's holders and free the entry
      if data[w].valid then
        assert data[w].tag = l "victim way holds the victim line";
        for h: host_t do
          if data[w].holders[h] then
            snoop(t, h, data[w].excl);
          end;
        end;
        free_entry(data[w]);
      end;
    else
      -- Second pass: install the waiting tracker's line and grant
      e := data[w].waiter;
      assert trk[e].phase = T_EVWAIT "the way's waiter waits";
      clear_entry(data[w]);
      data[w].valid := true;
      data[w].tag := trk[e].line;
      grant(data[w], e);
      trk[e].phase := T_SNOOP;
      trk[t].phase := T_RESPOND;
    end;
  end;

  -- Find a way for a read that missed
  if (trk[t].kind = K_RD | trk[t].kind = K_OWN) & !hit then
    found := false;
    -- A freed victim way takes back only its own line
    for i: way_t do
      if !found & !data[i].valid & data[i].evicting & data[i].tag = l then
        found := true;
        w := i;
        data[w].valid := true;
        grant(data[w], t);
      end;
    end;
    for i: way_t do
      if !found & !data[i].valid & !data[i].evicting then
        found := true;
        w := i;
        clear_entry(data[w]);
        data[w].valid := true;
        data[w].tag := l;
        grant(data[w], t);
      end;
    end;
    if !found & !evict_busy() then
      for i: way_t do
        if !found & data[i].valid & !data[i].evicting then
          found := true;
          data[i].evicting := true;
          data[i].waiter := t;
          taken := false;
          for j: trk_t do
            if !taken & trk[j].phase = T_FREE then
              taken := true;
              new_trk(j, K_EVICT, data[i].tag);
              trk[j].way := i;
            end;
          end;
          assert taken "a free eviction tracker";
          trk[t].phase := T_EVWAIT;
        end;
      end;
    end;

    -- Wait in the tracker, off the queue, for an eviction of the set to end
    if !found then
      trk[t].phase := T_PARKED;
    end;
  end;

  set := data;
  send_snoops(t);
end;

-- Do the tracker's memory work and pack its response
procedure finish(t: trk_t);
var l: line_t;
    h: host_t;
begin
  l := trk[t].line;
  if trk[t].phase = T_SNOOP then
    if trk[t].has_data then
      assert trk[t].fresh "snoop data is the last write";
      mem_fresh[l] := true;
    end;
    switch trk[t].kind
    case K_RD, K_OWN:
      trk[t].rd_fresh := mem_fresh[l];
    case K_WB:
      if trk[t].written then
        assert trk[t].fresh "write-back is the last write";
        mem_fresh[l] := true;
      end;
    case K_EVICT:
      -- Queue the install pass
      trk[t].second := true;
      enqueue(t);
      return;
    end;
    trk[t].phase := T_RESPOND;
  end;

  if trk[t].kind = K_EVICT then
    retire(t);
    wake_parked();
    return;
  end;

  -- The response reaches the host ahead of any later snoop
  h := trk[t].host;
  if trk[t].kind = K_WB then
    assert host[h].wb[l] "completion without a write-back";
    host[h].wb[l] := false;
    undefine host[h].wb_fresh[l];
  else
    assert host[h].rd[l] != R_NONE "read data without a read";
    assert trk[t].rd_fresh "read returns the last write";
    if host[h].rd[l] = R_OWN then
      host[h].cache[l] := C_EC;
    else
      host[h].cache[l] := C_S;
    end;
    host[h].rd[l] := R_NONE;
  end;
  retire(t);
end;

function quiet(): boolean;
begin
  return queue_n = 0
    & (forall t: trk_t do trk[t].phase = T_FREE end)
    & (forall h: host_t do
         host[h].snp_n = 0
         & forall l: line_t do host[h].rd[l] = R_NONE & !host[h].wb[l] end
       end);
end;

ruleset r: lat_t do
  startstate "empty slice"
  begin
    lat := r;
    for w: way_t do
      clear_entry(set[w]);
    end;
    for i: lat_t do
      undefine stage[i];
      stage[i].valid := false;
    end;
    undefine queue;
    queue_n := 0;
    for t: trk_t do
      clear_trk(t);
    end;
    for l: line_t do
      undefine chain[l].q;
      chain[l].n := 0;
      mem_fresh[l] := true;
    end;
    for h: host_t do
      for l: line_t do
        host[h].cache[l] := C_I;
        host[h].rd[l] := R_NONE;
        host[h].wb[l] := false;
        undefine host[h].wb_fresh[l];
      end;
      undefine host[h].snp;
      host[h].snp_n := 0;
    end;
  end;
end;

-- One cycle of the slice: decide the oldest lookup, move the stages and
-- issue the head of the queue
rule "slice cycle"
  queue_n > 0 | exists i: lat_t do i <= lat & stage[i].valid end
==>
var old: set_t;
    busy: boolean;
    t: trk_t;
begin
  old := set;

  -- Decide and write
  if stage[lat].valid then
    decide(stage[lat].id, stage[lat].data);
  end;

  -- Stall a lookup of a set in flight, through the cycle of its write,
  -- because the RAM returns old data for a read in the cycle of the write
  busy := false;
  for i: lat_t do
    if i <= lat & stage[i].valid then
      busy := true;
    end;
  end;

  -- Move the stages
  for i: lat_t do
    if i > 1 & i <= lat then
      stage[i] := stage[i - 1];
    end;
  end;
  undefine stage[1];
  stage[1].valid := false;
  if lat = 1 then
    undefine stage[MAX_LAT];
    stage[MAX_LAT].valid := false;
  end;

  -- Issue a read, which returns the set as it was before this cycle's write
  if queue_n > 0 & !busy then
    t := queue[0];
    for i: 0 .. QUEUE_CAP - 1 do
      if i + 1 < queue_n then
        queue[i] := queue[i + 1];
      end;
    end;
    queue_n := queue_n - 1;
    undefine queue[queue_n];
    trk[t].phase := T_PIPE;
    stage[1].valid := true;
    stage[1].id := t;
    stage[1].data := old;
  end;
end;

-- The head of a chain enters the coherence queue
ruleset l: line_t do
  rule "head tracker enters the queue"
    chain[l].n > 0 & trk[chain[l].q[0]].phase = T_CHAIN
  ==>
  begin
    enqueue(chain[l].q[0]);
  end;
end;

ruleset t: trk_t do

  rule "tracker finishes"
    (trk[t].phase = T_SNOOP & forall h: host_t do !trk[t].pending[h] end)
    | trk[t].phase = T_RESPOND
  ==>
  begin
    finish(t);
  end;

  rule "send waiting snoops"
    trk[t].phase = T_SNOOP
    & exists h: host_t do trk[t].to_send[h] & host[h].snp_n < SNP_CAP end
  ==>
  begin
    send_snoops(t);
  end;

end;

-- Host actions

ruleset h: host_t; l: line_t do

  rule "host sends RD_REQ"
    !host_busy(h) & host[h].cache[l] = C_I & host[h].rd[l] = R_NONE
  ==>
  var t: trk_t;
  begin
    for i: trk_t do
      if trk[i].phase = T_FREE then
        t := i;
      end;
    end;
    new_trk(t, K_RD, l);
    trk[t].host := h;
    host[h].rd[l] := R_SHARED;
  end;

  rule "host sends RD_OWN"
    !host_busy(h) & host[h].cache[l] = C_I & host[h].rd[l] = R_NONE
  ==>
  var t: trk_t;
  begin
    for i: trk_t do
      if trk[i].phase = T_FREE then
        t := i;
      end;
    end;
    new_trk(t, K_OWN, l);
    trk[t].host := h;
    host[h].rd[l] := R_OWN;
  end;

  rule "host stores to a clean E line"
    host[h].cache[l] = C_EC
  ==>
  begin
    for i: host_t do
      if i != h then
        assert !holds(i, l) "a store while another host holds a copy";
      end;
    end;
    stale_copies(l);
    host[h].cache[l] := C_ED;
  end;

  rule "host drops a clean line"
    host[h].cache[l] = C_S | host[h].cache[l] = C_EC
  ==>
  begin
    host[h].cache[l] := C_I;
  end;

  rule "host writes back a dirty line"
    !host_busy(h) & host[h].cache[l] = C_ED
  ==>
  var t: trk_t;
  begin
    for i: trk_t do
      if trk[i].phase = T_FREE then
        t := i;
      end;
    end;
    new_trk(t, K_WB, l);
    trk[t].host := h;
    trk[t].fresh := true;
    host[h].wb[l] := true;
    host[h].wb_fresh[l] := true;
    host[h].cache[l] := C_I;
  end;

end;

-- Answer the oldest snoop, which the chip takes at once
ruleset h: host_t do
  rule "host answers a snoop"
    host[h].snp_n > 0
  ==>
  var l: line_t;
      t: trk_t;
  begin
    l := host[h].snp[0];
    pop_snoop(h);
    assert chain[l].n > 0 "snoop answer with no snoop";
    t := chain[l].q[0];
    assert trk[t].phase = T_SNOOP & trk[t].pending[h] & !trk[t].to_send[h]
      "snoop answer with an id not outstanding";
    trk[t].pending[h] := false;
    if host[h].cache[l] = C_ED | host[h].wb[l] then
      assert trk[t].excl "data from a host not recorded E";
      trk[t].has_data := true;
      trk[t].fresh := host[h].cache[l] = C_ED | host[h].wb_fresh[l];
    end;
    host[h].cache[l] := C_I;
  end;
end;

invariant "single writer or many readers"
  forall l: line_t do
    forall a: host_t do
      forall b: host_t do
        (a != b & (host[a].cache[l] = C_EC | host[a].cache[l] = C_ED))
          -> host[b].cache[l] = C_I
      end
    end
  end;

invariant "filter is inclusive"
  forall l: line_t do
    forall h: host_t do
      holds(h, l) -> (named(h, l) | snoop_pending(h, l))
    end
  end;

invariant "an E holder is recorded E"
  forall l: line_t do
    forall h: host_t do
      (host[h].cache[l] = C_EC | host[h].cache[l] = C_ED)
        -> ((exists w: way_t do
               set[w].valid & set[w].tag = l & set[w].holders[h] & set[w].excl
             end)
            | snoop_pending(h, l))
    end
  end;

invariant "no two ways hold one line"
  forall a: way_t do
    forall b: way_t do
      (a != b & set[a].valid & set[b].valid) -> set[a].tag != set[b].tag
    end
  end;

invariant "an E entry has one holder"
  forall w: way_t do
    (set[w].valid & set[w].excl)
      -> (exists h: host_t do
            set[w].holders[h] & forall i: host_t do i = h | !set[w].holders[i] end
          end)
  end;

invariant "idle memory holds the last write"
  quiet() ->
    forall l: line_t do
      (forall h: host_t do host[h].cache[l] != C_ED end) -> mem_fresh[l]
    end;

liveness "every request is answered"
  quiet();
