package engine_tb_pkg;
  import ddb_pkg::*;

  // what one event is expected to produce
  typedef struct {
    bit            has_dec;
    arr_decision_t dec;
    bit            has_mark;
    bit            has_up;
    msg_t          up;
    bit            has_dj;
    down_job_t     dj;
    bit            has_cmd;
    cmd_resp_t     cmd;
    bit            stale;
    bit            proto;
    bit            timeout;
    bit            has_fold;
    fold_job_t     fold;
  } expect_t;

  // an event as the bench builds it, with every field of its kind in full
  typedef struct packed {
    ev_kind_e           kind;
    logic [GROUP_W-1:0] group;
    logic [PORT_W-1:0]  port;
    logic               early;
    msg_t               msg;
    arrival_t           arrival;
    cmd_e               cmd;
    gcfg_t              cfg;
  } tb_event_t;

  // a group or a flit whose operator the fold sequencer sums
  function automatic bit is_fold(op_e op);
    return op_fold_fmt(op) != FOLD_NONE;
  endfunction

  // the compact event the scheduler is expected to grant, with the arrival's fold bit given
  function automatic event_t to_event(tb_event_t t, logic fold);
    event_t ev = '0;
    ev.kind = t.kind;
    ev.group = t.group;
    ev.port = t.port;
    ev.early = t.early;
    case (t.kind)
      EV_ARRIVE: begin
        ev_arrival_t a = '0;
        a.member = t.arrival.member;
        a.tenant = t.arrival.tenant;
        a.waiting = t.arrival.waiting;
        a.marked = t.arrival.marked;
        a.tag = t.arrival.tag;
        a.fold = fold;
        ev.ctrl = EV_CTRL_W'(a);
        ev.payload = t.arrival.operand;
      end
      EV_MSG: begin
        ev_msg_t m = '0;
        m.ftype = t.msg.ftype;
        m.sense = t.msg.sense;
        m.epoch = t.msg.epoch;
        m.fmt = op_fold_fmt(t.msg.op);
        m.out_of_range = int'(t.msg.group) >= NUM_GROUPS;
        ev.ctrl = EV_CTRL_W'(m);
        ev.payload = t.msg.operand;
      end
      EV_CMD: begin
        ev_cmd_t c = '0;
        c.cmd = t.cmd;
        c.epoch = t.cfg.epoch;
        c.sense = t.cfg.sense;
        c.timeout_sel = t.cfg.timeout_sel;
        c.tenant = t.cfg.tenant;
        c.op = t.cfg.op;
        c.root = t.cfg.root;
        c.child_mask = t.cfg.child_mask;
        ev.ctrl = EV_CTRL_W'(c);
        ev.payload = DATA_W'(t.cfg.member_mask);
      end
      default: ;
    endcase
    return ev;
  endfunction

  function automatic bit fp_is_nan(logic [FP_W-1:0] value);
    return (value[30:23] == 8'hFF) && (value[22:0] != 0);
  endfunction

  // sign decides first, with -0 below +0; then magnitude, reversed for negative values
  function automatic logic [FP_W-1:0] fp_max(logic [FP_W-1:0] a, logic [FP_W-1:0] b);
    if (fp_is_nan(a) || fp_is_nan(b)) return FP_QNAN;
    if (a[31] != b[31]) return a[31] ? b : a;
    if (!a[31]) return (a[30:0] >= b[30:0]) ? a : b;
    return (a[30:0] <= b[30:0]) ? a : b;
  endfunction

  function automatic logic [DATA_W-1:0] combine(op_e op, logic [DATA_W-1:0] acc,
                                                logic [DATA_W-1:0] operand);
    case (op)
      OP_ADD: return acc + operand;
      OP_MIN_S: return ($signed(acc) < $signed(operand)) ? acc : operand;
      OP_MIN_U: return (acc < operand) ? acc : operand;
      OP_MAX_S: return ($signed(acc) > $signed(operand)) ? acc : operand;
      OP_MAX_U: return (acc > operand) ? acc : operand;
      OP_AND: return acc & operand;
      OP_OR: return acc | operand;
      OP_XOR: return acc ^ operand;
      OP_FMAX: return {32'h0, fp_max(acc[FP_W-1:0], operand[FP_W-1:0])};
      default: return '0;
    endcase
  endfunction

  function automatic int ones(logic [127:0] value);
    int n = 0;
    for (int i = 0; i < 128; i++) n += value[i];
    return n;
  endfunction

  // reference behaviour of the group table, one event at a time in engine order
  class engine_model;
    entry_t table_q[int];
    logic [NUM_MEMBERS-1:0] counted[int];

    function entry_t get(int group);
      if (!table_q.exists(group)) begin
        table_q[group] = '0;
        counted[group] = '0;
      end
      return table_q[group];
    endfunction

    function int sources(entry_t e);
      return ones(128'(e.member_mask)) + ones(128'(e.child_mask));
    endfunction

    function int parent_port(bit route);
      return (BACKUP_EN && route) ? PORT_BACKUP : PORT_PARENT;
    endfunction

    function bit uses_fault(entry_t e, bit route, logic [NUM_PORTS-1:0] fault);
      if ((e.child_mask & fault[NUM_CHILDREN-1:0]) != 0) return 1;
      if (!e.root && fault[parent_port(route)]) return 1;
      return 0;
    endfunction

    // start a new episode with the same epoch
    function void reload(ref entry_t e, input int group);
      e.counter = COUNT_W'(sources(e));
      e.child_arrived = '0;
      e.acc = op_identity(e.op);
      e.armed = 0;
      counted[group] = '0;
    endfunction

    function void do_abort(ref entry_t e, input int group, input cause_e cause, input int from_port,
                           input bit up_allowed, inout expect_t x);
      entry_t old = e;
      if (e.state inside {GS_ACTIVE, GS_ABORTED}) e.state = GS_ABORTED;
      e.cause = cause;
      e.epoch = old.epoch + 1;
      e.sense = 0;
      reload(e, group);
      x.has_mark = 1;
      x.has_dj = 1;
      x.dj = '0;
      x.dj.kind = DJ_ABORT;
      x.dj.group = GROUP_W'(group);
      x.dj.epoch = old.epoch;
      x.dj.sense = old.sense;
      x.dj.outcome = abort_outcome(cause);
      x.dj.local_members = 1;
      x.dj.child_ports = old.child_mask;
      if (from_port >= 0 && from_port < NUM_CHILDREN) x.dj.child_ports[from_port] = 0;
      x.dj.op = old.op;
      x.dj.result = '0;
      if (!old.root && up_allowed) begin
        x.has_up = 1;
        x.up = '0;
        x.up.ftype = FLIT_ABORT;
        x.up.group = FLIT_GROUP_W'(group);
        x.up.sense = old.sense;
        x.up.epoch = old.epoch;
        x.up.op = old.op;
        x.up.operand = '0;
      end
    endfunction

    function void do_release(ref entry_t e, input int group, input logic [DATA_W-1:0] result,
                             inout expect_t x);
      x.has_dj = 1;
      x.dj = '0;
      x.dj.kind = DJ_RELEASE;
      x.dj.group = GROUP_W'(group);
      x.dj.epoch = e.epoch;
      x.dj.sense = e.sense;
      x.dj.outcome = OUT_RELEASED;
      x.dj.local_members = 1;
      x.dj.child_ports = e.child_mask;
      x.dj.op = e.op;
      x.dj.result = result;
      e.sense = !e.sense;
      reload(e, group);
    endfunction

    // fold operators: child partials are parked and every counted member and the completion go to
    // the fold
    function void do_fold(ref entry_t e, input int group, input tb_event_t ev, input int child,
                          input logic [TICK_W-1:0] tick,
                          input logic [NUM_TIMEOUTS-1:0][TICK_W-1:0] timeouts, input bit up_ok,
                          inout expect_t x);
      logic [DATA_W-1:0] operand;
      operand = (ev.kind == EV_MSG) ? ev.msg.operand : ev.arrival.operand;
      if (child >= 0 && child < 2) e.acc[FP_W*child+:FP_W] = operand[FP_W-1:0];
      if (child >= 2) e.park[FP_W*(child-2)+:FP_W] = operand[FP_W-1:0];
      e.counter = e.counter - 1;
      x.fold = '0;
      x.fold.group = GROUP_W'(group);
      x.fold.epoch = e.epoch;
      x.fold.sense = e.sense;
      x.fold.member_mask = e.member_mask;
      x.fold.fmt = op_fold_fmt(e.op);
      x.fold.count = child < 0;
      x.fold.member = MEMBER_W'(ev.arrival.member);
      x.fold.operand = operand[FP_W-1:0];
      x.fold.root = e.root;
      x.fold.send = e.root || up_ok;
      x.fold.child_mask = e.child_mask;
      x.fold.acc = e.acc;
      x.fold.park = e.park;
      x.has_fold = child < 0;
      if (e.counter != 0) begin
        if (!e.armed && e.timeout_sel != 0) begin
          e.armed = 1;
          e.deadline = tick + timeouts[e.timeout_sel-1];
        end
        return;
      end
      // a non-root completion whose ARRIVE cannot leave aborts before the fold sees it
      if (!e.root && !up_ok) begin
        x.has_fold = 0;
        do_abort(e, group, CAUSE_LINK, -1, 0, x);
        return;
      end
      x.has_fold = 1;
      x.fold.complete = 1;
      e.armed = 0;
      if (e.root) begin
        e.sense = !e.sense;
        reload(e, group);
      end
    endfunction

    // one source counted: local member or child
    function void do_count(ref entry_t e, input int group, input logic [DATA_W-1:0] operand,
                           input logic [TICK_W-1:0] tick,
                           input logic [NUM_TIMEOUTS-1:0][TICK_W-1:0] timeouts, input bit up_ok,
                           inout expect_t x);
      e.acc = combine(e.op, e.acc, operand);
      e.counter = e.counter - 1;
      if (e.counter != 0) begin
        if (!e.armed && e.timeout_sel != 0) begin
          e.armed = 1;
          e.deadline = tick + timeouts[e.timeout_sel-1];
        end
      end else if (e.root) begin
        do_release(e, group, e.acc, x);
      end else if (!up_ok) begin
        do_abort(e, group, CAUSE_LINK, -1, 0, x);
      end else begin
        e.armed = 0;
        x.has_up = 1;
        x.up = '0;
        x.up.ftype = FLIT_ARRIVE;
        x.up.group = FLIT_GROUP_W'(group);
        x.up.sense = e.sense;
        x.up.epoch = e.epoch;
        x.up.op = e.op;
        x.up.operand = e.acc;
      end
    endfunction

    function expect_t step(tb_event_t ev, logic [TICK_W-1:0] tick,
                           logic [NUM_TIMEOUTS-1:0][TICK_W-1:0] timeouts, bit route,
                           logic [NUM_PORTS-1:0] fault, bit up_ok);
      expect_t x;
      int group = int'(ev.group);
      entry_t e = get(group);
      bit faulted = uses_fault(e, route, fault);
      x = '{default: 0};

      case (ev.kind)
        EV_ARRIVE: begin
          x.has_dec = 1;
          x.dec = '0;
          x.dec.tag = ev.arrival.tag;
          x.dec.member = ev.arrival.member;
          x.dec.group = ev.group;
          x.dec.epoch = e.epoch;
          x.dec.sense = e.sense;
          // a group on a faulted port is aborted first, whatever the arrival
          if (e.state == GS_ACTIVE && faulted) do_abort(e, group, CAUSE_LINK, -1, up_ok, x);
          if (ev.arrival.marked) x.dec.outcome = OUT_REF_MARKED;
          else if (ev.arrival.tenant != e.tenant) x.dec.outcome = OUT_REF_TENANT;
          else if (ev.arrival.member >= NUM_MEMBERS || !e.member_mask[ev.arrival.member])
            x.dec.outcome = OUT_REF_MEMBER;
          else if (e.state == GS_DISABLED) x.dec.outcome = OUT_REF_DISABLED;
          else if (e.state == GS_ABORTED) x.dec.outcome = OUT_REF_ABORTED;
          else if (e.state != GS_ACTIVE) x.dec.outcome = OUT_REF_QUIESCED;
          else begin
            if (counted[group][ev.arrival.member])
              $fatal(1, "model: member %0d counted twice", ev.arrival.member);
            x.dec.counted = 1;
            x.dec.outcome = OUT_NONE;
            counted[group][ev.arrival.member] = 1;
            if (FP32_EN && is_fold(e.op)) do_fold(e, group, ev, -1, tick, timeouts, up_ok, x);
            else do_count(e, group, ev.arrival.operand, tick, timeouts, up_ok, x);
          end
        end

        EV_MSG: begin
          int   port = int'(ev.port);
          bit   from_parent = port >= NUM_CHILDREN;
          bit   child_member = !from_parent && e.child_mask[port];
          bit   parent_member = from_parent && !e.root && port == parent_port(route);
          msg_t m = ev.msg;
          if (int'(m.group) >= NUM_GROUPS) x.proto = 1;
          else if (m.ftype == FLIT_ARRIVE && from_parent) x.proto = 1;
          else if (m.ftype == FLIT_RELEASE && !from_parent) x.proto = 1;
          else if (!(m.ftype inside {FLIT_ARRIVE, FLIT_RELEASE, FLIT_ABORT})) x.proto = 1;
          else if (m.epoch != e.epoch) x.stale = 1;
          else if (m.ftype == FLIT_ARRIVE) begin
            if (!child_member) begin
              x.has_dj = 1;
              x.dj = '0;
              x.dj.kind = DJ_ABORT;
              x.dj.group = ev.group;
              x.dj.epoch = e.epoch;
              x.dj.sense = e.sense;
              x.dj.outcome = OUT_ABORT_REMOTE;
              x.dj.local_members = 0;
              x.dj.child_ports = '0;
              x.dj.child_ports[port] = 1;
              x.dj.op = e.op;
            end else if (e.state != GS_ACTIVE) do_abort(e, group, CAUSE_REMOTE, -1, up_ok, x);
            else if (op_fold_fmt(m.op) != op_fold_fmt(e.op)) begin
              // only the fold format of a received operator is kept
              x.proto = 1;
              do_abort(e, group, CAUSE_REMOTE, -1, up_ok, x);
            end else if (faulted) do_abort(e, group, CAUSE_LINK, -1, up_ok, x);
            else if (m.sense != e.sense || e.child_arrived[port]) x.proto = 1;
            else begin
              e.child_arrived[port] = 1;
              if (FP32_EN && is_fold(e.op)) do_fold(e, group, ev, port, tick, timeouts, up_ok, x);
              else do_count(e, group, m.operand, tick, timeouts, up_ok, x);
            end
          end else if (m.ftype == FLIT_RELEASE) begin
            if (parent_member && e.state == GS_ACTIVE && e.counter == 0 && m.sense == e.sense)
              do_release(e, group, m.operand, x);
            else x.proto = 1;
          end else begin
            if (parent_member || child_member)
              do_abort(e, group, CAUSE_REMOTE, from_parent ? -1 : port, up_ok && !from_parent, x);
            else x.proto = 1;
          end
        end

        EV_CHECK: begin
          logic [TICK_W-1:0] since = tick - e.deadline;
          if (e.state == GS_ACTIVE && faulted) do_abort(e, group, CAUSE_LINK, -1, up_ok, x);
          else if (e.state == GS_ACTIVE && e.armed && since < 2048) begin
            x.timeout = 1;
            do_abort(e, group, CAUSE_TIMEOUT, -1, up_ok, x);
          end
        end

        EV_SWEEP: begin
          if (e.state == GS_ACTIVE && faulted) do_abort(e, group, CAUSE_LINK, -1, up_ok, x);
        end

        EV_CMD: begin
          bit config_ok = e.state inside {GS_DISABLED, GS_ABORTED, GS_QUIESCED};
          bit ok = 0;
          case (ev.cmd)
            CMD_NOP, CMD_READ: ok = 1;
            CMD_WRITE:
            if (config_ok && op_supported(ev.cfg.op)) begin
              ok = 1;
              e.member_mask = ev.cfg.member_mask;
              e.child_mask = ev.cfg.child_mask;
              e.root = ev.cfg.root;
              e.op = ev.cfg.op;
              e.tenant = ev.cfg.tenant;
              e.timeout_sel = ev.cfg.timeout_sel;
            end
            CMD_SET_EPOCH:
            if (config_ok) begin
              ok = 1;
              e.epoch = ev.cfg.epoch;
              e.sense = ev.cfg.sense;
            end
            CMD_ENABLE, CMD_REARM, CMD_REENABLE: begin
              gstate_e from = ev.cmd == CMD_ENABLE ? GS_DISABLED :
                  ev.cmd == CMD_REARM ? GS_ABORTED : GS_QUIESCED;
              if (e.state == from) begin
                ok = 1;
                e.state = GS_ACTIVE;
                reload(e, group);
              end
            end
            CMD_DISABLE:
            if (!(e.state inside {GS_ACTIVE, GS_QUIESCING})) begin
              ok = 1;
              e.state = GS_DISABLED;
            end
            // an open or empty episode is aborted, a complete subtree refuses until its release
            CMD_QUIESCE:
            if (e.state == GS_ACTIVE && (e.counter != 0 || sources(e) == 0)) begin
              ok = 1;
              do_abort(e, group, CAUSE_RECONFIG, -1, up_ok, x);
              e.state = GS_QUIESCING;
            end else if (e.state == GS_ABORTED) begin
              // an aborted group drains as it is
              ok = 1;
              e.state = GS_QUIESCING;
            end else if (e.state == GS_QUIESCING) begin
              // the end of the drain, which only the reconfiguration unit sends
              ok = 1;
              e.state = GS_QUIESCED;
            end
            default: ok = 0;
          endcase
          x.has_cmd = 1;
          x.cmd.ok = ok;
          x.cmd.entry = e;
        end
        default: ;
      endcase

      // sources still to come match the masks minus those counted
      if (e.state == GS_ACTIVE && int'(e.counter) != sources(
              e
          ) - ones(
              128'(counted[group])
          ) - ones(
              128'(e.child_arrived)
          ))
        $fatal(1, "model: counter invariant broken on group %0d", group);
      table_q[group] = e;
      return x;
    endfunction
  endclass

endpackage
