-- link replay between two ends, 2-bit sequence numbers over a 2-entry replay
-- buffer and 2 receive credits (the ratio of 16 to 8 of the real link)

const
  -- set one to true to get the rule that the design review found broken
  OLD_DR01: false;  -- an ACTIVE receiver ignores TRAIN
  OLD_DR07: false;  -- one TRAIN flag, ACTIVE on the peer's aligned flag
  OLD_DR10: false;  -- no NULL while flits are unacknowledged, replays keep old ack and credit
  OLD_DR16: false;  -- last in-order number 0 at ACTIVE
  OLD_STALE: false; -- any good non-TRAIN flit brings an aligned end up, new flits go at once

  SEQS: 4;
  REPLAY: 2;
  RX: 2;
  DEPTH: 2;
  LIMIT: 1;
  MESSAGES: 3;  -- sequenced flits per session
  ALIGN: 3;  -- good TRAIN flits in a row, more than the wire holds
  FAULTS: 1;  -- lost or corrupted flits, early replay timers and free link-downs

type
  end_t: 0..1;
  seq_t: 0..SEQS-1;
  slot_t: 0..REPLAY;
  occ_t: 0..RX;
  payload_t: 0..MESSAGES-1;
  count_t: 0..MESSAGES;

  lstate_t: enum { TRAIN, ACTIVE };
  fkind_t: enum { F_TRAIN, F_NULL, F_NAK, F_DATA };

  flit_t: record
    kind: fkind_t;
    aligned: boolean;
    seen: boolean;
    seq: seq_t;
    ack: seq_t;
    credit: seq_t;
    payload: payload_t;
    run: boolean;
    echo: boolean;
  end;

  channel_t: record
    count: 0..DEPTH;
    slot: array [0..DEPTH-1] of flit_t;
  end;

  end_rec_t: record
    state: lstate_t;
    train_run: 0..ALIGN;
    trained: boolean;
    aligned: boolean;
    seen: boolean;
    peer_run: boolean;
    acked: boolean;
    peer_up: boolean;
    -- transmit side
    next_seq: seq_t;
    ack_seen: seq_t;
    credit_seen: seq_t;
    resend: slot_t;
    retries: 0..LIMIT;
    buffer: array [0..REPLAY-1] of payload_t;
    buffer_ack: array [0..REPLAY-1] of seq_t;
    buffer_credit: array [0..REPLAY-1] of seq_t;
    next_payload: count_t;
    -- receive side
    last: seq_t;
    occupancy: occ_t;
    freed: seq_t;
    owed: boolean;
    nak_owed: boolean;
    nak_sent: boolean;
    expect: count_t;
  end;

var
  link: array [end_t] of end_rec_t;
  wire: array [end_t] of channel_t;  -- wire[x] carries flits from x
  calm: boolean;
  faults: 0..FAULTS;
  downs: array [end_t] of 0..1;
  -- an end that went down sends TRAIN for at least eight flit times before it
  -- can be aligned again, and not all of those flits are lost, so the peer
  -- has taken one of them before the end goes ACTIVE
  heard: array [end_t] of boolean;
  run: array [end_t] of boolean;    -- training run, toggled at every link-down

function modsub(a: seq_t; b: seq_t): seq_t;
begin
  return (a + SEQS - b) % SEQS;
end;

function unacked(x: end_t): slot_t;
begin
  return modsub(link[x].next_seq, (link[x].ack_seen + 1) % SEQS);
end;

function outstanding(x: end_t): 0..SEQS-1;
begin
  return modsub(link[x].next_seq, link[x].credit_seen);
end;

function room(x: end_t): boolean;
begin
  return wire[x].count < DEPTH;
end;

procedure push(x: end_t; f: flit_t);
begin
  assert wire[x].count < DEPTH "wire overflow";
  wire[x].slot[wire[x].count] := f;
  wire[x].count := wire[x].count + 1;
end;

