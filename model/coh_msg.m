-- Shared-line coherence messages

const
  HOSTS: 2;
  LINES: 2;         -- both lines map to the one way of one filter set
  HOST_TRK: 2;      -- in the base mode, one of them a write-back
  EVENT_TRK: 1;     -- in the crash and leave modes
  RSP_CAP: 1;
  SNP_CAP: 1;
  ANS_CAP: 1;
  CRASHES: 1;       -- in the crash mode
  LEAVES: 2;        -- in the leave mode

  NUM_TRK: HOSTS * HOST_TRK + 1;   -- the eviction or sweep trackers take the spare ones
  DOWN_CAP: RSP_CAP + SNP_CAP;

type
  host_t: scalarset(HOSTS);
  line_t: scalarset(LINES);
  trk_t: scalarset(NUM_TRK);
  chain_n_t: 0 .. NUM_TRK;

  mode_t: enum { MODE_BASE, MODE_CRASH, MODE_LEAVE };
  cache_t: enum { C_I, C_S, C_EC, C_ED };
  read_t: enum { R_NONE, R_SHARED, R_OWN };
  kind_t: enum { K_RD, K_OWN, K_WRF, K_WRP, K_WB, K_EVICT, K_SWEEP };
  phase_t: enum { P_FREE, P_ERROR, P_QUEUED, P_EVWAIT, P_SNOOP, P_RESPOND };
  status_t: enum { S_OK, S_ERROR };
  down_kind_t: enum { D_DATA, D_CPL, D_SNP };
  member_t: enum { M_MEMBER, M_DRAIN, M_SWEEP, M_OUT };

  -- A data copy is fresh while it holds the last write of its line
  ans_t: record
    line: line_t;
    has_data: boolean;
    fresh: boolean;
  end;

  down_t: record
    kind: down_kind_t;
    line: line_t;
    status: status_t;
    fresh: boolean;
    poison: boolean;
    wb: boolean;       -- completion of a write-back
  end;

  host_state_t: record
    up: boolean;
    joined: boolean;
    cache: array [line_t] of cache_t;
    rd: array [line_t] of read_t;
    wb: array [line_t] of boolean;
    wb_fresh: array [line_t] of boolean;
    wr: array [line_t] of boolean;
    ans: array [0 .. ANS_CAP - 1] of ans_t;
    ans_n: 0 .. ANS_CAP;
    down: array [0 .. DOWN_CAP - 1] of down_t;
    down_n: 0 .. DOWN_CAP;
  end;

  tracker_t: record
    phase: phase_t;
    kind: kind_t;
    host: host_t;        -- requester, or the swept host
    line: line_t;
    to_send: array [host_t] of boolean;
    pending: array [host_t] of boolean;
    excl: boolean;       -- the snooped host was recorded E
    has_data: boolean;
    fresh: boolean;      -- of the snoop data or the written-back line
    poison: boolean;
    written: boolean;    -- the write-back found its host E
    cancelled: boolean;  -- host failed before the filter step
    gone: boolean;       -- host failed after it
    drain: boolean;      -- taken before its host's UNMAP
    status: status_t;
    rd_fresh: boolean;
    rd_poison: boolean;
  end;

  way_t: record
    valid: boolean;
    tag: line_t;
    holders: array [host_t] of boolean;
    excl: boolean;
    evicting: boolean;
    waiter: trk_t;
  end;

  chain_t: record
    q: array [0 .. NUM_TRK - 1] of trk_t;
    n: chain_n_t;
  end;

var
  mode: mode_t;
  host: array [host_t] of host_state_t;
  trk: array [trk_t] of tracker_t;
  chain: array [line_t] of chain_t;
  way: way_t;
  mem_fresh: array [line_t] of boolean;
  mem_poison: array [line_t] of boolean;
  last_poison: array [line_t] of boolean;  -- the last write is poison
  poison_ok: array [line_t] of boolean;  -- a failed host took the last write
  failed: array [host_t] of boolean;
  member: array [host_t] of member_t;
  sweep_need: array [host_t] of boolean;
  crashes: 0 .. CRASHES;
  leaves: 0 .. LEAVES;

