-- Tracker allocation and line check pipeline

const
  HOST_TRK: 2;
  NUM_TRK: 3;       -- trackers 0 and 1 belong to the host, 2 is internal
  NUM_LINES: 2;
  NUM_VALS: 2;
  NUM_LANES: 2;     -- lane 0 is the host, lane 1 the scrub engine

type
  trk_t: 0 .. NUM_TRK - 1;
  line_t: 0 .. NUM_LINES - 1;
  val_t: 0 .. NUM_VALS - 1;
  lane_t: 0 .. NUM_LANES - 1;

  kind_t: enum { K_READ, K_WRITE, K_PREAD, K_PWRITE };
  mstate_t: enum { M_FREE, M_PEND, M_WAIT, M_READY, M_ISSUED, M_DONE };

  tracker_t: record
    m: mstate_t;
    line: line_t;
    kind: kind_t;
    writeback: boolean;
    active: boolean;    -- holds its place in the line chain
    tail: boolean;      -- youngest tracker of its line
    has_next: boolean;
    next: trk_t;
    data: val_t;        -- read: expected data, write: data to store
  end;

  -- Stage 1 holds the request taken in the last cycle, whose tracker entry
  -- is written at the end of stage 1, and stage 2 the result of the compare
  stage1_t: record
    valid: boolean;
    id: trk_t;
    line: line_t;
    kind: kind_t;
    data: val_t;
  end;

  stage2_t: record
    valid: boolean;
    id: trk_t;
    has_peer: boolean;  -- an earlier lane of the same cycle, always live
    peer: lane_t;
    has_pred: boolean;  -- a resolved tracker, checked again in stage 2
    pred: trk_t;
  end;

  state_t: record
    t: array [trk_t] of tracker_t;
    s1: array [lane_t] of stage1_t;
    s2: array [lane_t] of stage2_t;
    mem: array [line_t] of val_t;
    ghost: array [line_t] of val_t;  -- memory after every allocated request
  end;

var
  s: state_t;

-- Return a tracker to its canonical free state
procedure clear_trk(var t: tracker_t);
begin
  t.m := M_FREE;
  t.line := 0;
  t.kind := K_READ;
  t.writeback := false;
  t.active := false;
  t.tail := false;
  t.has_next := false;
  t.next := 0;
  t.data := 0;
end;

function resolved(m: mstate_t): boolean;
begin
  return m = M_WAIT | m = M_READY | m = M_ISSUED;
end;

-- The allocator counts a tracker in stage 1 as busy, because its entry is
-- still free in the table
function busy(i: trk_t): boolean;
begin
  if s.t[i].m != M_FREE then
    return true;
  end;
  for l: lane_t do
    if s.s1[l].valid & s.s1[l].id = i then
      return true;
    end;
  end;
  return false;
end;

startstate
begin
  for i: trk_t do
    clear_trk(s.t[i]);
  end;
  for l: lane_t do
    s.s1[l].valid := false;
    s.s1[l].id := 0;
    s.s1[l].line := 0;
    s.s1[l].kind := K_READ;
    s.s1[l].data := 0;
    s.s2[l].valid := false;
    s.s2[l].id := 0;
    s.s2[l].has_peer := false;
    s.s2[l].peer := 0;
    s.s2[l].has_pred := false;
    s.s2[l].pred := 0;
  end;
  for l: line_t do
    s.mem[l] := 0;
    s.ghost[l] := 0;
  end;
end;

-- Memory takes a ready tracker. Nothing in a cycle reads the issue state,
-- so an issue between two cycles stands for one at the end of a cycle.
ruleset k: trk_t do
rule "issue"
  s.t[k].m = M_READY
==>
begin
  s.t[k].m := M_ISSUED;
end;
end;

-- The response of a completed tracker leaves and frees it
ruleset k: trk_t do
rule "release"
  s.t[k].m = M_DONE
==>
begin
  for i: trk_t do
    assert !(s.t[i].m != M_FREE & s.t[i].has_next & s.t[i].next = k)
      "freed tracker is nobody's successor";
  end;
  clear_trk(s.t[k]);
end;
end;

-- One clock cycle. hreq: 0 idle, else host op and line. wreq: 0 idle, else a
-- write-back line. done: 0 none, else the tracker whose memory operation
-- completes in this cycle.
ruleset hreq: 0 .. 6; wreq: 0 .. NUM_LINES; done: 0 .. NUM_TRK do
rule "cycle"
  done = 0 | s.t[done - 1].m = M_ISSUED
==>
var
  n: state_t;
  done_now: array [trk_t] of boolean;
  k: trk_t;
  nx: trk_t;
  id: trk_t;
  p: trk_t;
  live: boolean;
  found: boolean;
  free_id: trk_t;
  op: 0 .. 2;
  line: line_t;
  count: 0 .. NUM_TRK;
