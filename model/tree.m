-- tree protocol of one group over a root, a mid hub and a leaf, with the
-- leaf's backup parent on a second child port of the root

const
  -- set one to true to get the rule that the design review found broken
  OLD_DR01: false;  -- a link can go down at one end only
  OLD_DR02: false;  -- the child end sweeps only open groups, no realignment
  OLD_DR03: false;  -- an abort caused by an ARRIVE skips its sender
  OLD_DR04: false;  -- an abort keeps the sense

  BACKUP_EN: true;
  MEMBERS: 2;
  DEPTH: 1;
  EPOCHS: 8;
  LOSSES: 1;  -- link losses in one run
  NO_LINK: 3;

type
  hub_t: 0..2;
  port_t: 0..3;
  child_t: 0..1;
  link_t: 0..2;
  member_t: 0..MEMBERS-1;
  epoch_t: 0..EPOCHS-1;

  gstate_t: enum { ACTIVE, ABORTED, QUIESCED };
  kind_t: enum { ARRIVE, RELEASE, ABORT };
  link_state_t: enum { UP, DOWN, HALF };
  sweep_t: enum { IDLE, PASS, HIT };

  -- span names the hubs whose members an ARRIVE stands for
  msg_t: record
    kind: kind_t;
    epoch: epoch_t;
    sense: boolean;
    span: array [0..2] of boolean;
  end;

  channel_t: record
    count: 0..DEPTH;
    slot: array [0..DEPTH-1] of msg_t;
  end;

  job_t: record
    valid: boolean;
    kind: kind_t;
    epoch: epoch_t;
    sense: boolean;
    local: boolean;
    ports: array [child_t] of boolean;
  end;

  member_reg_t: record
    pending: boolean;
    epoch: epoch_t;
    sense: boolean;
  end;

  hub_rec_t: record
    state: gstate_t;
    epoch: epoch_t;
    sense: boolean;
    counted: array [member_t] of boolean;
    arrived: array [child_t] of boolean;
    child_mask: array [child_t] of boolean;
    route: port_t;
    sweep: array [port_t] of sweep_t;
    job: job_t;
    member: array [member_t] of member_reg_t;
    span: array [hub_t] of boolean;
  end;

var
  hub: array [hub_t] of hub_rec_t;
  down: array [link_t] of channel_t;
  up: array [link_t] of channel_t;
  link: array [link_t] of link_state_t;
  realign: boolean;
  failed_over: boolean;
  losses: 0..LOSSES;

-- topology
-- link 0: root port 0 to mid port 2
-- link 1: mid port 0 to leaf port 2
-- link 2: root port 1 to leaf port 3 (backup)

function link_at(h: hub_t; p: port_t): 0..NO_LINK;
begin
  if h = 0 & p = 0 then return 0; end;
  if h = 1 & p = 2 then return 0; end;
  if h = 1 & p = 0 then return 1; end;
  if h = 2 & p = 2 then return 1; end;
  if BACKUP_EN & h = 0 & p = 1 then return 2; end;
  if BACKUP_EN & h = 2 & p = 3 then return 2; end;
  return NO_LINK;
end;

function parent_hub(k: link_t): hub_t;
begin
  if k = 1 then return 1; end;
  return 0;
end;

function parent_port(k: link_t): port_t;
begin
  if k = 2 then return 1; end;
  return 0;
end;

function child_hub(k: link_t): hub_t;
begin
  if k = 0 then return 1; end;
  return 2;
end;

function child_port(k: link_t): port_t;
begin
  if k = 2 then return 3; end;
  return 2;
end;

-- link and map queries

function seen_up(h: hub_t; p: port_t): boolean;
var k: 0..NO_LINK;
begin
  k := link_at(h, p);
  if k = NO_LINK then return false; end;
  return link[k] = UP | (link[k] = HALF & h = child_hub(k));
end;

function port_down(h: hub_t; p: port_t): boolean;
begin
  return hub[h].sweep[p] != IDLE | !seen_up(h, p);
end;

function uses(h: hub_t; p: port_t): boolean;
begin
  if p < 2 then return hub[h].child_mask[p]; end;
  return h != 0 & hub[h].route = p;
end;

function map_down(h: hub_t): boolean;
begin
  return exists p: port_t do uses(h, p) & port_down(h, p) end;
end;