function is_host_trk(t: trk_t): boolean;
begin
  return trk[t].phase != P_FREE & trk[t].kind != K_EVICT & trk[t].kind != K_SWEEP;
end;

function trk_count(h: host_t): chain_n_t;
var n: chain_n_t;
begin
  n := 0;
  for t: trk_t do
    if is_host_trk(t) then
      if trk[t].host = h then
        n := n + 1;
      end;
    end;
  end;
  return n;
end;

function read_write_count(h: host_t): chain_n_t;
var n: chain_n_t;
begin
  n := 0;
  for t: trk_t do
    if is_host_trk(t) then
      if trk[t].host = h & trk[t].kind != K_WB then
        n := n + 1;
      end;
    end;
  end;
  return n;
end;

function trk_limit(): chain_n_t;
begin
  if mode = MODE_BASE then
    return HOST_TRK;
  end;
  return EVENT_TRK;
end;

function kind_busy(k: kind_t): boolean;
begin
  return exists t: trk_t do trk[t].phase != P_FREE & trk[t].kind = k end;
end;

function holds(h: host_t; l: line_t): boolean;
begin
  return host[h].cache[l] != C_I;
end;

function snoop_pending(h: host_t; l: line_t): boolean;
begin
  if chain[l].n = 0 then
    return false;
  end;
  return trk[chain[l].q[0]].phase = P_SNOOP & trk[chain[l].q[0]].pending[h];
end;

function named(h: host_t; l: line_t): boolean;
begin
  return way.valid & way.tag = l & way.holders[h];
end;

function no_holders(): boolean;
begin
  return forall h: host_t do !way.holders[h] end;
end;

function rsp_count(h: host_t): 0 .. DOWN_CAP;
var n: 0 .. DOWN_CAP;
begin
  n := 0;
  for i: 0 .. DOWN_CAP - 1 do
    if i < host[h].down_n then
      if host[h].down[i].kind != D_SNP then
        n := n + 1;
      end;
    end;
  end;
  return n;
end;

function snp_count(h: host_t): 0 .. DOWN_CAP;
begin
  return host[h].down_n - rsp_count(h);
end;

-- Make every other copy of a line stale
procedure stale_copies(l: line_t);
begin
  mem_fresh[l] := false;
  for h: host_t do
    if host[h].wb[l] then
      host[h].wb_fresh[l] := false;
    end;
    for i: 0 .. DOWN_CAP - 1 do
      if i < host[h].down_n then
        if host[h].down[i].kind = D_DATA & host[h].down[i].line = l then
          host[h].down[i].fresh := false;
        end;
      end;
    end;
    for i: 0 .. ANS_CAP - 1 do
      if i < host[h].ans_n then
        if host[h].ans[i].line = l & host[h].ans[i].has_data then
          host[h].ans[i].fresh := false;
        end;
      end;
    end;
  end;
  for t: trk_t do
    if trk[t].phase != P_FREE & trk[t].phase != P_ERROR then
      if trk[t].line = l then
        if trk[t].has_data | trk[t].kind = K_WB then
          trk[t].fresh := false;
        end;
        if trk[t].phase = P_RESPOND & (trk[t].kind = K_RD | trk[t].kind = K_OWN) then
          trk[t].rd_fresh := false;
        end;
      end;
    end;
  end;
end;

-- Write a line from the chip
procedure write_by_chip(l: line_t; poison: boolean);
begin
  for h: host_t do
    assert !holds(h, l) "a write while a host holds a copy";
  end;
  stale_copies(l);
  mem_fresh[l] := true;
  mem_poison[l] := poison;
  last_poison[l] := poison;
  if !poison then
    poison_ok[l] := false;
  end;
end;

procedure write_by_host(l: line_t; w: host_t);
begin
  for h: host_t do
    if h != w then
      assert !holds(h, l) "a store while another host holds a copy";
    end;
  end;
  stale_copies(l);
  last_poison[l] := false;
  poison_ok[l] := false;