begin
  n := s;
  for i: trk_t do
    done_now[i] := false;
  end;

  -- Complete a memory operation
  if done != 0 then
    k := done - 1;
    line := s.t[k].line;
    switch s.t[k].kind
    case K_READ:
      assert s.mem[line] = s.t[k].data "read returns the last earlier write";
      done_now[k] := true;
    case K_WRITE, K_PWRITE:
      n.mem[line] := s.t[k].data;
      done_now[k] := true;
    case K_PREAD:
      assert s.mem[line] = s.t[k].data "merge reads the last earlier write";
      n.t[k].kind := K_PWRITE;
      n.t[k].m := M_READY;
      if !s.t[k].writeback then
        n.t[k].data := (s.mem[line] + 1) % NUM_VALS;
      end;
    end;
    if done_now[k] then
      n.t[k].m := M_DONE;
      n.t[k].active := false;
      n.t[k].tail := false;
      n.t[k].has_next := false;
      if s.t[k].has_next then
        nx := s.t[k].next;
        assert s.t[nx].m = M_WAIT "successor waits";
        n.t[nx].m := M_READY;
      end;
    end;
  end;

  -- Stage 2: link behind the predecessor or become ready
  for l: lane_t do
    if s.s2[l].valid then
      id := s.s2[l].id;
      n.t[id].active := true;
      n.t[id].tail := true;
      live := false;
      if s.s2[l].has_peer then
        p := s.s2[s.s2[l].peer].id;
        live := true;
      elsif s.s2[l].has_pred then
        p := s.s2[l].pred;
        live := s.t[p].active & !done_now[p];
        if live then
          assert resolved(s.t[p].m) "never link to a freed tracker";
        end;
      end;
      if live then
        assert !n.t[p].has_next "one successor per tracker";
        n.t[p].has_next := true;
        n.t[p].next := id;
        n.t[p].tail := false;
        n.t[id].m := M_WAIT;
      else
        n.t[id].m := M_READY;
      end;
    end;
  end;

  -- Stage 1: write the tracker entries
  for l: lane_t do
    if s.s1[l].valid then
      id := s.s1[l].id;
      assert s.t[id].m = M_FREE "stage 1 writes a free tracker";
      clear_trk(n.t[id]);
      n.t[id].m := M_PEND;
      n.t[id].line := s.s1[l].line;
      n.t[id].kind := s.s1[l].kind;
      n.t[id].data := s.s1[l].data;
      n.t[id].writeback := l = 1;
    end;
  end;

  -- Stage 1: compare with earlier lanes, stage 2 and the live tails
  for l: lane_t do
    n.s2[l].valid := s.s1[l].valid;
    n.s2[l].id := s.s1[l].id;
    n.s2[l].has_peer := false;
    n.s2[l].peer := 0;
    n.s2[l].has_pred := false;
    n.s2[l].pred := 0;
    if s.s1[l].valid then
      line := s.s1[l].line;
      for j: lane_t do
        if j < l & s.s1[j].valid & s.s1[j].line = line then
          n.s2[l].has_peer := true;
          n.s2[l].peer := j;
        end;
      end;
      for j: lane_t do
        if s.s2[j].valid & s.t[s.s2[j].id].line = line then
          n.s2[l].has_pred := true;
          n.s2[l].pred := s.s2[j].id;
        end;
      end;
      if !n.s2[l].has_pred then
        count := 0;
        for i: trk_t do
          if s.t[i].active & s.t[i].tail & s.t[i].line = line then
            count := count + 1;
            n.s2[l].has_pred := true;
            n.s2[l].pred := i;
          end;
        end;
        assert count <= 1 "one live tail per line";
      end;
    end;
  end;

  -- Stage 0: take trackers in lane order and keep the expected data
  for l: lane_t do
    n.s1[l].valid := false;
    n.s1[l].id := 0;
    n.s1[l].line := 0;
    n.s1[l].kind := K_READ;
    n.s1[l].data := 0;
  end;
  if hreq != 0 then
    op := (hreq - 1) / NUM_LINES;
    line := (hreq - 1) % NUM_LINES;
    found := false;
    free_id := 0;
    for i: trk_t do
      if !found & i < HOST_TRK & !busy(i) then
        found := true;
        free_id := i;
      end;
    end;
    if found then
      switch op
      case 0:
        n.s1[0].kind := K_READ;
        n.s1[0].data := n.ghost[line];
      case 1:
        n.s1[0].kind := K_WRITE;
        n.s1[0].data := (n.ghost[line] + 1) % NUM_VALS;
        n.ghost[line] := (n.ghost[line] + 1) % NUM_VALS;
      case 2:
        n.s1[0].kind := K_PREAD;
        n.s1[0].data := n.ghost[line];
        n.ghost[line] := (n.ghost[line] + 1) % NUM_VALS;
      end;
      n.s1[0].valid := true;
      n.s1[0].id := free_id;
      n.s1[0].line := line;
    end;
  end;
  if wreq != 0 & !busy(HOST_TRK) then
    line := wreq - 1;
    n.s1[1].valid := true;
    n.s1[1].id := HOST_TRK;
    n.s1[1].line := line;
    n.s1[1].kind := K_PREAD;
    n.s1[1].data := n.ghost[line];
  end;

  s := n;
end;
end;

-- Only the head of a chain may touch memory
invariant "one unblocked tracker per line"
  forall l: line_t do
    forall i: trk_t do
      forall j: trk_t do
        !(i != j & s.t[i].line = l & s.t[j].line = l &
          s.t[i].active & s.t[j].active &
          (s.t[i].m = M_READY | s.t[i].m = M_ISSUED) &
          (s.t[j].m = M_READY | s.t[j].m = M_ISSUED))
      end
    end
  end;

-- A waiting tracker has a live predecessor of its line that will wake it
invariant "every waiting tracker has a live predecessor"
  forall i: trk_t do
    s.t[i].m = M_WAIT ->
      exists j: trk_t do
        s.t[j].active & s.t[j].has_next & s.t[j].next = i &
        s.t[j].line = s.t[i].line
      end
  end;

invariant "a successor pointer names a waiting tracker"
  forall i: trk_t do
    s.t[i].has_next -> (s.t[i].active & s.t[s.t[i].next].m = M_WAIT)
  end;

invariant "idle memory holds the last write"
  (forall i: trk_t do !busy(i) end) ->
    (forall l: line_t do s.mem[l] = s.ghost[l] end);

liveness "every tracker can be freed"
  forall i: trk_t do !busy(i) end;
