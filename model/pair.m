-- parent and backup parent ports sharing one receive store, each facing its own
-- far end, with a route change while flits are in flight on both ports

const
  -- set to true to get the rule that was found broken: only the port that loses
  -- the route is retrained, so the other one can commit a flit whose header
  -- beat arrived before it was routed
  OLD_PAIR: false;

  SEQS: 2;
  DEPTH: 1;     -- flits on each wire
  ALIGN: 2;     -- good TRAIN flits in a row, more than the wire holds

type
  port_t: 0..1;
  seq_t: 0..SEQS-1;

  lstate_t: enum { TRAIN, ACTIVE };
  kind_t: enum { K_TRAIN, K_NULL, K_DATA };
  -- receive framing of a hub port: header beat next, the other beats next, or
  -- the rest of a flit that a retrain cut in two
  framing_t: enum { AT_HEADER, AT_TAIL, AT_REST };

  -- what the beats of a flit carry: for DATA the flit itself, otherwise junk
  body_t: record
    valid: boolean;
    source: port_t;
    seq: seq_t;
    fresh: boolean;  -- sent in a session that began after the route change
  end;

  flit_t: record
    kind: kind_t;
    aligned: boolean;
    seq: seq_t;
    body: body_t;
  end;

  wire_t: record
    count: 0..DEPTH;
    flit: array [0..DEPTH-1] of flit_t;
  end;

  end_t: record
    state: lstate_t;
    run: 0..ALIGN;
    aligned: boolean;
    framing: framing_t;
    next_seq: seq_t;  -- next to send at a far end, next to take at a hub port
    fresh: boolean;
  end;

var
  route: port_t;
  changed: boolean;
  hub: array [port_t] of end_t;
  far: array [port_t] of end_t;
  up: array [port_t] of wire_t;    -- far end p to hub port p
  down: array [port_t] of wire_t;  -- hub port p to far end p
  -- the row both ports write, in two lanes: the header beat, and the beats
  -- that follow it
  head: body_t;
  tail: body_t;

function junk(): body_t;
var j: body_t;
begin
  undefine j;
  j.valid := false;
  return j;
end;

procedure push(var w: wire_t; f: flit_t);
begin
  assert w.count < DEPTH "wire overflow";
  w.flit[w.count] := f;
  w.count := w.count + 1;
end;

procedure pop(var w: wire_t);
begin
  for i: 0..DEPTH-1 do
    if i < DEPTH-1 then w.flit[i] := w.flit[i+1]; end;
  end;
  undefine w.flit[DEPTH-1];
  w.count := w.count - 1;
end;

procedure retrain(var e: end_t);
begin
  e.state := TRAIN;
  e.run := 0;
  e.aligned := false;
  e.next_seq := 0;
  undefine e.fresh;
  if e.framing = AT_TAIL then e.framing := AT_REST; end;
end;

procedure activate(var e: end_t);
begin
  e.state := ACTIVE;
  undefine e.run;
  e.next_seq := 0;
  e.fresh := changed;
end;

-- bring-up and link-down on a good flit; taken is set when the flit goes on to
-- the sequenced path
procedure bring_up(var e: end_t; f: flit_t; var taken: boolean);
begin
  taken := false;
  if f.kind = K_TRAIN then
    if e.state = ACTIVE then
      if !f.aligned then retrain(e); end;
    else
      if e.run < ALIGN then e.run := e.run + 1; end;
      e.aligned := e.aligned | e.run = ALIGN;
      if e.aligned & f.aligned then activate(e); end;
    end;
    return;
  end;
  if e.state = TRAIN then
    if !e.aligned then
      e.run := 0;
      return;
    end;
    activate(e);
  end;
  taken := true;
end;

function train_flit(e: end_t): flit_t;
var f: flit_t;
begin
  undefine f;
  f.kind := K_TRAIN;
  f.aligned := e.aligned;
  return f;
end;