end;

-- Write a host's data, checked fresh, into memory
procedure write_host_data(l: line_t);
begin
  mem_fresh[l] := true;
  mem_poison[l] := false;
end;

procedure clear_host(h: host_t);
begin
  for l: line_t do
    host[h].cache[l] := C_I;
    host[h].rd[l] := R_NONE;
    host[h].wb[l] := false;
    undefine host[h].wb_fresh[l];
    host[h].wr[l] := false;
  end;
  undefine host[h].ans;
  host[h].ans_n := 0;
  undefine host[h].down;
  host[h].down_n := 0;
end;

procedure free_way();
begin
  way.valid := false;
  for h: host_t do
    way.holders[h] := false;
  end;
  way.excl := false;
  if !way.evicting then
    undefine way.tag;
    undefine way.waiter;
  end;
end;

procedure push_down(h: host_t; m: down_t);
begin
  host[h].down[host[h].down_n] := m;
  host[h].down_n := host[h].down_n + 1;
end;

procedure pop_down(h: host_t);
begin
  for i: 0 .. DOWN_CAP - 1 do
    if i + 1 < host[h].down_n then
      host[h].down[i] := host[h].down[i + 1];
    end;
  end;
  host[h].down_n := host[h].down_n - 1;
  undefine host[h].down[host[h].down_n];
end;

procedure pop_ans(h: host_t);
begin
  for i: 0 .. ANS_CAP - 1 do
    if i + 1 < host[h].ans_n then
      host[h].ans[i] := host[h].ans[i + 1];
    end;
  end;
  host[h].ans_n := host[h].ans_n - 1;
  undefine host[h].ans[host[h].ans_n];
end;

procedure clear_trk(t: trk_t);
begin
  undefine trk[t];
  trk[t].phase := P_FREE;
end;

procedure new_trk(t: trk_t; k: kind_t; l: line_t; p: phase_t);
begin
  clear_trk(t);
  trk[t].phase := p;
  trk[t].kind := k;
  trk[t].line := l;
  for i: host_t do
    trk[t].to_send[i] := false;
    trk[t].pending[i] := false;
  end;
  trk[t].excl := false;
  trk[t].has_data := false;
  trk[t].poison := false;
  trk[t].written := false;
  trk[t].cancelled := false;
  trk[t].gone := false;
  trk[t].drain := false;
end;

procedure append(t: trk_t);
var l: line_t;
begin
  l := trk[t].line;
  chain[l].q[chain[l].n] := t;
  chain[l].n := chain[l].n + 1;
end;

-- Take a free tracker for the eviction or the sweep
procedure take_internal(k: kind_t; l: line_t; var t: trk_t);
var found: boolean;
begin
  found := false;
  for i: trk_t do
    if !found & trk[i].phase = P_FREE then
      found := true;
      t := i;
    end;
  end;
  assert found "a free tracker for the eviction or sweep";
  new_trk(t, k, l, P_QUEUED);
  append(t);
end;

-- Retire a tracker, from the head of its chain if it is in one
procedure retire(t: trk_t);
var l: line_t;
begin
  if trk[t].phase != P_ERROR then
    l := trk[t].line;
    assert chain[l].n > 0 & chain[l].q[0] = t "retire from the head";
    for i: 0 .. NUM_TRK - 2 do
      if i + 1 < chain[l].n then
        chain[l].q[i] := chain[l].q[i + 1];
      end;
    end;
    chain[l].n := chain[l].n - 1;
    undefine chain[l].q[chain[l].n];
  end;
  clear_trk(t);
end;

procedure send_snoops(t: trk_t);
var m: down_t;
begin
  for h: host_t do
    if trk[t].to_send[h] & snp_count(h) < SNP_CAP then
      undefine m;
      m.kind := D_SNP;
      m.line := trk[t].line;
      push_down(h, m);
      trk[t].to_send[h] := false;
    end;
  end;