function room(h: hub_t; p: port_t): boolean;
var k: 0..NO_LINK;
begin
  k := link_at(h, p);
  if k = NO_LINK then return true; end;
  if link[k] != UP then return true; end;
  if p < 2 then return down[k].count < DEPTH; end;
  return up[k].count < DEPTH;
end;

-- an event that can emit holds an up slot and a down job slot
function can_emit(h: hub_t): boolean;
begin
  return !hub[h].job.valid & (h = 0 | room(h, hub[h].route));
end;

function complete(h: hub_t): boolean;
begin
  return hub[h].state = ACTIVE
       & (forall m: member_t do hub[h].counted[m] end)
       & (forall c: child_t do hub[h].child_mask[c] -> hub[h].arrived[c] end);
end;

function open(h: hub_t): boolean;
begin
  return (exists m: member_t do hub[h].counted[m] end)
       | (exists c: child_t do hub[h].arrived[c] end);
end;

function waiting(h: hub_t): boolean;
begin
  return h != 0 & complete(h);
end;

function quiet(): boolean;
begin
  return (forall k: link_t do down[k].count = 0 & up[k].count = 0 end)
       & (forall h: hub_t do
            !hub[h].job.valid & (forall p: port_t do hub[h].sweep[p] = IDLE end)
          end);
end;

-- a flit that waits for a hub is taken before the hub advances twice past
-- it, so a stale flit never aliases a later epoch
function fresh(h: hub_t; skip_down: 0..NO_LINK; skip_up: 0..NO_LINK): boolean;
begin
  return forall k: link_t do
    (child_hub(k) = h & k != skip_down & down[k].count > 0
       -> down[k].slot[0].epoch = hub[h].epoch)
    & (parent_hub(k) = h & k != skip_up & up[k].count > 0
       -> up[k].slot[0].epoch = hub[h].epoch)
  end;
end;

function in_tree(h: hub_t): boolean;
begin
  if h = 0 then return true; end;
  if h = 1 then return hub[0].child_mask[0]; end;
  if hub[2].route = 2 then return hub[1].child_mask[0] & hub[0].child_mask[0]; end;
  return hub[0].child_mask[1];
end;

-- channels

procedure enqueue(var c: channel_t; h: hub_t; kind: kind_t; e: epoch_t; s: boolean);
begin
  assert c.count < DEPTH "channel overflow";
  c.slot[c.count].kind := kind;
  c.slot[c.count].epoch := e;
  c.slot[c.count].sense := s;
  if kind = ABORT then undefine c.slot[c.count].sense; end;
  for i: hub_t do c.slot[c.count].span[i] := hub[h].span[i]; end;
  if kind != ARRIVE then undefine c.slot[c.count].span; end;
  c.count := c.count + 1;
end;

procedure send(h: hub_t; p: port_t; kind: kind_t; e: epoch_t; s: boolean);
var k: 0..NO_LINK;
begin
  k := link_at(h, p);
  if k = NO_LINK then return; end;
  if link[k] != UP then return; end;
  if p < 2 then
    enqueue(down[k], h, kind, e, s);
  else
    enqueue(up[k], h, kind, e, s);
  end;
end;

procedure pop(var c: channel_t);
begin
  for i: 0..DEPTH-1 do
    if i < DEPTH-1 then c.slot[i] := c.slot[i+1]; end;
  end;
  undefine c.slot[DEPTH-1];
  c.count := c.count - 1;
end;

procedure flush(var c: channel_t);
begin
  c.count := 0;
  undefine c.slot;
end;

-- group actions

procedure clear_episode(h: hub_t);
begin
  for m: member_t do hub[h].counted[m] := false; end;
  for c: child_t do hub[h].arrived[c] := false; end;
  for i: hub_t do hub[h].span[i] := false; end;
end;

procedure abort_group(h: hub_t; skip: port_t; has_skip: boolean);
var old: epoch_t;
begin
  alias g: hub[h] do
    old := g.epoch;
    g.epoch := (g.epoch + 1) % EPOCHS;
    if !OLD_DR04 then g.sense := false; end;
    if g.state != QUIESCED then g.state := ABORTED; end;
    clear_episode(h);

    if h != 0 & !(has_skip & skip = g.route) then
      send(h, g.route, ABORT, old, false);
    end;

    assert !g.job.valid "down job slot taken";
    g.job.valid := true;
    g.job.kind := ABORT;
    g.job.epoch := old;
    undefine g.job.sense;
    g.job.local := true;
    for c: child_t do
      g.job.ports[c] := g.child_mask[c] & !(has_skip & skip = c);
    end;
  end;