procedure pop(x: end_t);
begin
  for i: 0..DEPTH-1 do
    if i < DEPTH-1 then wire[x].slot[i] := wire[x].slot[i+1]; end;
  end;
  undefine wire[x].slot[DEPTH-1];
  wire[x].count := wire[x].count - 1;
end;

-- link state changes

procedure go_train(x: end_t);
begin
  alias e: link[x] do
    if calm & e.state = ACTIVE then
      if downs[x] = 1 then error "link went down twice after faults stopped"; end;
      downs[x] := 1;
    end;
    undefine e;
    heard[x] := false;
    run[x] := !run[x];
    e.state := TRAIN;
    e.train_run := 0;
    e.trained := false;
    e.aligned := false;
    e.seen := false;
    e.acked := false;
  end;
end;

procedure go_active(x: end_t; up: boolean);
begin
  alias e: link[x] do
    e.state := ACTIVE;
    e.peer_up := up | OLD_STALE;
    undefine e.train_run;
    undefine e.trained;
    undefine e.acked;
    e.next_seq := 0;
    e.ack_seen := SEQS - 1;
    e.credit_seen := 0;
    e.resend := 0;
    e.retries := 0;
    undefine e.buffer;
    undefine e.buffer_ack;
    undefine e.buffer_credit;
    e.next_payload := 0;
    e.last := OLD_DR16 ? 0 : SEQS - 1;
    e.occupancy := 0;
    e.freed := 0;
    e.owed := true;
    e.nak_owed := false;
    e.nak_sent := false;
    e.expect := 0;
  end;
end;

-- header fields of an ACTIVE end

procedure stamp(x: end_t; var f: flit_t);
begin
  f.ack := link[x].last;
  f.credit := link[x].freed;
  link[x].owed := false;
end;

-- NULL and NAK name the peer's training run that this end came up against
procedure stamp_run(x: end_t; var f: flit_t);
begin
  stamp(x, f);
  if !OLD_STALE then f.echo := link[x].peer_run; end;
end;

procedure take_ack(x: end_t; a: seq_t);
var k: seq_t;
    n: slot_t;
begin
  alias e: link[x] do
    k := modsub(a, e.ack_seen);
    n := unacked(x);
    if k > 0 & k <= n then
      for i: 0..REPLAY-1 do
        if i + k < n then
          e.buffer[i] := e.buffer[i+k];
          if OLD_DR10 then
            e.buffer_ack[i] := e.buffer_ack[i+k];
            e.buffer_credit[i] := e.buffer_credit[i+k];
          end;
        else
          undefine e.buffer[i];
          undefine e.buffer_ack[i];
          undefine e.buffer_credit[i];
        end;
      end;
      e.ack_seen := a;
      e.resend := (e.resend > k) ? e.resend - k : 0;
      e.retries := 0;
    end;
  end;
end;

procedure take_credit(x: end_t; c: seq_t);
begin
  alias e: link[x] do
    if modsub(c, e.credit_seen) > outstanding(x) then
      error "credit returned for a flit that was never sent";
    end;
    e.credit_seen := c;
  end;
end;

procedure replay(x: end_t);
begin
  alias e: link[x] do
    if e.retries = LIMIT then
      go_train(x);
    else
      e.retries := e.retries + 1;
      e.resend := 0;
    end;
  end;
end;

