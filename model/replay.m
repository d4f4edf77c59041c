-- Go-back-N replay over a corrupting link

const
  SEQ_N: 8;  -- 3-bit sequence numbers
  WINDOW: 3;  -- unacknowledged DATA flits at most
  MSGS: 12;  -- wraps the sequence numbers once
  FWD_CAP: 3;  -- a whole window in flight
  REV_CAP: 3;
  ERRORS_FULL: 2;
  -- Accept acks from A only, which misses an ERROR naming A - 1
  NARROW_ACCEPT: false;
  -- Rewind on the first IGNORED at each position of A, which recovers a lost ERROR
  IGNORED_REWIND: true;
  -- Let an accepted ERROR also use up that rewind, which saves one flit per error
  ERROR_SPENDS_IGNORED: true;
  -- Replay timeout in the full mode, which two faults in a row need
  TIMEOUT: true;

type
  seq_t: 0..SEQ_N-1;
  count_t: 0..MSGS;
  payload_t: 0..MSGS-1;
  budget_t: 0..ERRORS_FULL;

  fwd_kind_t: enum { F_GOOD, F_CRC2, F_CRC1 };
  status_t: enum { ACK_GOOD, ACK_ERROR, ACK_IGNORED };
  mode_t: enum { M_FULL, M_ONE };

  flit_t: record
    kind: fwd_kind_t;
    seq: seq_t;
    payload: payload_t;
  end;

  ack_t: record
    seq: seq_t;
    status: status_t;
  end;

var
  -- Transmitter, absolute counts of flits
  ack_ptr: count_t;
  tx_ptr: count_t;
  tail: count_t;
  ignored_used: boolean;

  -- Receiver
  delivered: count_t;
  discard: boolean;
  err_pending: boolean;

  -- Channels, oldest entry first
  fwd: array [1..FWD_CAP] of flit_t;
  fwd_n: 0..FWD_CAP;
  rev: array [1..REV_CAP] of ack_t;
  rev_n: 0..REV_CAP;

  mode: mode_t;
  budget: budget_t;
  header_loss: boolean;  -- the single mode may still lose one ack header

function seq_of(n: count_t): seq_t;
begin
  return n % SEQ_N;
end;

function seq_diff(a: seq_t; b: seq_t): seq_t;
begin
  return (a + SEQ_N - b) % SEQ_N;
end;

procedure fwd_push(f: flit_t);
begin
  fwd_n := fwd_n + 1;
  fwd[fwd_n] := f;
end;

procedure fwd_pop();
begin
  for i: 1..FWD_CAP - 1 do
    fwd[i] := fwd[i + 1];
  end;
  undefine fwd[fwd_n];
  fwd_n := fwd_n - 1;
end;

procedure rev_push(k: ack_t);
begin
  rev_n := rev_n + 1;
  rev[rev_n] := k;
end;

procedure rev_pop();
begin
  for i: 1..REV_CAP - 1 do
    rev[i] := rev[i + 1];
  end;
  undefine rev[rev_n];
  rev_n := rev_n - 1;
end;

procedure rx_error();
begin
  if !discard then
    err_pending := true;
    discard := true;
  end;
end;

-- Start fresh, in each mode
ruleset m: mode_t do
  startstate "fresh link"
    ack_ptr := 0;
    tx_ptr := 0;
    tail := 0;
    ignored_used := false;
    delivered := 0;
    discard := false;
    err_pending := false;
    undefine fwd;
    fwd_n := 0;
    undefine rev;
    rev_n := 0;
    mode := m;
    if m = M_FULL then
      budget := ERRORS_FULL;
      header_loss := false;
    else
      budget := 1;
      header_loss := true;
    end;
  end;
end;