end;

procedure release_group(h: hub_t);
begin
  alias g: hub[h] do
    assert !g.job.valid "down job slot taken";
    g.job.valid := true;
    g.job.kind := RELEASE;
    g.job.epoch := g.epoch;
    g.job.sense := g.sense;
    g.job.local := true;
    for c: child_t do g.job.ports[c] := g.child_mask[c]; end;

    g.sense := !g.sense;
    clear_episode(h);
  end;
end;

-- the root completes only when every hub of the tree is spanned by an
-- ARRIVE of this episode
procedure subtree_done(h: hub_t);
begin
  hub[h].span[h] := true;
  if h = 0 then
    for i: hub_t do
      if in_tree(i) & !hub[0].span[i] then error "release before every member of the tree arrived"; end;
    end;
    for m: member_t do
      assert hub[0].member[m].pending
           & hub[0].member[m].epoch = hub[0].epoch
           & hub[0].member[m].sense = hub[0].sense "release of a member that did not arrive";
    end;
    release_group(h);
  else
    send(h, hub[h].route, ARRIVE, hub[h].epoch, hub[h].sense);
  end;
end;

-- message handlers

procedure take_down(h: hub_t; p: port_t; msg: msg_t);
begin
  alias g: hub[h] do
    if p != g.route then error "down message from a port that is not the route"; end;
    if msg.epoch != g.epoch then return; end;

    switch msg.kind
    case ARRIVE:
      error "ARRIVE on a down channel";
    case RELEASE:
      if g.state != ACTIVE then error "RELEASE to a group that is not ACTIVE"; end;
      if !complete(h) then error "RELEASE before the subtree is complete"; end;
      if msg.sense != g.sense then error "RELEASE with the wrong sense"; end;
      release_group(h);
    case ABORT:
      abort_group(h, p, true);
    end;
  end;
end;

procedure take_up(h: hub_t; p: port_t; msg: msg_t);
begin
  alias g: hub[h] do
    if msg.epoch != g.epoch then return; end;

    switch msg.kind
    case ARRIVE:
      if !g.child_mask[p] then
        -- answer the sender alone and leave the group as it is
        assert !g.job.valid "down job slot taken";
        g.job.valid := true;
        g.job.kind := ABORT;
        g.job.epoch := msg.epoch;
        undefine g.job.sense;
        g.job.local := false;
        for c: child_t do g.job.ports[c] := (c = p); end;
      elsif g.state != ACTIVE then
        abort_group(h, p, OLD_DR03);
      elsif map_down(h) then
        abort_group(h, 0, false);
      else
        if g.arrived[p] then error "second ARRIVE from one child in an episode"; end;
        if msg.sense != g.sense then error "ARRIVE with the wrong sense"; end;
        g.arrived[p] := true;
        for i: hub_t do g.span[i] := g.span[i] | msg.span[i]; end;
        if complete(h) then subtree_done(h); end;
      end;
    case RELEASE:
      error "RELEASE on an up channel";
    case ABORT:
      -- a hub outside the group's map cannot abort it
      if g.child_mask[p] then
        abort_group(h, p, true);
      end;
    end;
  end;
end;

-- epochs are only compared and advanced, so every state is stored with the
-- root at epoch 0 to fold away the rotations
procedure shift(var e: epoch_t; d: epoch_t);
begin
  if !isundefined(e) then e := (e + EPOCHS - d) % EPOCHS; end;
end;

procedure normalize();
var d: epoch_t;
begin
  d := hub[0].epoch;
  for h: hub_t do
    shift(hub[h].epoch, d);
    shift(hub[h].job.epoch, d);
    for m: member_t do shift(hub[h].member[m].epoch, d); end;
  end;
  for k: link_t do
    for i: 0..DEPTH-1 do
      shift(down[k].slot[i].epoch, d);
      shift(up[k].slot[i].epoch, d);
    end;
  end;
end;

-- initial state

