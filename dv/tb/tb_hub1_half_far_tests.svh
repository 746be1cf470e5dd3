// loop bound in a variable, so that Verilator does not unroll the member loops
int member_count = NUM_MEMBERS;

class half_far_case;
  string                   name;
  fold_fmt_e               fmt;
  logic [63:0]             mask;
  logic [NUM_CHILDREN-1:0] child_mask;
  logic [15:0]             sum;
  logic [15:0]             maximum;
  logic [15:0]             partial[NUM_CHILDREN];
  logic [15:0]             operand[64];
endclass

half_far_case half_far_cases[$];

// generated episodes of one non-root hub with far children

task automatic load_half_far_cases();
  string path = "dv/tests/cases/half_far_cases.txt";
  int fd;
  if (half_far_cases.size() > 0) return;
  env.check(NUM_MEMBERS == 64, "the generated cases are for 64 member slots");
  fd = $fopen(path, "r");
  if (fd == 0) $fatal(1, "FAIL %s: cannot open %s", test_name, path);
  while (!$feof(fd)) begin
    string line;
    string fmt;
    half_far_case entry;
    int offset;
    void'($fgets(line, fd));
    if (line.len() < 32 || line[0] == "#") continue;
    entry = new();
    void'($sscanf(line, "%s %s %h %h %h %h", entry.name, fmt, entry.mask, entry.child_mask, entry.sum, entry.maximum));
    entry.fmt = (fmt == "bf16") ? FOLD_BF16 : FOLD_F16;
    offset = entry.name.len() + fmt.len() + 31;
    for (int p = 0; p < NUM_CHILDREN; p++) begin
      void'($sscanf(line.substr(offset, offset + 3), "%h", entry.partial[p]));
      offset += 5;
    end
    for (int i = 0; i < 64; i++) begin
      void'($sscanf(line.substr(offset, offset + 3), "%h", entry.operand[i]));
      offset += 5;
    end
    half_far_cases.push_back(entry);
  end
  $fclose(fd);
  env.check(half_far_cases.size() > 0, $sformatf("no cases in %s", path));
endtask

// common steps

// the op field of a message as a link delivers it: a fold operator names itself, every other one OP_NONE
function automatic op_e delivered_op(op_e op);
  return (ddb_model::fold_format(op) != FOLD_NONE) ? op : OP_NONE;
endfunction

task automatic expect_half_message(int p, flit_type_e ftype, int g, logic [EPOCH_W-1:0] epoch, logic sense,
                                   logic [DATA_W-1:0] operand, op_e op, string what);
  msg_t msg;
  wait_inbox(p, 1, 2000);
  if (far_inbox[p].size() == 0) return;
  msg = far_inbox[p].pop_front();
  env.check(msg.ftype == ftype && int'(msg.group) == g && msg.epoch == epoch && msg.sense == sense && msg.op == op,
            $sformatf("%s: port %0d carried %s group %0d epoch %0d sense %0b op %s, %s", what, p, msg.ftype.name(),
                      msg.group, msg.epoch, msg.sense, msg.op.name(), $sformatf(
                      "expected %s group %0d epoch %0d sense %0b op %s", ftype.name(), g, epoch, sense, op.name())));
  env.check(msg.operand == operand, $sformatf("%s: port %0d: %s carries %h, expected %h", what, p, ftype.name(),
                                              msg.operand, operand));
endtask