end;

-- Send a snoop, or count it answered at once if the port is down
procedure snoop(t: trk_t; h: host_t; e: boolean);
begin
  if e then
    trk[t].excl := true;
  end;
  if failed[h] then
    if e then
      trk[t].poison := true;
    end;
  else
    trk[t].to_send[h] := true;
    trk[t].pending[h] := true;
  end;
end;

-- Drop the grant that a failed requester's tracker recorded
procedure remove_grant(t: trk_t);
begin
  if named(trk[t].host, trk[t].line) then
    way.holders[trk[t].host] := false;
    if no_holders() then
      free_way();
    end;
  end;
end;

-- Pack a response, which retires the tracker
procedure pack(t: trk_t);
var m: down_t;
begin
  if trk[t].gone then
    if trk[t].kind = K_RD | trk[t].kind = K_OWN then
      remove_grant(t);
    end;
  else
    undefine m;
    m.line := trk[t].line;
    m.status := trk[t].status;
    if trk[t].kind = K_RD | trk[t].kind = K_OWN then
      m.kind := D_DATA;
      if trk[t].phase = P_ERROR then
        m.fresh := false;
        m.poison := false;
      else
        m.fresh := trk[t].rd_fresh;
        m.poison := trk[t].rd_poison;
      end;
    else
      m.kind := D_CPL;
      m.wb := trk[t].kind = K_WB;
    end;
    push_down(trk[t].host, m);
  end;
  retire(t);
end;

function can_pack(t: trk_t): boolean;
begin
  return trk[t].gone | rsp_count(trk[t].host) < RSP_CAP;
end;

-- A request enters its line's chain as the chip takes it
procedure take_request(h: host_t; k: kind_t; l: line_t);
var t: trk_t;
    found: boolean;
begin
  found := false;
  for i: trk_t do
    if !found & trk[i].phase = P_FREE then
      found := true;
      t := i;
    end;
  end;

  -- A leaving host's write-back is still handled, all else is refused
  if member[h] = M_MEMBER
     | (k = K_WB & (member[h] = M_DRAIN | member[h] = M_SWEEP)) then
    new_trk(t, k, l, P_QUEUED);
    trk[t].host := h;
    if k = K_WB then
      trk[t].fresh := true;
    end;
    append(t);
  else
    new_trk(t, k, l, P_ERROR);
    trk[t].host := h;
    trk[t].status := S_ERROR;
    if can_pack(t) then
      pack(t);
    end;
  end;
end;

procedure take_unmap(h: host_t);
begin
  assert member[h] = M_MEMBER "UNMAP of a member";
  member[h] := M_DRAIN;
  for i: trk_t do
    if is_host_trk(i) then
      if trk[i].host = h then
        trk[i].drain := true;
      end;
    end;
  end;
end;

-- Find a way for a miss that records a holder. Returns false while the
-- tracker waits for an eviction.
function find_way(t: trk_t): boolean;
var l: line_t;
    e: trk_t;
begin
  l := trk[t].line;
  if !way.valid & !way.evicting then
    way.valid := true;
    way.tag := l;
    way.excl := false;
    return true;
  end;
  if !way.valid & way.evicting & way.tag = l then
    way.valid := true;
    return true;
  end;
  assert way.valid & !way.evicting "a miss finds a way to evict";
  assert !kind_busy(K_EVICT) "eviction tracker free";
  way.evicting := true;
  way.waiter := t;
  take_internal(K_EVICT, way.tag, e);
  trk[t].phase := P_EVWAIT;
  return false;
end;

-- Filter step of the head tracker: decide, snoop and write the entry
procedure head_step(t: trk_t);
var r: host_t;
    l: line_t;
    hit: boolean;