startstate
begin
  for h: hub_t do
    hub[h].state := ACTIVE;
    hub[h].epoch := 0;
    hub[h].sense := false;
    clear_episode(h);
    for c: child_t do hub[h].child_mask[c] := false; end;
    hub[h].route := 2;
    for p: port_t do hub[h].sweep[p] := IDLE; end;
    hub[h].job.valid := false;
    undefine hub[h].job.kind;
    undefine hub[h].job.epoch;
    undefine hub[h].job.sense;
    undefine hub[h].job.local;
    undefine hub[h].job.ports;
    for m: member_t do
      hub[h].member[m].pending := false;
      undefine hub[h].member[m].epoch;
      undefine hub[h].member[m].sense;
    end;
  end;
  hub[0].child_mask[0] := true;
  hub[1].child_mask[0] := true;

  for k: link_t do
    flush(down[k]);
    flush(up[k]);
    link[k] := UP;
  end;
  if !BACKUP_EN then link[2] := DOWN; end;
  realign := false;
  failed_over := false;
  losses := 0;
end;

-- members

ruleset h: hub_t; m: member_t do
  rule "member arrives"
    hub[h].state = ACTIVE & !hub[h].member[m].pending & can_emit(h)
    & fresh(h, NO_LINK, NO_LINK)
  ==>
  begin
    if map_down(h) then
      abort_group(h, 0, false);
    else
      if hub[h].counted[m] then error "member counted twice"; end;
      hub[h].counted[m] := true;
      hub[h].member[m].pending := true;
      hub[h].member[m].epoch := hub[h].epoch;
      hub[h].member[m].sense := hub[h].sense;
      if complete(h) then subtree_done(h); end;
    end;
    normalize();
  end;
end;

-- deadline and software

ruleset h: hub_t do
  rule "deadline expires"
    hub[h].state = ACTIVE & open(h) & !complete(h) & can_emit(h) & fresh(h, NO_LINK, NO_LINK)
  ==>
  begin
    abort_group(h, 0, false);
    normalize();
  end;

  rule "software quiesces"
    hub[h].state = ACTIVE & !waiting(h) & can_emit(h) & fresh(h, NO_LINK, NO_LINK)
  ==>
  begin
    hub[h].state := QUIESCED;
    abort_group(h, 0, false);
    normalize();
  end;

  rule "software re-enables"
    hub[h].state = QUIESCED & !realign
  ==>
  begin
    hub[h].state := ACTIVE;
  end;

  rule "software re-arms"
    hub[h].state = ABORTED & !realign
  ==>
  begin
    hub[h].state := ACTIVE;
  end;

  rule "fan-out takes a job"
    hub[h].job.valid
    & (forall c: child_t do hub[h].job.ports[c] -> room(h, c) end)
  ==>
  begin
    alias j: hub[h].job do
      for c: child_t do
        if j.ports[c] then
          if j.kind = RELEASE then
            send(h, c, RELEASE, j.epoch, j.sense);
          else
            send(h, c, ABORT, j.epoch, false);
          end;
        end;
      end;

      if j.local then
        for m: member_t do
          alias r: hub[h].member[m] do
            if j.kind = RELEASE then
              if !(r.pending & r.epoch = j.epoch & r.sense = j.sense) then
                error "release reaches a member that did not arrive";
              end;
              r.pending := false;
              undefine r.epoch;
              undefine r.sense;
            elsif r.pending & r.epoch = j.epoch then
              r.pending := false;
              undefine r.epoch;
              undefine r.sense;
            end;
          end;
        end;
      end;

      j.valid := false;
      undefine j.kind;
      undefine j.epoch;
      undefine j.sense;
      undefine j.local;
      undefine j.ports;
    end;
  end;
end;

-- link-fault sweep

ruleset h: hub_t; p: port_t do
  rule "sweep reaches the group"
    hub[h].sweep[p] != IDLE & can_emit(h) & fresh(h, NO_LINK, NO_LINK)
  ==>
  begin
    if hub[h].sweep[p] = HIT & !(OLD_DR02 & p >= 2 & !open(h)) then
      abort_group(h, 0, false);
    end;
    hub[h].sweep[p] := IDLE;
    normalize();
  end;
end;

-- links