procedure take_flit(x: end_t; f: flit_t);
begin
  alias e: link[x] do
    if f.kind = F_TRAIN then
      if f.run = run[1-x] then heard[1-x] := true; end;
      -- a TRAIN that saw this run aligned is a straggler from the bring-up,
      -- so only another TRAIN takes an ACTIVE end down
      if e.state = ACTIVE then
        if f.aligned & f.seen & f.echo = run[x] then
          -- the peer is still training, so it is owed a NULL
          if !OLD_STALE then e.owed := true; end;
        elsif !OLD_DR01 then
          go_train(x);
        end;
      else
        -- alignment counts only after this end has sent a TRAIN of its own,
        -- and the peer's flag is taken from its latest TRAIN
        if e.trained & e.train_run < ALIGN then e.train_run := e.train_run + 1; end;
        e.aligned := e.train_run = ALIGN;
        e.seen := f.aligned;
        if f.aligned then e.peer_run := f.run; else undefine e.peer_run; end;
        e.acked := f.seen & f.echo = run[x];
        if e.aligned & heard[x] & (OLD_DR07 ? f.aligned : (f.aligned & e.acked)) then
          go_active(x, false);
        end;
      end;
      return;
    end;

    if e.state = TRAIN then
      if !e.aligned then e.train_run := 0; end;
      if !e.aligned | !e.seen | !heard[x] | OLD_DR07 then return; end;
      -- a flit left over from an abandoned bring-up must not bring the end up, so only a
      -- NULL or NAK that names this run does
      if !OLD_STALE & (f.kind = F_DATA | f.echo != run[x]) then return; end;
      go_active(x, true);
    end;
    e.peer_up := true;

    take_ack(x, f.ack);
    if e.state != ACTIVE then return; end;
    take_credit(x, f.credit);

    switch f.kind
    case F_NAK:
      if unacked(x) > 0 then replay(x); end;
    case F_DATA:
      if f.seq = (e.last + 1) % SEQS then
        if e.occupancy = RX then error "receive buffer overflow"; end;
        if f.payload != e.expect then error "flit delivered out of order, lost or twice"; end;
        e.occupancy := e.occupancy + 1;
        e.last := f.seq;
        e.expect := e.expect + 1;
        e.nak_sent := false;
        e.owed := true;
      elsif modsub(e.last, f.seq) < REPLAY then
        e.owed := true;
      elsif !e.nak_sent then
        e.nak_owed := true;
      end;
    else
    end;
  end;
end;

startstate
begin
  calm := false;
  faults := 0;
  for x: end_t do
    undefine link[x];
    link[x].state := TRAIN;
    run[x] := false;
    go_train(x);
    wire[x].count := 0;
    undefine wire[x].slot;
    downs[x] := 0;
  end;
end;