begin
  l := trk[t].line;
  hit := way.valid & way.tag = l;

  -- Retire a tracker whose host failed before its turn
  if trk[t].cancelled then
    retire(t);
    return;
  end;

  switch trk[t].kind
  case K_RD:
    r := trk[t].host;
    if hit & way.excl & !way.holders[r] then
      for h: host_t do
        if way.holders[h] then
          snoop(t, h, true);
          way.holders[h] := false;
        end;
      end;
    elsif !hit then
      if !find_way(t) then
        return;
      end;
    end;
    way.holders[r] := true;
    way.excl := false;

  case K_OWN:
    r := trk[t].host;
    if hit then
      for h: host_t do
        if h != r & way.holders[h] then
          snoop(t, h, way.excl);
          way.holders[h] := false;
        end;
      end;
    elsif !find_way(t) then
      return;
    end;
    way.holders[r] := true;
    way.excl := true;

  -- Snoop the requester as well, whose own read may still be on its way
  case K_WRF, K_WRP:
    if hit then
      for h: host_t do
        if way.holders[h] then
          snoop(t, h, way.excl);
        end;
      end;
      free_way();
    end;

  case K_WB:
    r := trk[t].host;
    if hit & way.excl & way.holders[r] then
      trk[t].written := true;
      free_way();
    end;

  case K_EVICT:
    if hit then
      for h: host_t do
        if way.holders[h] then
          snoop(t, h, way.excl);
        end;
      end;
      free_way();
    end;

  case K_SWEEP:
    r := trk[t].host;
    if hit & way.holders[r] then
      snoop(t, r, way.excl);
      way.holders[r] := false;
      if no_holders() then
        free_way();
      end;
    end;
  end;

  trk[t].phase := P_SNOOP;
  send_snoops(t);
end;

-- Write snoop data and poison, then do the tracker's own operation
procedure finish(t: trk_t);
var l: line_t;
    w: trk_t;
begin
  l := trk[t].line;

  -- Write snoop data or poison first
  if trk[t].has_data then
    assert trk[t].fresh "snoop data is the last write";
    write_host_data(l);
  end;
  if trk[t].poison then
    assert poison_ok[l] | last_poison[l] "poison only where a value was lost";
    write_by_chip(l, true);
  end;

  -- A failed requester's tracker drops its grant or ends its write-back,
  -- and retires without a response
  if trk[t].gone then
    switch trk[t].kind
    case K_RD, K_OWN:
      remove_grant(t);
    case K_WB:
      if trk[t].written then
        assert trk[t].fresh "write-back is the last write";
        write_host_data(l);
      end;
    else
    end;
    retire(t);
    return;
  end;

  switch trk[t].kind
  case K_RD, K_OWN:
    trk[t].status := S_OK;
    trk[t].rd_fresh := mem_fresh[l];
    trk[t].rd_poison := mem_poison[l];

  case K_WRF:
    write_by_chip(l, false);
    trk[t].status := S_OK;

  -- A partial write over poison leaves the line poisoned
  case K_WRP:
    assert mem_fresh[l] "merge reads the last write";
    if mem_poison[l] then
      trk[t].status := S_ERROR;
    else
      write_by_chip(l, false);
      trk[t].status := S_OK;
    end;

  case K_WB:
    if trk[t].written then
      assert trk[t].fresh "write-back is the last write";
      write_host_data(l);
    end;
    trk[t].status := S_OK;

  case K_EVICT:
    -- Install the waiting tracker's line with its grant, and resume it
    w := way.waiter;
    assert trk[w].phase = P_EVWAIT "the way's waiter waits";
    way.evicting := false;
    if trk[w].cancelled then
      free_way();
      trk[w].phase := P_QUEUED;
    else
      way.valid := true;
      way.tag := trk[w].line;
      way.holders[trk[w].host] := true;
      way.excl := trk[w].kind = K_OWN;
      undefine way.waiter;
      trk[w].phase := P_SNOOP;
    end;
    retire(t);
    return;

  case K_SWEEP:
    retire(t);
    return;
  end;

  trk[t].phase := P_RESPOND;
  if can_pack(t) then
    pack(t);
  end;
end;