-- Send a DATA flit, new or replayed, possibly corrupted
ruleset c: fwd_kind_t do
  rule "send data"
    fwd_n < FWD_CAP
    & (tx_ptr < tail | (tail < MSGS & tail - ack_ptr < WINDOW))
    & (c = F_GOOD | budget > 0)
  ==>
  var f: flit_t;
  begin
    f.kind := c;
    if c = F_CRC1 then
      undefine f.seq;
      undefine f.payload;
    else
      f.seq := seq_of(tx_ptr);
      f.payload := tx_ptr;
    end;
    if c != F_GOOD then
      budget := budget - 1;
    end;
    fwd_push(f);
    if tx_ptr = tail then
      tail := tail + 1;
    end;
    tx_ptr := tx_ptr + 1;
  end;
end;

-- An IDLE flit whose header fails CRC1 looks like a lost DATA flit
rule "send corrupted idle"
  fwd_n < FWD_CAP & budget > 0
==>
var f: flit_t;
begin
  undefine f;
  f.kind := F_CRC1;
  budget := budget - 1;
  fwd_push(f);
end;

rule "receive flit"
  fwd_n > 0
==>
var f: flit_t;
    d: seq_t;
begin
  f := fwd[1];
  fwd_pop();

  if f.kind = F_CRC1 then
    rx_error();
  else
    d := seq_diff(f.seq, seq_of(delivered));
    if d = 0 then
      if f.kind = F_GOOD then
        assert f.payload = delivered "delivered out of order";
        delivered := delivered + 1;
        discard := false;
      else
        -- Expected flit with a bad CRC2 is answered with ERROR even when discarding
        err_pending := true;
        discard := true;
      end;
    elsif d >= SEQ_N - WINDOW then
      assert f.payload < delivered "duplicate that was never delivered";
      if f.kind != F_GOOD then
        rx_error();
      end;
    elsif d < WINDOW then
      rx_error();
    else
      error "sequence number outside the window";
    end;
  end;
end;

-- Send the current ack, or lose the header that carries it
ruleset lost: boolean do
  rule "send ack"
    rev_n < REV_CAP
    & (!lost | (mode = M_FULL & budget > 0) | (mode = M_ONE & header_loss))
  ==>
  var k: ack_t;
  begin
    k.seq := (delivered + SEQ_N - 1) % SEQ_N;
    if err_pending then
      k.status := ACK_ERROR;
    elsif discard then
      k.status := ACK_IGNORED;
    else
      k.status := ACK_GOOD;
    end;
    err_pending := false;
    if lost & mode = M_FULL then
      budget := budget - 1;
    elsif lost then
      header_loss := false;
    else
      rev_push(k);
    end;
  end;
end;

rule "receive ack"
  rev_n > 0
==>
var k: ack_t;
    offset: seq_t;
    accept: boolean;
begin
  k := rev[1];
  rev_pop();

  -- offset of ack_seq from A - 1
  offset := seq_diff(k.seq, seq_diff(seq_of(ack_ptr), 1));
  if NARROW_ACCEPT then
    accept := offset >= 1 & offset <= tail - ack_ptr;
  else
    accept := offset <= tail - ack_ptr;
  end;

  if accept then
    ack_ptr := ack_ptr + offset;
    if offset != 0 then
      ignored_used := false;
    end;
    if tx_ptr < ack_ptr | k.status = ACK_ERROR then
      tx_ptr := ack_ptr;
    end;
    if ERROR_SPENDS_IGNORED & k.status = ACK_ERROR then
      ignored_used := true;
    end;
    if IGNORED_REWIND & k.status = ACK_IGNORED & !ignored_used then
      tx_ptr := ack_ptr;
      ignored_used := true;
    end;
  else
    assert NARROW_ACCEPT "ack outside A - 1 to tail - 1";
  end;
end;

-- Replay timeout, left out of the single-fault mode
rule "replay timeout"
  TIMEOUT & mode = M_FULL & ack_ptr < tail
==>
begin
  tx_ptr := ack_ptr;
end;

invariant "pointer order"
  ack_ptr <= tx_ptr & tx_ptr <= tail & tail - ack_ptr <= WINDOW;

invariant "acked only what was delivered"
  ack_ptr <= delivered & delivered <= tail;

liveness "every flit delivered and acknowledged"
  delivered = MSGS & ack_ptr = MSGS;
