class ddb_model;

  typedef struct {
    gstate_e                state;
    cause_e                 cause;
    logic [NUM_MEMBERS-1:0] member_mask;
    logic [NUM_CHILDREN-1:0] child_mask;
    bit                     root;
    op_e                    op;
    logic [TENANT_W-1:0]    tenant;
    logic [TIMEOUT_SEL_W-1:0] timeout_sel;
    logic [EPOCH_W-1:0]     epoch;
    bit                     sense;
    int                     counter;
    logic [NUM_CHILDREN-1:0] child_arrived;
    logic [DATA_W-1:0]      acc;
    bit                     armed;
    bit                     complete;
    bit                     episode_known;
    bit                     quiesce_waiting;
    longint                 armed_cycle;
    int                     releases;
    int                     aborts;
  } group_t;

  typedef struct {
    bit                  pending;
    bit                  counted;
    int                  group;
    logic [EPOCH_W-1:0]  epoch;
    bit                  sense;
    outcome_e            outcome;
    logic [DATA_W-1:0]   result;
    logic [DATA_W-1:0]   parked;
    bit                  waiting;
    bit                  wake;
    logic [TENANT_W-1:0] tenant;
    longint              settle_cycle;
    int                  settles;
  } member_t;

  // what a result read returns from a given cycle on; known is 0 until the member's first count or release
  typedef struct {
    longint            start;
    bit                known;
    logic [DATA_W-1:0] value;
  } row_entry_t;

  localparam int ROW_LOG_DEPTH = 6;

  // quiesces that can be in progress at once at one hub
  localparam int QUIESCE_PLACES = 4;

  typedef enum int {
    ARR_BUSY,
    ARR_COUNTED,
    ARR_REFUSED
  } arr_kind_e;

  int num_hubs;
  group_t grp[MAX_HUBS][NUM_GROUPS];
  member_t mem[MAX_HUBS][NUM_MEMBERS];
  row_entry_t row_log[MAX_HUBS][NUM_MEMBERS][$];

  // tree wiring: parent hub and the parent's port for this hub, children by port
  int parent_hub[MAX_HUBS];
  int parent_port[MAX_HUBS];
  int child_hub[MAX_HUBS][NUM_CHILDREN];

  // a link that the test has broken carries nothing until the model takes it down
  bit cut[MAX_HUBS][NUM_CHILDREN];

  // the parent route of a hub is ACTIVE; a hub without a parent in the model has none
  bit parent_active[MAX_HUBS];

  // hub registers that the model predicts
  logic [FAULT_W-1:0] fault[MAX_HUBS];
  int stale_count[MAX_HUBS];
  int proto_count[MAX_HUBS];
  int timeout_count[MAX_HUBS];

  // events the model cannot time, accepted in a window
  bit abort_tolerated[MAX_HUBS][NUM_GROUPS];

  // REG_STATUS bit 4 has read 0 since the last accepted quiesce
  bit place_seen[MAX_HUBS];

  // quiesces that the hub drops at its next repeat, in progress until then
  int dropping[MAX_HUBS];

  // The sums of FADD, BADD and HADD are not computed here. The test sets each episode's sum from the
  // generated episodes, in bits [15:0] for BADD and HADD.
  logic [FP_W-1:0] fadd_expected[MAX_HUBS][NUM_GROUPS];

  // release and abort log for the exactly-once checks
  int episode_done[MAX_HUBS][NUM_GROUPS];

  function new(int num_hubs);
    this.num_hubs = num_hubs;
    for (int h = 0; h < MAX_HUBS; h++) begin
      parent_hub[h] = -1;
      parent_port[h] = -1;
      parent_active[h] = 0;
      for (int p = 0; p < NUM_CHILDREN; p++) begin
        child_hub[h][p] = -1;
        cut[h][p] = 0;
      end
    end
    for (int h = 0; h < MAX_HUBS; h++) reset_hub(h);
  endfunction

  function void connect(int parent, int port, int child);
    child_hub[parent][port] = child;
    parent_hub[child] = parent;
    parent_port[child] = port;
    parent_active[child] = 1;
  endfunction

  function void reset_hub(int h);
    for (int g = 0; g < NUM_GROUPS; g++) begin
      grp[h][g].state = GS_DISABLED;
      grp[h][g].cause = CAUSE_TIMEOUT;
      grp[h][g].member_mask = '0;
      grp[h][g].child_mask = '0;
      grp[h][g].root = 0;
      grp[h][g].op = OP_NONE;
      grp[h][g].tenant = '0;
      grp[h][g].timeout_sel = '0;
      grp[h][g].epoch = '0;
      grp[h][g].sense = 0;
      grp[h][g].counter = 0;
      grp[h][g].child_arrived = '0;
      grp[h][g].acc = '0;
      grp[h][g].armed = 0;
      grp[h][g].complete = 0;
      grp[h][g].episode_known = 1;
      grp[h][g].quiesce_waiting = 0;
      grp[h][g].armed_cycle = 0;
      grp[h][g].releases = 0;
      grp[h][g].aborts = 0;
      abort_tolerated[h][g] = 0;
      episode_done[h][g] = 0;
    end
    for (int m = 0; m < NUM_MEMBERS; m++) begin
      mem[h][m].pending = 0;
      mem[h][m].counted = 0;
      mem[h][m].group = 0;
      mem[h][m].epoch = '0;
      mem[h][m].sense = 0;
      mem[h][m].outcome = OUT_NONE;
      mem[h][m].result = '0;
      mem[h][m].parked = '0;
      mem[h][m].waiting = 0;
      mem[h][m].wake = 0;
      mem[h][m].tenant = '0;
      mem[h][m].settle_cycle = -1000000;
      mem[h][m].settles = 0;
      row_log[h][m].delete();
    end
    fault[h] = '0;
    place_seen[h] = 0;
    dropping[h] = 0;
    stale_count[h] = 0;
    proto_count[h] = 0;
    timeout_count[h] = 0;
  endfunction

  // operators

  static function logic [31:0] fp_key(logic [31:0] x);
    return x[31] ? ~x : (x | 32'h8000_0000);
  endfunction

  static function bit fp_is_nan(logic [31:0] x);
    return (x[30:23] == 8'hff) && (x[22:0] != 0);
  endfunction

  static function logic [31:0] fmax32(logic [31:0] a, logic [31:0] b);
    if (fp_is_nan(a) || fp_is_nan(b)) return FP_QNAN;
    return (fp_key(a) >= fp_key(b)) ? a : b;
  endfunction

  // bfloat16 and binary16 values sit in operand bits [15:0]
  static function bit half_is_nan(logic [15:0] x, fold_fmt_e fmt);
    if (fmt == FOLD_BF16) return (x[14:7] == 8'hff) && (x[6:0] != 0);
    return (x[14:10] == 5'h1f) && (x[9:0] != 0);
  endfunction

  static function logic [15:0] half_qnan(fold_fmt_e fmt);
    return (fmt == FOLD_BF16) ? 16'h7fc0 : 16'h7e00;
  endfunction

  static function logic [15:0] half_max(logic [15:0] a, logic [15:0] b, fold_fmt_e fmt);
    logic [15:0] key_a = a[15] ? ~a : (a | 16'h8000);
    logic [15:0] key_b = b[15] ? ~b : (b | 16'h8000);
    if (half_is_nan(a, fmt) || half_is_nan(b, fmt)) return half_qnan(fmt);
    return (key_a >= key_b) ? a : b;
  endfunction

  // the format of the operands and partials of a fold operator, which a child's ARRIVE must share
  static function fold_fmt_e fold_format(op_e op);
    case (op)
      OP_FADD: return FOLD_F32;
      OP_BADD: return FOLD_BF16;
      OP_HADD: return FOLD_F16;
      default: return FOLD_NONE;
    endcase
  endfunction

  static function bit floating(op_e op);
    return op inside {OP_FADD, OP_FMAX, OP_BADD, OP_BMAX, OP_HADD, OP_HMAX};
  endfunction

  static function bit supported(op_e op);
    if (op inside {OP_NONE, OP_ADD, OP_MIN_S, OP_MIN_U, OP_MAX_S, OP_MAX_U, OP_AND, OP_OR, OP_XOR}) return 1;
    return floating(op) && FP32_EN;
  endfunction

  static function logic [DATA_W-1:0] identity(op_e op);
    case (op)
      OP_MIN_S: return {1'b0, {(DATA_W - 1) {1'b1}}};
      OP_MIN_U, OP_AND: return '1;
      OP_MAX_S: return {1'b1, {(DATA_W - 1) {1'b0}}};
      OP_FADD: return 64'h8000_0000;
      OP_FMAX: return 64'hff80_0000;
      OP_BADD, OP_HADD: return 64'h8000;
      OP_BMAX: return 64'hff80;
      OP_HMAX: return 64'hfc00;
      default: return '0;
    endcase
  endfunction

  static function logic [DATA_W-1:0] combine(op_e op, logic [DATA_W-1:0] a, logic [DATA_W-1:0] b);
    case (op)
      OP_ADD: return a + b;
      OP_MIN_S: return ($signed(a) < $signed(b)) ? a : b;
      OP_MIN_U: return (a < b) ? a : b;
      OP_MAX_S: return ($signed(a) > $signed(b)) ? a : b;
      OP_MAX_U: return (a > b) ? a : b;
      OP_AND: return a & b;
      OP_OR: return a | b;
      OP_XOR: return a ^ b;
      OP_FMAX: return {32'h0, fmax32(a[31:0], b[31:0])};
      OP_BMAX: return {48'h0, half_max(a[15:0], b[15:0], FOLD_BF16)};
      OP_HMAX: return {48'h0, half_max(a[15:0], b[15:0], FOLD_F16)};
      default: return a;
    endcase
  endfunction

  // a whole number below 2**24 as FP32, so that tests can build exact FADD sums
  static function logic [31:0] fp32_whole(int unsigned whole);
    int top = 0;
    if (whole == 0) return 32'h0;
    for (int b = 0; b < 24; b++) if (whole[b]) top = b;
    return {1'b0, 8'(top + 127), 23'((whole << (23 - top)) & 32'h007F_FFFF)};
  endfunction

  static function int popcount(logic [NUM_MEMBERS-1:0] members, logic [NUM_CHILDREN-1:0] children);
    int n = 0;
    for (int i = 0; i < NUM_MEMBERS; i++) n += members[i];
    for (int i = 0; i < NUM_CHILDREN; i++) n += children[i];
    return n;
  endfunction

  function void reload(int h, int g);
    grp[h][g].counter = popcount(grp[h][g].member_mask, grp[h][g].child_mask);
    grp[h][g].child_arrived = '0;
    grp[h][g].acc = identity(grp[h][g].op);
    grp[h][g].armed = 0;
    grp[h][g].complete = 0;
    grp[h][g].episode_known = 1;
  endfunction

  // group commands, applied when the GCMD write responds

  function bit command(int h, int g, cmd_e cmd, gcfg_t cfg, longint now = 0);
    gstate_e state;
    bit settable;
    // a group past the build's size is refused at once, whatever the command
    if (g >= NUM_GROUPS) return 0;
    state = grp[h][g].state;
    settable = state inside {GS_DISABLED, GS_ABORTED, GS_QUIESCED};
    case (cmd)
      CMD_NOP, CMD_READ: return 1;
      CMD_WRITE: begin
        if (!settable || !supported(cfg.op)) return 0;
        grp[h][g].member_mask = cfg.member_mask;
        grp[h][g].child_mask = cfg.child_mask;
        grp[h][g].root = cfg.root;
        grp[h][g].op = cfg.op;
        grp[h][g].tenant = cfg.tenant;
        grp[h][g].timeout_sel = cfg.timeout_sel;
        return 1;
      end
      CMD_SET_EPOCH: begin
        if (!settable) return 0;
        grp[h][g].epoch = cfg.epoch;
        grp[h][g].sense = cfg.sense;
        return 1;
      end
      CMD_ENABLE, CMD_REARM, CMD_REENABLE: begin
        if (cmd == CMD_ENABLE && state != GS_DISABLED) return 0;
        if (cmd == CMD_REARM && state != GS_ABORTED) return 0;
        if (cmd == CMD_REENABLE && state != GS_QUIESCED) return 0;
        grp[h][g].state = GS_ACTIVE;
        reload(h, g);
        return 1;
      end
      CMD_DISABLE: begin
        if (state inside {GS_ACTIVE, GS_QUIESCING}) return 0;
        grp[h][g].state = GS_DISABLED;
        return 1;
      end
      // an open episode is aborted and an aborted group is taken as it is. A non-root group whose
      // subtree is complete keeps its episode, and the release or abort that ends it takes the quiesce
      // on from there. The hub repeats the quiesce at least 32 cycles later, which the model does at once.
      // The group stays QUIESCING until drained() sees the drain end.
      CMD_QUIESCE: begin
        if (quiescing(h, g)) return 1;
        if (!(state inside {GS_ACTIVE, GS_ABORTED})) return 0;
        if (quiesces(h) >= QUIESCE_PLACES && !place_seen[h]) return 0;
        place_seen[h] = 0;
        if (state == GS_ABORTED) begin
          grp[h][g].state = GS_QUIESCING;
          return 1;
        end
        if (grp[h][g].complete && !grp[h][g].root) begin
          grp[h][g].quiesce_waiting = 1;
          return 1;
        end
        abort_group(h, g, CAUSE_RECONFIG, -1, now);
        grp[h][g].state = GS_QUIESCING;
        return 1;
      end
      default: return 0;
    endcase
  endfunction

  // local arrival, applied when its W beat is accepted

  function arr_kind_e arrive(int h, int m, int g, logic [TENANT_W-1:0] tenant, logic [DATA_W-1:0] operand,
                             bit waiting, longint now, output outcome_e reason);
    reason = OUT_NONE;
    if (!accept(h, m, g, tenant, operand, waiting)) return ARR_BUSY;
    return decide(h, m, now, reason);
  endfunction

  // the arrival port takes the arrival; 0 when the member is busy
  function bit accept(int h, int m, int g, logic [TENANT_W-1:0] tenant, logic [DATA_W-1:0] operand, bit waiting);
    if (mem[h][m].pending) return 0;
    mem[h][m].pending = 1;
    mem[h][m].counted = 0;
    mem[h][m].parked = operand;
    mem[h][m].result = operand;
    mem[h][m].outcome = OUT_NONE;
    mem[h][m].waiting = waiting;
    mem[h][m].wake = 0;
    mem[h][m].tenant = tenant;
    mem[h][m].group = g;
    return 1;
  endfunction

  // REG_STATUS bit 3 read 0: every quiesce accepted so far has drained
  function void drained(int h);
    for (int g = 0; g < NUM_GROUPS; g++) if (grp[h][g].state == GS_QUIESCING) grp[h][g].state = GS_QUIESCED;
  endfunction

  // quiesces in progress

  function bit quiescing(int h, int g);
    return grp[h][g].state == GS_QUIESCING || (grp[h][g].state == GS_ACTIVE && grp[h][g].quiesce_waiting);
  endfunction

  // The model cannot time the end of a drain, so a QUIESCING group may already have ended at the hub and
  // this is an upper bound. A quiesce that waits for its release cannot have ended.
  function int quiesces(int h, bit waiting_only = 0);
    int n = waiting_only ? 0 : dropping[h];
    for (int g = 0; g < NUM_GROUPS; g++)
      if (waiting_only ? (grp[h][g].state == GS_ACTIVE && grp[h][g].quiesce_waiting) : quiescing(h, g)) n++;
    return n;
  endfunction

  // A group that software disabled between an abort and the repeat of its quiesce. The quiesce stays in
  // progress until the repeat finds the group DISABLED.
  function void drop_quiesce(int h, int g);
    grp[h][g].state = GS_DISABLED;
    dropping[h]++;
  endfunction

  // REG_STATUS bits 3 and 4 as read; returns 0 when the hub cannot show them
  function bit status_read(int h, bit in_progress, bit places_full);
    bit ok = 1;
    int most = quiesces(h);
    int least = quiesces(h, 1);
    if (places_full && !in_progress) ok = 0;
    if (places_full && most < QUIESCE_PLACES) ok = 0;
    if (!places_full && least >= QUIESCE_PLACES) ok = 0;
    if (in_progress && most == 0) ok = 0;
    if (!in_progress && least > 0) ok = 0;
    // a read that the hub cannot give leaves the model as it was
    if (!ok) return 0;
    if (!in_progress) begin
      drained(h);
      dropping[h] = 0;
    end
    if (!places_full) place_seen[h] = 1;
    return 1;
  endfunction

  // the engine decides the pending arrival of member m
  function arr_kind_e decide(int h, int m, longint now, output outcome_e reason);
    int g = mem[h][m].group;
    reason = OUT_NONE;
    if (mem[h][m].tenant != grp[h][g].tenant) reason = OUT_REF_TENANT;
    else if (!grp[h][g].member_mask[m]) reason = OUT_REF_MEMBER;
    else if (grp[h][g].state == GS_DISABLED) reason = OUT_REF_DISABLED;
    else if (grp[h][g].state == GS_ABORTED) reason = OUT_REF_ABORTED;
    else if (grp[h][g].state inside {GS_QUIESCING, GS_QUIESCED}) reason = OUT_REF_QUIESCED;
    if (reason != OUT_NONE) begin
      refuse(h, m, reason, now);
      return ARR_REFUSED;
    end

    mem[h][m].counted = 1;
    mem[h][m].epoch = grp[h][g].epoch;
    mem[h][m].sense = grp[h][g].sense;
    set_row(h, m, 1'b1, '0, now);
    count_source(h, g, mem[h][m].parked, now);
    return ARR_COUNTED;
  endfunction

  function void refuse(int h, int m, outcome_e reason, longint now);
    mem[h][m].pending = 0;
    mem[h][m].outcome = reason;
    mem[h][m].settle_cycle = now;
    mem[h][m].settles++;
  endfunction

  // a fold operator's acc parks operand [31:0] of the ARRIVEs of child ports 0 and 1, whatever its format
  function void count_source(int h, int g, logic [DATA_W-1:0] operand, longint now, int port = -1);
    logic [DATA_W-1:0] value;
    fold_fmt_e fmt = fold_format(grp[h][g].op);
    if (!grp[h][g].armed && grp[h][g].timeout_sel != 0 && !grp[h][g].complete) begin
      grp[h][g].armed = 1;
      grp[h][g].armed_cycle = now;
    end
    if (fmt == FOLD_NONE) grp[h][g].acc = combine(grp[h][g].op, grp[h][g].acc, operand);
    else if (port == 0) grp[h][g].acc[31:0] = operand[31:0];
    else if (port == 1) grp[h][g].acc[63:32] = operand[31:0];
    grp[h][g].counter--;
    if (grp[h][g].counter > 0) return;

    grp[h][g].armed = 0;
    grp[h][g].complete = 1;
    case (fmt)
      FOLD_NONE: value = grp[h][g].acc;
      FOLD_F32: value = {32'h0, fadd_expected[h][g]};
      default: value = {48'h0, fadd_expected[h][g][15:0]};
    endcase
    // An ARRIVE offered to a parent route that is not ACTIVE would be discarded, so the group is aborted
    // instead. Over a cut link the hub may still send it, and the loss aborts the group later either way.
    if (grp[h][g].root) release_group(h, g, value, now);
    else if (!parent_active[h]) abort_group(h, g, CAUSE_LINK, -1, now);
    else if (parent_hub[h] >= 0 && !cut[parent_hub[h]][parent_port[h]])
      child_arrive(parent_hub[h], parent_port[h], g, grp[h][g].epoch, grp[h][g].sense, value, fmt, now);
  endfunction

  // ARRIVE flit from child port p at hub h; fmt is the fold format of the sender's operator
  function void child_arrive(int h, int p, int g, logic [EPOCH_W-1:0] epoch, bit sense,
                             logic [DATA_W-1:0] operand, fold_fmt_e fmt, longint now);
    if (epoch != grp[h][g].epoch) begin
      stale_count[h]++;
      return;
    end
    if (!grp[h][g].child_mask[p]) begin
      if (child_hub[h][p] >= 0) remote_abort(child_hub[h][p], g, epoch, PORT_PARENT, now);
      return;
    end
    if (grp[h][g].state != GS_ACTIVE) begin
      abort_group(h, g, CAUSE_REMOTE, -1, now);
      return;
    end
    // an operator mismatch aborts as an ARRIVE to a group that is not ACTIVE does, sender included
    if (fmt != fold_format(grp[h][g].op)) begin
      protocol_error(h);
      abort_group(h, g, CAUSE_REMOTE, -1, now);
      return;
    end
    if (grp[h][g].child_arrived[p] || sense != grp[h][g].sense) begin
      protocol_error(h);
      return;
    end
    grp[h][g].child_arrived[p] = 1;
    count_source(h, g, operand, now, p);
  endfunction

  function void protocol_error(int h);
    proto_count[h]++;
    fault[h][FAULT_PROTOCOL] = 1;
  endfunction

  // release of the open episode at h and below it
  function void release_group(int h, int g, logic [DATA_W-1:0] result, longint now);
    logic [EPOCH_W-1:0] epoch = grp[h][g].epoch;
    bit sense = grp[h][g].sense;
    for (int m = 0; m < NUM_MEMBERS; m++) begin
      if (mem[h][m].counted && mem[h][m].group == g && mem[h][m].epoch == epoch && mem[h][m].sense == sense) begin
        mem[h][m].result = result;
        set_row(h, m, 1'b1, result, now);
        mem[h][m].outcome = OUT_RELEASED;
        mem[h][m].pending = 0;
        mem[h][m].counted = 0;
        mem[h][m].wake = mem[h][m].waiting;
        mem[h][m].settle_cycle = now;
        mem[h][m].settles++;
      end
    end
    grp[h][g].sense = !sense;
    grp[h][g].releases++;
    episode_done[h][g]++;
    reload(h, g);
    for (int p = 0; p < NUM_CHILDREN; p++)
      if (grp[h][g].child_mask[p] && child_hub[h][p] >= 0 && !cut[h][p])
        child_release(child_hub[h][p], g, epoch, sense, result, now);
    if (grp[h][g].quiesce_waiting) abort_group(h, g, CAUSE_RECONFIG, -1, now);
  endfunction

  // RELEASE flit from the parent
  function void child_release(int h, int g, logic [EPOCH_W-1:0] epoch, bit sense, logic [DATA_W-1:0] result,
                              longint now);
    if (epoch != grp[h][g].epoch) begin
      stale_count[h]++;
      return;
    end
    if (grp[h][g].root || grp[h][g].state != GS_ACTIVE || !grp[h][g].complete || sense != grp[h][g].sense) begin
      protocol_error(h);
      return;
    end
    release_group(h, g, result, now);
  endfunction

  // abort at h, sent on to every neighbour except the port it came from
  function void abort_group(int h, int g, cause_e cause, int from_port, longint now);
    logic [EPOCH_W-1:0] epoch = grp[h][g].epoch;
    bit quiesce = grp[h][g].quiesce_waiting && grp[h][g].state == GS_ACTIVE;
    grp[h][g].quiesce_waiting = 0;
    if (grp[h][g].state inside {GS_ACTIVE, GS_ABORTED}) grp[h][g].state = GS_ABORTED;
    grp[h][g].cause = cause;
    grp[h][g].epoch = epoch + 1'b1;
    grp[h][g].sense = 0;
    grp[h][g].armed = 0;
    grp[h][g].episode_known = 0;
    grp[h][g].aborts++;
    for (int m = 0; m < NUM_MEMBERS; m++) begin
      if (mem[h][m].counted && mem[h][m].group == g && mem[h][m].epoch == epoch) begin
        mem[h][m].outcome = abort_outcome(cause);
        mem[h][m].pending = 0;
        mem[h][m].counted = 0;
        mem[h][m].wake = mem[h][m].waiting;
        mem[h][m].settle_cycle = now;
        mem[h][m].settles++;
      end
    end
    if (cause == CAUSE_TIMEOUT) begin
      fault[h][FAULT_TIMEOUT] = 1;
      timeout_count[h]++;
    end

    for (int p = 0; p < NUM_CHILDREN; p++)
      if (p != from_port && grp[h][g].child_mask[p] && child_hub[h][p] >= 0 && !cut[h][p])
        remote_abort(child_hub[h][p], g, epoch, PORT_PARENT, now);
    if (!grp[h][g].root && parent_hub[h] >= 0 && parent_active[h] && from_port != PORT_PARENT &&
        !cut[parent_hub[h]][parent_port[h]])
      remote_abort(parent_hub[h], g, epoch, parent_port[h], now);

    // a quiesce that waited for the end of the episode takes the group out of service now
    if (quiesce) grp[h][g].state = GS_QUIESCING;
  endfunction

  // ABORT flit received on port; one from the parent for a root group or from a child outside child_mask is
  // dropped as a protocol error
  function void remote_abort(int h, int g, logic [EPOCH_W-1:0] epoch, int port, longint now);
    if (epoch != grp[h][g].epoch) begin
      stale_count[h]++;
      return;
    end
    if ((port == PORT_PARENT) ? grp[h][g].root : !grp[h][g].child_mask[port]) begin
      protocol_error(h);
      return;
    end
    abort_group(h, g, CAUSE_REMOTE, port, now);
  endfunction

  // a link that went down at both ends aborts every group that uses it
  function void link_down(int parent, int port, longint now);
    int child = child_hub[parent][port];
    fault[parent][FAULT_LINK_LSB+port] = 1;
    if (child >= 0) fault[child][FAULT_LINK_LSB+PORT_PARENT] = 1;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      if (grp[parent][g].state == GS_ACTIVE && grp[parent][g].child_mask[port])
        abort_group(parent, g, CAUSE_LINK, port, now);
      if (child >= 0 && grp[child][g].state == GS_ACTIVE && !grp[child][g].root)
        abort_group(child, g, CAUSE_LINK, PORT_PARENT, now);
    end
  endfunction

  // software view

  function member_status_t status(int h, int m);
    member_status_t s = '0;
    s.tenant = mem[h][m].tenant;
    s.wake = mem[h][m].wake;
    s.waiting = mem[h][m].waiting;
    s.counted = mem[h][m].counted;
    s.pending = mem[h][m].pending;
    s.outcome = mem[h][m].outcome;
    s.sense = mem[h][m].sense;
    s.epoch = mem[h][m].epoch;
    s.group = FLIT_GROUP_W'(mem[h][m].group);
    return s;
  endfunction

  function logic [31:0] grd_cfg(int h, int g);
    logic [31:0] v = '0;
    v[3:0] = grp[h][g].child_mask;
    v[4] = grp[h][g].root;
    v[11:8] = grp[h][g].op;
    v[15:12] = grp[h][g].tenant;
    v[17:16] = grp[h][g].timeout_sel;
    v[22:20] = grp[h][g].epoch;
    v[23] = grp[h][g].sense;
    return v;
  endfunction

  // the deadline is never predicted, and the episode fields are unknown after an abort until a reload
  function logic [31:0] grd_state_mask(int h, int g);
    return grp[h][g].episode_known ? 32'h0003_ffff : 32'h0002_003f;
  endfunction

  function logic [31:0] grd_state(int h, int g);
    logic [31:0] v = '0;
    v[2:0] = grp[h][g].state;
    v[5:4] = grp[h][g].cause;
    v[12:6] = 7'(grp[h][g].counter);
    v[16:13] = grp[h][g].child_arrived;
    v[17] = grp[h][g].armed;
    return v;
  endfunction

  // result rows: a release stores its result for its members, a counted arrival drops the member's row

  function void set_row(int h, int m, bit known, logic [DATA_W-1:0] value, longint now);
    row_entry_t entry;
    entry.start = now;
    entry.known = known;
    entry.value = value;
    row_log[h][m].push_back(entry);
    if (row_log[h][m].size() > ROW_LOG_DEPTH) void'(row_log[h][m].pop_front());
  endfunction

  function bit row_known(int h, int m);
    return row_log[h][m].size() > 0 && row_log[h][m][$].known;
  endfunction

  function logic [DATA_W-1:0] row_value(int h, int m);
    return (row_log[h][m].size() > 0) ? row_log[h][m][$].value : '0;
  endfunction

  // a read sampled by a hub that lags the model by up to (last - first) cycles may return any value the
  // model held in that window
  function bit row_read_ok(int h, int m, logic [DATA_W-1:0] seen, longint first, longint last);
    // a member that has never been counted since reset holds no row and reads 0
    if (row_log[h][m].size() == 0) return seen == '0;
    for (int i = 0; i < row_log[h][m].size(); i++) begin
      longint ends = (i + 1 < row_log[h][m].size()) ? row_log[h][m][i+1].start - 1 : last;
      if (row_log[h][m][i].start > last || ends < first) continue;
      if (!row_log[h][m][i].known || row_log[h][m][i].value == seen) return 1;
    end
    // entries older than the log are not known
    return row_log[h][m].size() == ROW_LOG_DEPTH && row_log[h][m][0].start > first;
  endfunction

  // the group state that a member register can show once settled
  function bit settled(int h, int m);
    return !mem[h][m].pending;
  endfunction

endclass