-- Fail-stop a host's port
procedure crash(h: host_t);
begin
  -- Note the lines whose last write the host may hold
  for l: line_t do
    if host[h].cache[l] = C_EC | host[h].cache[l] = C_ED | host[h].wb[l] then
      poison_ok[l] := true;
    end;
    if named(h, l) & way.excl then
      poison_ok[l] := true;
    end;
    if snoop_pending(h, l) then
      if trk[chain[l].q[0]].excl then
        poison_ok[l] := true;
      end;
    end;
  end;

  clear_host(h);
  host[h].up := false;
  failed[h] := true;
  crashes := crashes + 1;

  -- Cancel or orphan the host's trackers
  for i: trk_t do
    if is_host_trk(i) then
      if trk[i].host = h then
        switch trk[i].phase
        case P_ERROR:
          clear_trk(i);
        case P_QUEUED, P_EVWAIT:
          trk[i].cancelled := true;
        case P_SNOOP, P_RESPOND:
          trk[i].gone := true;
        end;
      end;
    end;
  end;

  -- Complete its snoops without data
  for i: trk_t do
    if trk[i].phase = P_SNOOP then
      if trk[i].pending[h] then
        trk[i].pending[h] := false;
        trk[i].to_send[h] := false;
        if trk[i].excl then
          trk[i].poison := true;
        end;
      end;
    end;
  end;

  sweep_need[h] := true;
end;

function quiet(): boolean;
begin
  for t: trk_t do
    if trk[t].phase != P_FREE then
      return false;
    end;
  end;
  for h: host_t do
    if host[h].ans_n != 0 | host[h].down_n != 0
       | sweep_need[h] | member[h] = M_DRAIN | member[h] = M_SWEEP then
      return false;
    end;
    for l: line_t do
      if host[h].rd[l] != R_NONE | host[h].wb[l] | host[h].wr[l] then
        return false;
      end;
    end;
  end;
  return true;
end;

ruleset m: mode_t do
  startstate "both hosts members, lines zero"
  begin
    mode := m;
    for h: host_t do
      clear_host(h);
      host[h].up := true;
      host[h].joined := true;
      failed[h] := false;
      member[h] := M_MEMBER;
      sweep_need[h] := false;
    end;
    for t: trk_t do
      clear_trk(t);
    end;
    for l: line_t do
      undefine chain[l].q;
      chain[l].n := 0;
      mem_fresh[l] := true;
      mem_poison[l] := false;
      last_poison[l] := false;
      poison_ok[l] := false;
    end;
    undefine way;
    way.valid := false;
    way.evicting := false;
    way.excl := false;
    for h: host_t do
      way.holders[h] := false;
    end;
    crashes := 0;
    leaves := 0;
  end;
end;

-- Host actions

ruleset h: host_t; l: line_t do

  rule "host sends RD_REQ"
    host[h].up & host[h].joined & read_write_count(h) = 0 & trk_count(h) < trk_limit()
    & host[h].cache[l] = C_I & host[h].rd[l] = R_NONE
  ==>
  begin
    take_request(h, K_RD, l);
    host[h].rd[l] := R_SHARED;
  end;

  rule "host sends RD_OWN"
    host[h].up & host[h].joined & read_write_count(h) = 0 & trk_count(h) < trk_limit()
    & (host[h].cache[l] = C_I | host[h].cache[l] = C_S)
    & host[h].rd[l] = R_NONE
  ==>
  begin
    take_request(h, K_OWN, l);
    host[h].rd[l] := R_OWN;
  end;

  ruleset full: boolean do
    rule "host sends an uncached write"
      host[h].up & host[h].joined & read_write_count(h) = 0 & trk_count(h) < trk_limit()
      & host[h].cache[l] = C_I & !host[h].wr[l]
      & host[h].rd[l] = R_NONE
    ==>
    begin
      if full then
        take_request(h, K_WRF, l);
      else
        take_request(h, K_WRP, l);
      end;
      host[h].wr[l] := true;
    end;
  end;

  -- One store per exclusive grant is enough to make the other copies stale
  rule "host stores to a clean E line"
    host[h].up & host[h].cache[l] = C_EC
  ==>
  begin
    write_by_host(l, h);
    host[h].cache[l] := C_ED;
  end;

  rule "host drops a clean line"
    host[h].up & (host[h].cache[l] = C_S | host[h].cache[l] = C_EC)
  ==>
  begin
    host[h].cache[l] := C_I;
  end;

  rule "host writes back a dirty line"
    host[h].up & host[h].cache[l] = C_ED & trk_count(h) < trk_limit()
  ==>
  begin
    assert !host[h].wb[l] "one write-back per line";
    take_request(h, K_WB, l);
    host[h].wb[l] := true;
    host[h].wb_fresh[l] := true;
    host[h].cache[l] := C_I;
  end;