ruleset k: link_t do
  rule "link goes down"
    link[k] = UP & losses < LOSSES
  ==>
  begin
    losses := losses + 1;
    link[k] := DOWN;
    flush(down[k]);
    flush(up[k]);
    hub[parent_hub(k)].sweep[parent_port(k)] :=
      uses(parent_hub(k), parent_port(k)) ? HIT : PASS;
    hub[child_hub(k)].sweep[child_port(k)] :=
      uses(child_hub(k), child_port(k)) ? HIT : PASS;
    if BACKUP_EN & k = 1 & hub[2].route = 2 then
      hub[2].route := 3;
      failed_over := true;
    end;
    if !OLD_DR02 then realign := true; end;
  end;

  rule "link goes down at the parent end only"
    OLD_DR01 & link[k] = UP & losses < LOSSES
  ==>
  begin
    losses := losses + 1;
    link[k] := HALF;
    flush(down[k]);
    flush(up[k]);
    hub[parent_hub(k)].sweep[parent_port(k)] :=
      uses(parent_hub(k), parent_port(k)) ? HIT : PASS;
    if !OLD_DR02 then realign := true; end;
  end;

  -- a port with its sweep still running is held down, and the old primary
  -- stays down once the route has moved to the backup
  rule "link retrains"
    link[k] = DOWN
    & (BACKUP_EN | k != 2)
    & hub[parent_hub(k)].sweep[parent_port(k)] = IDLE
    & hub[child_hub(k)].sweep[child_port(k)] = IDLE
    & !(k = 1 & failed_over)
  ==>
  begin
    link[k] := UP;
  end;

  rule "parent message delivered"
    down[k].count > 0 & !hub[child_hub(k)].job.valid
    & (down[k].slot[0].epoch != hub[child_hub(k)].epoch | fresh(child_hub(k), k, NO_LINK))
  ==>
  var msg: msg_t;
  begin
    msg := down[k].slot[0];
    pop(down[k]);
    take_down(child_hub(k), child_port(k), msg);
    normalize();
  end;

  rule "child message delivered"
    up[k].count > 0 & can_emit(parent_hub(k))
    & (up[k].slot[0].epoch != hub[parent_hub(k)].epoch | fresh(parent_hub(k), NO_LINK, k))
  ==>
  var msg: msg_t;
  begin
    msg := up[k].slot[0];
    pop(up[k]);
    take_up(parent_hub(k), parent_port(k), msg);
    normalize();
  end;
end;

-- software writes one epoch and sense at every hub once the tree is quiet,
-- and moves the leaf to the backup parent after a failover
rule "software realigns the tree"
  realign
  & quiet()
  & (forall h: hub_t do hub[h].state != ACTIVE end)
  & link[0] = UP
  & (failed_over ? link[2] = UP : link[1] = UP)
==>
var e: epoch_t;
begin
  e := hub[0].epoch;
  for h: hub_t do
    hub[h].epoch := e;
    hub[h].sense := false;
  end;
  if failed_over then
    hub[1].child_mask[0] := false;
    hub[0].child_mask[1] := true;
  end;
  realign := false;
end;

-- properties

invariant "no hub waits for a release that cannot come"
  quiet() ->
  forall h: hub_t do
    waiting(h) ->
      (link_at(h, hub[h].route) != NO_LINK
       & link[link_at(h, hub[h].route)] = UP
       & hub[parent_hub(link_at(h, hub[h].route))].state = ACTIVE
       & hub[parent_hub(link_at(h, hub[h].route))].epoch = hub[h].epoch
       & hub[parent_hub(link_at(h, hub[h].route))].sense = hub[h].sense
       & hub[parent_hub(link_at(h, hub[h].route))].arrived[parent_port(link_at(h, hub[h].route))])
  end;

invariant "no member waits for an outcome that cannot come"
  quiet() ->
  forall h: hub_t do forall m: member_t do
    hub[h].member[m].pending ->
      (hub[h].state = ACTIVE
       & hub[h].counted[m]
       & hub[h].member[m].epoch = hub[h].epoch
       & hub[h].member[m].sense = hub[h].sense)
  end end;

invariant "epochs and senses agree once the tree is quiet"
  (quiet() & !realign) ->
  forall h: hub_t do
    hub[h].epoch = hub[0].epoch & hub[h].sense = hub[0].sense
  end;

invariant "hubs at one epoch agree on the sense"
  quiet() ->
  forall a: hub_t do forall b: hub_t do
    hub[a].epoch = hub[b].epoch -> hub[a].sense = hub[b].sense
  end end;