startstate
begin
  route := 0;
  changed := false;
  for p: port_t do
    undefine hub[p];
    undefine far[p];
    hub[p].framing := AT_HEADER;
    far[p].framing := AT_HEADER;
    retrain(hub[p]);
    retrain(far[p]);
    up[p].count := 0;
    undefine up[p].flit;
    down[p].count := 0;
    undefine down[p].flit;
  end;
  head := junk();
  tail := junk();
end;

ruleset p: port_t do
  rule "far end sends TRAIN"
    far[p].state = TRAIN & up[p].count < DEPTH
  ==>
  begin
    push(up[p], train_flit(far[p]));
  end;

  rule "far end sends NULL"
    far[p].state = ACTIVE & up[p].count < DEPTH
  ==>
  var f: flit_t;
  begin
    undefine f;
    f.kind := K_NULL;
    push(up[p], f);
  end;

  -- the far end's replay is left to the link model, so it just moves on
  rule "far end sends DATA"
    far[p].state = ACTIVE & up[p].count < DEPTH
  ==>
  var f: flit_t;
  begin
    alias e: far[p] do
      undefine f;
      f.kind := K_DATA;
      f.seq := e.next_seq;
      f.body.valid := true;
      f.body.source := p;
      f.body.seq := e.next_seq;
      f.body.fresh := e.fresh;
      push(up[p], f);
      e.next_seq := (e.next_seq + 1) % SEQS;
    end;
  end;

  rule "hub port sends TRAIN"
    hub[p].state = TRAIN & down[p].count < DEPTH
  ==>
  begin
    push(down[p], train_flit(hub[p]));
  end;

  rule "hub port sends NULL"
    hub[p].state = ACTIVE & down[p].count < DEPTH
  ==>
  var f: flit_t;
  begin
    undefine f;
    f.kind := K_NULL;
    push(down[p], f);
  end;

  -- every beat goes into the row of the routed port, kept only if the flit is good
  rule "header beat reaches the hub port"
    up[p].count > 0 & hub[p].framing != AT_TAIL
  ==>
  begin
    alias e: hub[p] do
      if p = route then
        if e.framing = AT_REST | up[p].flit[0].kind != K_DATA then
          head := junk();
        else
          head := up[p].flit[0].body;
        end;
      end;
      if e.framing = AT_REST then
        -- the rest of a cut flit taken as a header beat, so this flit fails its CRC
        pop(up[p]);
        if e.state = TRAIN & !e.aligned then e.run := 0; end;
        e.framing := AT_HEADER;
      else
        e.framing := AT_TAIL;
      end;
    end;
  end;

  rule "rest of the flit reaches the hub port"
    up[p].count > 0 & hub[p].framing = AT_TAIL
  ==>
  var f: flit_t;
      taken: boolean;
  begin
    f := up[p].flit[0];
    pop(up[p]);
    alias e: hub[p] do
      if p = route then
        if f.kind != K_DATA then
          tail := junk();
        else
          tail := f.body;
        end;
      end;
      e.framing := AT_HEADER;
      bring_up(e, f, taken);
      if taken & f.kind = K_DATA & p = route & f.seq = e.next_seq then
        if !head.valid | !tail.valid then error "flit delivered with a beat it never received"; end;
        if head.source != p | head.seq != f.seq | tail.source != p | tail.seq != f.seq then
          error "flit delivered with another flit's beat";
        end;
        if changed & (!head.fresh | !tail.fresh) then
          error "flit sent before the route change delivered after it";
        end;
        e.next_seq := (e.next_seq + 1) % SEQS;
      end;
    end;
  end;

  rule "flit reaches the far end"
    down[p].count > 0
  ==>
  var f: flit_t;
      taken: boolean;
  begin
    f := down[p].flit[0];
    pop(down[p]);
    bring_up(far[p], f, taken);
  end;
end;

rule "route changes"
  !changed
==>
begin
  route := 1 - route;
  changed := true;
  retrain(hub[1 - route]);
  if !OLD_PAIR then retrain(hub[route]); end;
end;

liveness "the routed port comes up"
  hub[route].state = ACTIVE & far[route].state = ACTIVE;