end;

ruleset h: host_t do

  rule "host sends UNMAP"
    mode = MODE_LEAVE & host[h].up & host[h].joined & leaves < LEAVES
  ==>
  begin
    take_unmap(h);
    host[h].joined := false;
    leaves := leaves + 1;
  end;

  -- Take the oldest message from the chip
  rule "host receives"
    host[h].up & host[h].down_n > 0
    & (host[h].down[0].kind != D_SNP | host[h].ans_n < ANS_CAP)
  ==>
  var m: down_t;
      a: ans_t;
      l: line_t;
  begin
    m := host[h].down[0];
    l := m.line;
    pop_down(h);
    switch m.kind
    case D_DATA:
      assert host[h].rd[l] != R_NONE "read data without a read";
      assert m.status = S_OK "read refused";
      assert m.fresh "read returns the last write";
      if m.poison then
        host[h].cache[l] := C_I;
      elsif host[h].rd[l] = R_OWN then
        host[h].cache[l] := C_EC;
      else
        host[h].cache[l] := C_S;
      end;
      host[h].rd[l] := R_NONE;

    case D_CPL:
      if m.wb then
        assert host[h].wb[l] "completion without a write-back";
        assert m.status = S_OK | !host[h].joined "write-back refused";
        host[h].wb[l] := false;
        undefine host[h].wb_fresh[l];
      else
        assert host[h].wr[l] "completion without a write";
        host[h].wr[l] := false;
      end;

    case D_SNP:
      assert !(host[h].cache[l] = C_ED & host[h].wb[l]) "dirty line and write-back";
      undefine a;
      a.line := l;
      if host[h].cache[l] = C_ED then
        a.has_data := true;
        a.fresh := true;
      elsif host[h].wb[l] then
        a.has_data := true;
        a.fresh := host[h].wb_fresh[l];
      else
        a.has_data := false;
      end;
      host[h].cache[l] := C_I;
      host[h].ans[host[h].ans_n] := a;
      host[h].ans_n := host[h].ans_n + 1;
    end;
  end;

  rule "host fails"
    mode = MODE_CRASH & host[h].up & crashes < CRASHES
  ==>
  begin
    crash(h);
  end;

  rule "host restarts after the sweep"
    !host[h].up & !sweep_need[h]
    & (member[h] = M_MEMBER | member[h] = M_OUT)
    & (forall t: trk_t do
         trk[t].phase = P_FREE | trk[t].kind = K_EVICT | trk[t].host != h
       end)
  ==>
  begin
    for l: line_t do
      assert !named(h, l) "restarted host is named in the filter";
    end;
    failed[h] := false;
    host[h].up := true;
    host[h].joined := false;
  end;

end;

-- Chip actions

