-- group engine pipeline on the single-port table, one rule per clock cycle

const
  -- set to false to remove the S3 to S1 forwarding path
  FORWARD: true;
  -- set to false to forward from the write register of a killed message
  KILL_GATES_FORWARD: true;

  GROUPS: 2;
  MEMBERS: 3;
  COUNT_MAX: 3;

type
  group_t: 0..GROUPS-1;
  member_t: 0..MEMBERS-1;
  count_t: 0..COUNT_MAX;
  choice_t: 0..MEMBERS+GROUPS;

  kind_t: enum { MEMBER, CHILD };

  entry_t: record
    counter: count_t;
    child_arrived: boolean;
    sense: boolean;
  end;

  -- expected holds the entry that applying every event in grant order gives, a killed
  -- message left out; killed is the link's decision, which the pipeline reads only at S2
  event_t: record
    valid: boolean;
    kind: kind_t;
    killed: boolean;
    group: group_t;
    member: member_t;
    sense: boolean;
    data: entry_t;
    release: boolean;
    expected: entry_t;
    expected_release: boolean;
    expected_sense: boolean;
  end;

  source_t: record
    busy: boolean;
    sense: boolean;
  end;

var
  odd: boolean;
  s0: event_t;
  s1: event_t;
  s2: event_t;
  table: array [group_t] of entry_t;
  reference: array [group_t] of entry_t;
  member: array [member_t] of source_t;
  child: array [group_t] of source_t;
  released: array [group_t] of boolean;
  forwarded: boolean;
  kill_skipped: boolean;

-- group 0 has members 0 and 1, group 1 has member 2, both count the child
function member_group(m: member_t): group_t;
begin
  if m = 2 then return 1; end;
  return 0;
end;

function reload(g: group_t): count_t;
begin
  if g = 0 then return 3; end;
  return 2;
end;

procedure clear_event(var e: event_t);
begin
  undefine e;
  e.valid := false;
end;

procedure fresh_entry(var d: entry_t; g: group_t; s: boolean);
begin
  d.counter := reload(g);
  d.child_arrived := false;
  d.sense := s;
end;

-- one arrival applied to an entry, as S2 does it
procedure apply(var d: entry_t; var release: boolean; g: group_t; k: kind_t; s: boolean);
begin
  if k = CHILD then
    if d.child_arrived then error "second child ARRIVE in one episode"; end;
    if s != d.sense then error "child ARRIVE with the wrong sense"; end;
    d.child_arrived := true;
  end;
  if d.counter = 0 then error "arrival counted past zero"; end;
  d.counter := d.counter - 1;
  release := d.counter = 0;
  if release then fresh_entry(d, g, !d.sense); end;
end;

function eligible(c: choice_t): boolean;
begin
  if c = 0 then return true; end;
  if c <= MEMBERS then return !member[c-1].busy; end;
  return !child[c-MEMBERS-1].busy;
end;

startstate
begin
  odd := false;
  clear_event(s0);
  clear_event(s1);
  clear_event(s2);
  for g: group_t do
    fresh_entry(table[g], g, false);
    fresh_entry(reference[g], g, false);
    child[g].busy := false;
    child[g].sense := false;
    released[g] := false;
  end;
  for m: member_t do
    member[m].busy := false;
    undefine member[m].sense;
  end;
  forwarded := false;
  kill_skipped := false;
end;

-- even cycle: S2 combines, S0 issues the read of a granted event; a child ARRIVE may be an
-- early message that the link kills at S2
ruleset c: choice_t; kill: boolean do
  rule "even cycle"
    !odd & eligible(c) & (!kill | c > MEMBERS)
  ==>
  var g: group_t;
      k: kind_t;
      s: boolean;
      r: boolean;
  begin
    if s1.valid then
      s2 := s1;
      apply(s2.data, s2.release, s2.group, s2.kind, s2.sense);
      if s2.kind = MEMBER then member[s2.member].sense := s1.data.sense; end;
    else
      clear_event(s2);
    end;

    clear_event(s0);
    kill_skipped := false;
    if c > 0 then
      if c <= MEMBERS then
        g := member_group(c-1);
        k := MEMBER;
        member[c-1].busy := true;
        s0.member := c-1;
      else
        g := c-MEMBERS-1;
        k := CHILD;
        child[g].busy := true;
        s0.sense := child[g].sense;
      end;
      s0.valid := true;
      s0.kind := k;
      s0.group := g;
      s0.killed := kill;
      s0.expected_sense := reference[g].sense;
      s := (k = CHILD) ? child[g].sense : reference[g].sense;
      if kill then
        s0.expected := reference[g];
        s0.expected_release := false;
      else
        apply(reference[g], r, g, k, s);
        s0.expected := reference[g];
        s0.expected_release := r;
      end;
    end;

    forwarded := false;
    odd := true;
  end;
end;

-- odd cycle: S1 takes the read data, S3 writes the table
rule "odd cycle"
  odd
==>
var g: group_t;
begin
  if s0.valid then
    s1 := s0;
    forwarded := FORWARD & s2.valid & s2.group = s0.group
                 & (!s2.killed | !KILL_GATES_FORWARD);
    kill_skipped := s2.valid & s2.killed & s2.group = s0.group;
    if forwarded then
      s1.data := s2.data;
    else
      s1.data := table[s0.group];
    end;
  else
    clear_event(s1);
  end;

  for h: group_t do released[h] := false; end;
  if s2.valid & s2.killed then
    -- nothing is written or sent, and the link offers the flit again whole
    if !child[s2.group].busy then error "killed ARRIVE from an idle child"; end;
    child[s2.group].busy := false;
  elsif s2.valid then
    g := s2.group;
    if s2.data != s2.expected | s2.release != s2.expected_release then
      error "table entry differs from the events applied in grant order";
    end;
    if s2.kind = MEMBER & member[s2.member].sense != s2.expected_sense then
      error "arrival counted in the wrong episode";
    end;
    table[g] := s2.data;

    if s2.release then
      released[g] := true;
      for m: member_t do
        if member_group(m) = g then
          if !(member[m].busy & !isundefined(member[m].sense)
               & member[m].sense = !s2.data.sense) then
            error "release of a member that was not counted";
          end;
          member[m].busy := false;
          undefine member[m].sense;
        end;
      end;
      if !child[g].busy then error "release before the child arrived"; end;
      child[g].busy := false;
      child[g].sense := !child[g].sense;
    end;
  end;
  clear_event(s2);
  clear_event(s0);
  odd := false;
end;

cover "arrival read the cycle after a release was written"
  odd & s0.valid & s0.kind = MEMBER & released[s0.group];

cover "read data forwarded from the write register"
  !odd & forwarded;

cover "killed message read forwarded from the write register"
  !odd & forwarded & s1.killed;

cover "read after a killed message on the same group not forwarded"
  !odd & kill_skipped & s1.valid & !s1.killed;