ruleset x: end_t do
  rule "send TRAIN"
    link[x].state = TRAIN & room(x)
  ==>
  var f: flit_t;
  begin
    undefine f;
    f.kind := F_TRAIN;
    f.aligned := link[x].aligned;
    f.seen := link[x].seen;
    f.run := run[x];
    if link[x].seen then f.echo := link[x].peer_run; end;
    link[x].trained := true;
    push(x, f);
  end;

  rule "send NAK"
    link[x].state = ACTIVE & link[x].nak_owed & room(x)
  ==>
  var f: flit_t;
  begin
    undefine f;
    f.kind := F_NAK;
    stamp_run(x, f);
    link[x].nak_owed := false;
    link[x].nak_sent := true;
    push(x, f);
  end;

  -- an end that came up on a TRAIN holds new flits until the peer is heard to be up, because
  -- the peer drops them while it trains
  rule "send new flit"
    link[x].state = ACTIVE & link[x].peer_up & link[x].next_payload < MESSAGES
    & link[x].resend = unacked(x)
    & unacked(x) < REPLAY & outstanding(x) < RX & room(x)
  ==>
  var f: flit_t;
  begin
    alias e: link[x] do
      undefine f;
      f.kind := F_DATA;
      f.seq := e.next_seq;
      f.payload := e.next_payload;
      stamp(x, f);
      e.buffer[unacked(x)] := e.next_payload;
      if OLD_DR10 then
        e.buffer_ack[unacked(x)] := f.ack;
        e.buffer_credit[unacked(x)] := f.credit;
      end;
      e.next_payload := e.next_payload + 1;
      e.next_seq := (e.next_seq + 1) % SEQS;
      e.resend := unacked(x);
      push(x, f);
    end;
  end;

  rule "replay a flit"
    link[x].state = ACTIVE & link[x].resend < unacked(x) & room(x)
  ==>
  var f: flit_t;
  begin
    alias e: link[x] do
      undefine f;
      f.kind := F_DATA;
      f.seq := (e.ack_seen + 1 + e.resend) % SEQS;
      f.payload := e.buffer[e.resend];
      stamp(x, f);
      if OLD_DR10 then
        f.ack := e.buffer_ack[e.resend];
        f.credit := e.buffer_credit[e.resend];
      end;
      e.resend := e.resend + 1;
      push(x, f);
    end;
  end;

  rule "send NULL"
    link[x].state = ACTIVE & link[x].owed & link[x].resend = unacked(x)
    & !(OLD_DR10 & unacked(x) > 0) & room(x)
  ==>
  var f: flit_t;
  begin
    undefine f;
    f.kind := F_NULL;
    stamp_run(x, f);
    push(x, f);
  end;

  -- before faults stop, an early expiry counts as a fault, and after that the timer is longer
  -- than any round trip
  rule "replay timer expires"
    link[x].state = ACTIVE & unacked(x) > 0 & link[x].resend = unacked(x)
    & (calm -> (wire[0].count = 0 & wire[1].count = 0
                & (link[1-x].state = ACTIVE -> !link[1-x].owed & !link[1-x].nak_owed)))
    & (!calm -> faults < FAULTS)
  ==>
  begin
    if !calm then faults := faults + 1; end;
    replay(x);
  end;

  -- a lost NULL can strand a credit or the first NULL of a session, and only the keep-alive
  -- recovers it
  rule "keep-alive interval ends"
    calm & link[x].state = ACTIVE & !link[x].owed & wire[0].count = 0 & wire[1].count = 0
  ==>
  begin
    link[x].owed := true;
  end;

  rule "receiver frees an entry"
    link[x].state = ACTIVE & link[x].occupancy > 0
  ==>
  begin
    link[x].occupancy := link[x].occupancy - 1;
    link[x].freed := (link[x].freed + 1) % SEQS;
    link[x].owed := true;
  end;

  rule "flit arrives"
    wire[1-x].count > 0
  ==>
  var f: flit_t;
  begin
    f := wire[1-x].slot[0];
    pop(1-x);
    take_flit(x, f);
  end;

  rule "flit is lost"
    !calm & wire[1-x].count > 0 & faults < FAULTS
  ==>
  begin
    faults := faults + 1;
    pop(1-x);
  end;

  rule "flit arrives corrupted"
    !calm & wire[1-x].count > 0 & faults < FAULTS
  ==>
  begin
    faults := faults + 1;
    pop(1-x);
    if link[x].state = ACTIVE & !link[x].nak_sent then link[x].nak_owed := true; end;
    if link[x].state = TRAIN & !link[x].aligned then link[x].train_run := 0; end;
  end;

  rule "silence or retrain takes the end down"
    !calm & link[x].state = ACTIVE & faults < FAULTS
  ==>
  begin
    faults := faults + 1;
    go_train(x);
  end;
end;

rule "faults stop"
  !calm
==>
begin
  calm := true;
end;

function train_in_flight(): boolean;
begin
  return exists x: end_t do exists i: 0..DEPTH-1 do
    i < wire[x].count & wire[x].slot[i].kind = F_TRAIN end end;
end;

invariant "credits are conserved"
  forall x: end_t do
    (link[x].state = ACTIVE & link[1-x].state = ACTIVE & !train_in_flight()) ->
      (outstanding(x) <= RX
       & modsub(link[x].next_seq, link[1-x].freed)
           = link[1-x].occupancy + modsub(link[x].next_seq, (link[1-x].last + 1) % SEQS))
  end;

function finished(x: end_t): boolean;
begin
  if link[x].state != ACTIVE | link[1-x].state != ACTIVE then return false; end;
  return link[x].next_payload = MESSAGES & unacked(x) = 0 & link[1-x].expect = MESSAGES;
end;

liveness "bring-up and traffic complete once faults stop"
  calm & forall x: end_t do finished(x) end;