ruleset h: host_t do

  -- Consume a snoop answer, which needs no tracker
  rule "chip takes a snoop answer"
    host[h].ans_n > 0
  ==>
  var a: ans_t;
      t: trk_t;
  begin
    a := host[h].ans[0];
    pop_ans(h);
    assert chain[a.line].n > 0 "snoop answer with no snoop";
    t := chain[a.line].q[0];
    assert trk[t].phase = P_SNOOP & trk[t].pending[h] & !trk[t].to_send[h]
      "snoop answer with an id not outstanding";
    trk[t].pending[h] := false;
    if a.has_data then
      assert trk[t].excl "data from a host not recorded E";
      trk[t].has_data := true;
      trk[t].fresh := a.fresh;
    end;
  end;

  -- Read the filter for the lines of a failed or leaving host
  rule "sweep reads the filter"
    sweep_need[h] & !kind_busy(K_SWEEP)
  ==>
  var t: trk_t;
  begin
    sweep_need[h] := false;
    if way.valid & named(h, way.tag) then
      take_internal(K_SWEEP, way.tag, t);
      trk[t].host := h;
    end;
  end;

  rule "leaving host drained"
    member[h] = M_DRAIN
    & (forall t: trk_t do
         !is_host_trk(t) | trk[t].host != h | !trk[t].drain
       end)
  ==>
  begin
    member[h] := M_SWEEP;
    sweep_need[h] := true;
  end;

  rule "leaving host swept"
    member[h] = M_SWEEP & !sweep_need[h]
    & (forall t: trk_t do
         trk[t].phase = P_FREE | trk[t].kind != K_SWEEP | trk[t].host != h
       end)
    & (forall t: trk_t do trk[t].phase != P_SNOOP | !trk[t].pending[h] end)
    & trk_count(h) = 0
  ==>
  begin
    if host[h].up then
      for l: line_t do
        assert !holds(h, l) "a host that left holds a line";
      end;
    end;
    for l: line_t do
      assert !named(h, l) "a host that left is named in the filter";
    end;
    member[h] := M_OUT;

    -- Zero-fill after the last member leaves
    if forall i: host_t do member[i] = M_OUT end then
      for l: line_t do
        assert chain[l].n = 0 "zero-fill with trackers in flight";
        mem_fresh[l] := true;
        mem_poison[l] := false;
        last_poison[l] := false;
        poison_ok[l] := false;
      end;
      assert !way.valid & !way.evicting "zero-fill with a filter entry";
    end;
  end;

end;

-- Map the extent to both hosts again once zero-fill is done
rule "extent shared again"
  forall h: host_t do member[h] = M_OUT & host[h].ans_n = 0 & host[h].down_n = 0 end
==>
begin
  for h: host_t do
    member[h] := M_MEMBER;
    host[h].joined := true;
  end;
  leaves := 0;
end;

ruleset l: line_t do

  rule "head tracker takes its filter step"
    chain[l].n > 0 & trk[chain[l].q[0]].phase = P_QUEUED
  ==>
  begin
    head_step(chain[l].q[0]);
  end;

  rule "head tracker finishes"
    chain[l].n > 0 & trk[chain[l].q[0]].phase = P_SNOOP
    & (forall h: host_t do !trk[chain[l].q[0]].pending[h] end)
  ==>
  begin
    finish(chain[l].q[0]);
  end;

end;

ruleset t: trk_t do

  rule "send waiting snoops"
    trk[t].phase = P_SNOOP
    & (exists h: host_t do trk[t].to_send[h] & snp_count(h) < SNP_CAP end)
  ==>
  begin
    send_snoops(t);
  end;

  rule "pack a waiting response"
    (trk[t].phase = P_RESPOND | trk[t].phase = P_ERROR) & can_pack(t)
  ==>
  begin
    pack(t);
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

-- A held line is in the filter, or its snoop is on the way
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
        -> ((named(h, l) & way.excl) | snoop_pending(h, l))
    end
  end;

invariant "an E entry has one holder"
  (way.valid & way.excl)
    -> (exists h: host_t do
          way.holders[h] & forall i: host_t do i = h | !way.holders[i] end
        end);

invariant "a valid entry has a holder"
  way.valid -> !no_holders();

invariant "idle memory holds the last write"
  quiet() ->
    forall l: line_t do
      (forall h: host_t do host[h].cache[l] != C_ED end) -> mem_fresh[l]
    end;

liveness "every request is answered"
  quiet();