// the hub's count of sources still to arrive, polled until it equals the model's
task automatic wait_sources(int g, string what);
  logic [31:0] state;
  int polls = 0;
  do begin
    logic [1:0] resp;
    env.lite[0].write(REG_GCMD, {20'h0, 4'(CMD_READ), 8'(g)}, resp);
    env.reg_read(0, REG_GRD_STATE, state);
  end while (int'(state[12:6]) != env.model.grp[0][g].counter && ++polls < 100);
  env.check(int'(state[12:6]) == env.model.grp[0][g].counter, $sformatf(
            "%s: %0d sources to come, expected %0d", what, state[12:6], env.model.grp[0][g].counter));
endtask

// The far parent releases the episode. Its model has this hub's ARRIVE from port 0 and completes with an
// operand of its own from port 1, which for a sum is the released value and for a maximum is combined.
task automatic send_half_release(int g, logic [15:0] sent, output logic [DATA_W-1:0] result);
  msg_t msg = '0;
  op_e op = env.model.grp[1][g].op;
  fold_fmt_e fmt = half_fmt(op);
  logic [15:0] own = half_random(fmt);
  bit maximum = ddb_model::fold_format(op) == FOLD_NONE;
  msg.ftype = FLIT_RELEASE;
  msg.group = FLIT_GROUP_W'(g);
  msg.epoch = env.model.grp[0][g].epoch;
  msg.sense = env.model.grp[0][g].sense;
  msg.op = op;
  result = maximum ? {48'h0, ddb_model::half_max(sent, own, fmt)} : {48'h0, own};
  if (!maximum) env.model.fadd_expected[1][g] = {16'h0, own};
  env.model.child_arrive(1, 1, g, env.model.grp[1][g].epoch, env.model.grp[1][g].sense, {48'h0, own},
                         ddb_model::fold_format(op), env.cycle);
  env.check(env.model.grp[0][g].sense != msg.sense, $sformatf("group %0d: the model's parent did not release", g));
  msg.operand = result;
  far_outbox[PORT_PARENT].push_back(msg);
endtask

// a member arrives and waits with random bits above the format, or a child port sends its partial so
task automatic half_far_source(int g, half_far_case entry, int source, string what);
  logic [1:0] resp;
  if (source >= NUM_MEMBERS) begin
    send_arrive(source - NUM_MEMBERS, g, half_operand(entry.partial[source-NUM_MEMBERS]));
    return;
  end
  env.arrive(0, source, g, half_operand(entry.operand[source]), 1'b1, resp, env.model.grp[0][g].tenant);
  env.check(resp == AXI_OKAY, $sformatf("%s: member %0d refused", what, source));
endtask

// every member reads the released value
task automatic expect_half_released(logic [63:0] mask, logic [DATA_W-1:0] value, string what);
  for (int m = 0; m < NUM_MEMBERS; m++)
    if (mask[m]) begin
      logic [DATA_W-1:0] result;
      env.await_outcome(0, m, 1'b1);
      env.read_result(0, m, result);
      env.check(result == value, $sformatf("%s: member %0d result %h, expected %h", what, m, result, value));
    end
endtask

// tests

// Each generated case at a non-root group below the far parent, once summed and once maximized. The sources
// arrive in random order: members with random bits [63:16], child ports with random bits [63:16] above their
// partials. Before the last source the group is read back, where a sum's acc parks operand [31:0] of the
// ARRIVEs of child ports 0 and 1 as they came, and a maximum's acc holds the maximum so far with the bits
// above the format at 0. The ARRIVE sent up must carry the generated sum or maximum with bits [63:16] at 0
// and the group's operator as the link delivers it. The far parent then releases with a value of its own,
// which every child port and every member must receive unchanged.
task automatic test_half_far();
  int episodes = 0;
  boot(1'b0);
  load_half_far_cases();
  foreach (half_far_cases[i])
    for (int maximum = 0; maximum < 2; maximum++) begin
      half_far_case entry = half_far_cases[i];
      op_e op = maximum ? half_max_op(entry.fmt) : half_sum_op(entry.fmt);
      logic [15:0] expected = maximum ? entry.maximum : entry.sum;
      int g = pick_group();
      string what = $sformatf("case %0d %s %s", i, entry.name, op.name());
      int sources[$];
      int last;
      logic [EPOCH_W-1:0] epoch;
      logic sense;
      logic [DATA_W-1:0] result;

      setup_group(g, op, entry.mask, entry.child_mask, 1'b0, 4'(g));
      epoch = env.model.grp[0][g].epoch;
      sense = env.model.grp[0][g].sense;
      if (!maximum) env.model.fadd_expected[0][g] = {16'h0, entry.sum};
      for (int m = 0; m < member_count; m++) if (entry.mask[m]) sources.push_back(m);
      for (int p = 0; p < NUM_CHILDREN; p++) if (entry.child_mask[p]) sources.push_back(NUM_MEMBERS + p);
      sources.shuffle();
      last = sources.pop_back();
      foreach (sources[k]) half_far_source(g, entry, sources[k], what);
      wait_sources(g, what);
      env.check_group(0, g);
      half_far_source(g, entry, last, what);

      expect_half_message(PORT_PARENT, FLIT_ARRIVE, g, epoch, sense, {48'h0, expected}, delivered_op(op), what);
      repeat ($urandom_range(20, 0)) @(posedge clk);
      send_half_release(g, expected, result);
      for (int p = 0; p < NUM_CHILDREN; p++)
        if (entry.child_mask[p]) expect_half_message(p, FLIT_RELEASE, g, epoch, sense, result, delivered_op(op), what);
      expect_half_released(entry.mask, result, what);
      env.check_group(0, g);
      episodes++;
    end
  env.wait_cycles(100);
  for (int p = 0; p < FAR_PORTS; p++)
    env.check(far_inbox[p].size() == 0, $sformatf("port %0d: %0d messages nobody expected", p, far_inbox[p].size()));
  $display("half_far: %0d episodes", episodes);
  env.reg_expect(0, REG_PROTO_COUNT, 0);
  env.reg_expect(0, REG_STALE_COUNT, 0);
  expect_links_up();
  env.check_wakes(0);
endtask

// A BADD or HADD burst of 63 members at a non-root hub without children, aborted by an ABORT from the far
// parent 0 to 15 cycles after the last B response while the fold still works on it. Every member of the
// burst must get OUT_ABORT_REMOTE and nothing is sent back up. The group is re-armed, in every other trial of
// a format after CMD_SET_EPOCH has restored the epoch and sense of the aborted episode, so that any fold row
// left by the abort would carry the tag of the new episode. All 64 members then arrive, and the ARRIVE sent
// up must carry the generated sum. In at least one trial the fold must still read or write the table after
// the ABORT has reached the hub.
task automatic test_half_abort_rearm(int trials);
  int groups[2];
  int met_fold = 0;
  boot(1'b0);
  load_half_cases();
  env.axi[0].quiet_timing();
  foreach (HALF_FORMATS[f]) begin
    groups[f] = pick_group();
    setup_group(groups[f], half_sum_op(HALF_FORMATS[f]), '1, 4'h0, 1'b0, 4'h9);
  end

  for (int trial = 0; trial < trials; trial++) begin
    int f = trial % 2;
    int g = groups[f];
    op_e op = half_sum_op(HALF_FORMATS[f]);
    half_case burst = find_half_case("fold_burst", HALF_FORMATS[f], (trial / 2) % 8);
    half_case next = find_half_case("fold_next", HALF_FORMATS[f], (trial / 2) % 8);
    bit restore = (trial / 2) % 2 == 1;
    int late = $urandom_range(member_count - 1, 0);
    int first = (late == 0) ? 1 : 0;
    int delay = (trial < 16) ? trial : $urandom_range(20, 0);
    logic [EPOCH_W-1:0] epoch = env.model.grp[0][g].epoch;
    logic sense = env.model.grp[0][g].sense;
    string what = $sformatf("trial %0d %s", trial, op.name());
    ddb_axi_req writes[$];
    gcfg_t cfg = '0;
    msg_t abort = '0;
    logic [DATA_W-1:0] result;
    longint fold_at_wake;
    bit ok;

    // the burst, every member but one, waiting
    for (int m = 0; m < member_count; m++) begin
      ddb_axi_req req;
      if (m == late) continue;
      req = env.make_write(m, ADDR_WAIT + 16'(8 * g), half_operand(burst.operand[m]), 4'h9);
      env.axi[0].submit(req);
      writes.push_back(req);
    end
    foreach (writes[i]) while (!writes[i].done) @(posedge clk);
    foreach (writes[i]) env.check(writes[i].bresp == AXI_OKAY, $sformatf("%s: burst arrival refused", what));

    // The parent's quiesce aborts it in the model and sends ABORT with the episode's epoch, whose sense and
    // operand the hub ignores.
    env.wait_cycles(delay);
    abort_rx_end[g] = -1;
    abort.ftype = FLIT_ABORT;
    abort.group = FLIT_GROUP_W'(g);
    abort.epoch = epoch;
    abort.sense = 1'($urandom);
    abort.op = op;
    abort.operand = {$urandom, $urandom};
    ok = env.model.command(1, g, CMD_QUIESCE, cfg, env.cycle);
    env.check(ok && env.model.grp[0][g].state == GS_ABORTED, $sformatf("%s: the model did not abort the hub", what));
    far_outbox[PORT_PARENT].push_back(abort);
    env.wait_wake(0, first);
    fold_at_wake = last_fold_access;
    for (int m = 0; m < member_count; m++) if (m != late) env.await_outcome(0, m, 1'b1);
    if (abort_rx_end[g] >= 0 && fold_at_wake >= abort_rx_end[g]) met_fold++;
    $display("%s: ABORT %0d cycles after the last B response, received at %0d, last fold access before the wake at %0d",
             what, delay, abort_rx_end[g], fold_at_wake);
    env.wait_cycles(40);
    if (far_inbox[PORT_PARENT].size() > 0)
      env.fail($sformatf("%s: the hub sent %s up after the parent's ABORT", what,
                         far_inbox[PORT_PARENT][0].ftype.name()));
    far_inbox[PORT_PARENT].delete();
    env.check_group(0, g);

    // the parent and then this hub on one epoch, the hub re-armed
    env.model.drained(1);
    if (restore) begin
      cfg.epoch = epoch;
      cfg.sense = sense;
      env.group_command(0, g, CMD_SET_EPOCH, cfg, ok);
    end
    cfg.epoch = env.model.grp[0][g].epoch;
    cfg.sense = env.model.grp[0][g].sense;
    ok = env.model.command(1, g, CMD_SET_EPOCH, cfg) && env.model.command(1, g, CMD_REENABLE, cfg);
    env.check(ok, $sformatf("%s: the model's parent was not re-enabled", what));
    env.group_cmd(0, g, CMD_REARM);

    // the next episode, every member
    env.model.fadd_expected[0][g] = {16'h0, next.expected};
    epoch = env.model.grp[0][g].epoch;
    sense = env.model.grp[0][g].sense;
    writes.delete();
    for (int m = 0; m < member_count; m++) begin
      ddb_axi_req req = env.make_write(m, ADDR_WAIT + 16'(8 * g), half_operand(next.operand[m]), 4'h9);
      env.axi[0].submit(req);
      writes.push_back(req);
    end
    foreach (writes[i]) while (!writes[i].done) @(posedge clk);
    foreach (writes[i]) env.check(writes[i].bresp == AXI_OKAY, $sformatf("%s: arrival after the re-arm refused", what));
    expect_half_message(PORT_PARENT, FLIT_ARRIVE, g, epoch, sense, {48'h0, next.expected}, op, what);
    send_half_release(g, next.expected, result);
    expect_half_released('1, result, what);
    env.check_group(0, g);
  end
  $display("half_abort_rearm: the fold used the table after the ABORT reached the hub in %0d of %0d trials",
           met_fold, trials);
  env.check(met_fold > 0, "the fold was idle whenever the ABORT reached the hub");
  env.reg_expect(0, REG_PROTO_COUNT, 0);
  expect_links_up();
  env.check_wakes(0);
endtask
