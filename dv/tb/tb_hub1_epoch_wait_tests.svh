localparam int WAIT_TRIALS = 4;
localparam int JAM_HOLD = 400;

localparam int FILLER_MEMBER = 16;
localparam int BYSTANDER_MEMBER = 40;
localparam logic [TENANT_W-1:0] FILLER_TENANT = 4'h2;
localparam logic [TENANT_W-1:0] BYSTANDER_TENANT = 4'h3;

int     jam_fillers[FANOUT_GROUPS];
int     jam_inbox;
int     held[$];
int     queued_fillers;
longint held_since;

task automatic setup_fillers();
  foreach (jam_fillers[k]) begin
    jam_fillers[k] = pick_group();
    env.configure(0, jam_fillers[k], group_cfg(64'(1) << (FILLER_MEMBER + k), 4'b0001, 1'b1, OP_ADD, FILLER_TENANT));
  end
endtask

// The fillers complete onto child port 0 while it delivers nothing, so the last filler RELEASE and any job
// behind it stay in the fan-out.
task automatic jam_port();
  logic [1:0] resp;
  jam_inbox = far_inbox[0].size();
  foreach (jam_fillers[k]) send_arrive(0, jam_fillers[k], {$urandom, $urandom});
  env.wait_cycles(300);
  corrupt_ab[0] = 1;
  foreach (jam_fillers[k]) down_tx_start[0][jam_fillers[k]] = -1;
  foreach (jam_fillers[k]) begin
    env.arrive(0, FILLER_MEMBER + k, jam_fillers[k], {$urandom, $urandom}, 1'b1, resp, FILLER_TENANT);
    env.check(resp == AXI_OKAY, $sformatf("filler member %0d refused", FILLER_MEMBER + k));
  end
  env.wait_cycles(20);
endtask

// after the corruption has ended, every filler RELEASE reaches the far end in order
task automatic drain_port();
  wait_inbox(0, jam_inbox + FANOUT_GROUPS);
  foreach (jam_fillers[k]) env.await_outcome(0, FILLER_MEMBER + k, 1'b1);
  foreach (jam_fillers[k]) begin
    msg_t msg;
    if (far_inbox[0].size() == 0) break;
    msg = far_inbox[0].pop_front();
    env.check(msg.ftype == FLIT_RELEASE && int'(msg.group) == jam_fillers[k], $sformatf(
              "port 0 carried %s of group %0d, expected the RELEASE of filler %0d", msg.ftype.name(), msg.group,
              jam_fillers[k]));
  end
endtask

// Members whose release or abort has not been applied, and filler RELEASEs that have not reached the port.
// A status read of a settled member clears its wake line, as a checked read would in the model.
task automatic snapshot_held(int members[$]);
  held.delete();
  held_since = env.cycle;
  foreach (members[i]) begin
    member_status_t seen;
    env.peek_status(0, members[i], seen);
    if (seen.pending && seen.counted) held.push_back(members[i]);
    else if (!seen.pending) env.model.mem[0][members[i]].wake = 1'b0;
  end
  queued_fillers = 0;
  foreach (jam_fillers[k]) if (down_tx_start[0][jam_fillers[k]] < 0) queued_fillers++;
endtask

// every held member is a waiting one, so its wake line shows when its release or abort was applied
task automatic expect_applied_first(string what);
  foreach (held[i]) begin
    longint rise = env.rise_cycle[0][held[i]];
    env.check(rise > held_since && rise < env.gcmd_b_seen[0], $sformatf(
              "%s: member %0d held at cycle %0d settled at cycle %0d, B response at cycle %0d", what, held[i],
              held_since, rise, env.gcmd_b_seen[0]));
  end
endtask

// the corruption ends after JAM_HOLD cycles or more; a command held by the fan-out must not have answered
task automatic hold_then_clear(string what, input int bystander = -1);
  logic [1:0] resp;
  int hold = JAM_HOLD + $urandom_range(200, 0);
  env.wait_cycles(hold / 2);
  if (bystander >= 0) begin
    env.arrive(0, BYSTANDER_MEMBER, bystander, {$urandom, $urandom}, 1'b0, resp, BYSTANDER_TENANT);
    env.check(resp == AXI_OKAY, $sformatf("%s: bystander arrival answered %0d", what, resp));
    if (held.size() > 0 || queued_fillers > 0)
      env.check(env.gcmd_b_seen[0] < 0, $sformatf("%s: answered before the bystander arrival was counted", what));
  end
  env.wait_cycles(hold - hold / 2);
  if (held.size() > 0 || queued_fillers > 0)
    env.check(env.gcmd_b_seen[0] < 0, $sformatf(
              "%s: B response at cycle %0d while %0d members and %0d filler RELEASEs were held in the fan-out", what,
              env.gcmd_b_seen[0], held.size(), queued_fillers));
  corrupt_ab[0] = 0;
endtask

function automatic logic [DATA_W-1:0] wait_operand(op_e op, int unsigned whole);
  return (op == OP_FADD) ? {$urandom, ddb_model::fp32_whole(whole)} : {$urandom, $urandom};
endfunction

// one whole episode of g, which flips its sense
task automatic plain_episode(int g, op_e op, logic [TENANT_W-1:0] tenant, int members[$]);
  int unsigned total = 0;
  logic [1:0] resp;
  foreach (members[i]) begin
    int unsigned whole = $urandom_range(1000, 1);
    total += whole;
    if (i == members.size() - 1) env.model.fadd_expected[0][g] = ddb_model::fp32_whole(total);
    env.arrive(0, members[i], g, wait_operand(op, whole), 1'b0, resp, tenant);
    env.check(resp == AXI_OKAY, $sformatf("group %0d: member %0d refused", g, members[i]));
  end
  foreach (members[i]) env.await_outcome(0, members[i], 1'b0);
endtask

// the members are counted at the current epoch and the deadline of g then runs out
task automatic abort_by_timeout(int g, op_e op, logic [TENANT_W-1:0] tenant, int members[$], int ticks);
  gstate_e state;
  logic [EPOCH_W-1:0] epoch;
  logic [1:0] resp;
  int waited = 0;
  env.reg_write(0, REG_TIMEOUT0, ticks);
  env.model.abort_tolerated[0][g] = 1'b1;
  foreach (members[i]) begin
    env.arrive(0, members[i], g, wait_operand(op, $urandom_range(1000, 1)), 1'b1, resp, tenant);
    env.check(resp == AXI_OKAY, $sformatf("group %0d: member %0d refused before the timeout", g, members[i]));
  end
  do begin
    peek_group(g, state, epoch);
    waited++;
  end while (state != GS_ABORTED && waited < 400);
  env.check(state == GS_ABORTED, $sformatf("group %0d never timed out", g));
  env.reg_write(0, REG_TIMEOUT0, TIMEOUT_MAX);
  env.model.abort_group(0, g, CAUSE_TIMEOUT, -1, env.cycle);
  env.model.abort_tolerated[0][g] = 1'b0;
endtask

task automatic expect_outcome(int m, outcome_e outcome, logic [EPOCH_W-1:0] epoch, string what);
  member_status_t seen;
  env.read_status(0, m, seen);
  env.check(!seen.pending && seen.outcome == outcome && seen.epoch == epoch, $sformatf(
            "%s: member %0d status %h, expected %s at epoch %0d", what, m, seen, outcome.name(), epoch));
endtask

task automatic expect_counted(int m, logic [EPOCH_W-1:0] epoch, string what);
  member_status_t seen;
  env.read_status(0, m, seen);
  env.check(seen.pending && seen.counted && seen.epoch == epoch && !seen.sense, $sformatf(
            "%s: member %0d status %h, expected counted at epoch %0d sense 0", what, m, seen, epoch));
endtask

// the members of the aborted episode arrive once more and complete the new one, which must hold exactly the
// operands of this episode
task automatic complete_episode(int g, op_e op, logic [TENANT_W-1:0] tenant, int late[$], int early[$],
                                int unsigned early_whole[$], logic [DATA_W-1:0] early_operand[$],
                                logic [EPOCH_W-1:0] epoch, string what);
  int unsigned total = 0;
  logic [DATA_W-1:0] sum = '0;
  logic [DATA_W-1:0] expected;
  logic [1:0] resp;
  longint last_accept;
  int members[$];
  foreach (early[i]) begin
    total += early_whole[i];
    sum += early_operand[i];
  end
  foreach (late[i]) begin
    int unsigned whole = $urandom_range(1000, 1);
    logic [DATA_W-1:0] operand = wait_operand(op, whole);
    total += whole;
    sum += operand;
    if (i == late.size() - 1) env.model.fadd_expected[0][g] = ddb_model::fp32_whole(total);
    env.arrive(0, late[i], g, operand, 1'b1, resp, tenant);
    env.check(resp == AXI_OKAY, $sformatf("%s: member %0d refused in the new episode", what, late[i]));
  end
  last_accept = env.accept_cycle[0][late[late.size()-1]];
  expected = (op == OP_FADD) ? {32'h0, ddb_model::fp32_whole(total)} : sum;
  members = {early, late};
  foreach (members[i]) begin
    member_status_t seen;
    logic [DATA_W-1:0] result;
    env.wait_wake(0, members[i]);
    env.check(env.rise_cycle[0][members[i]] >= last_accept, $sformatf(
              "%s: member %0d released at cycle %0d, before the last arrival at cycle %0d", what, members[i],
              env.rise_cycle[0][members[i]], last_accept));
    env.read_status(0, members[i], seen);
    env.check(!seen.pending && seen.outcome == OUT_RELEASED && seen.epoch == epoch && !seen.sense, $sformatf(
              "%s: member %0d status %h after the new episode", what, members[i], seen));
    env.read_result(0, members[i], result);
    env.check(result == expected, $sformatf("%s: member %0d result %h, expected %h", what, members[i], result,
                                            expected));
  end
endtask

// Group g has members 0 and 2 counted at epoch e when its deadline runs out, and the abort waits in the
// fan-out behind the last filler RELEASE. CMD_SET_EPOCH sets epoch e and sense 0 again, so for FADD the fold
// rows of the aborted episode carry the tag of the new one, and members 1 and 3 are counted in the new episode
// after CMD_REARM. Member 1 is the sibling slot of member 0 in the fold.
task automatic test_abort_fanout_set_epoch(op_e op);
  int g;
  int bystander;
  int old_members[$] = '{0, 2};
  int new_members[$] = '{1, 3};
  int all_members[$] = '{0, 1, 2, 3};
  int reached = 0;
  int jammed = 0;
  logic [TENANT_W-1:0] tenant = 4'h6;
  gcfg_t cfg;
  bit ok;
  boot(1'b1);
  env.lag_window = 20000;
  env.reg_write(0, REG_PRESCALE, PRESCALE_MIN);
  env.reg_write(0, REG_TIMEOUT0, TIMEOUT_MAX);
  g = pick_group();
  cfg = group_cfg(64'hf, '0, 1'b1, op, tenant);
  cfg.timeout_sel = 2'd1;
  cfg.epoch = EPOCH_W'($urandom);
  env.group_command(0, g, CMD_WRITE, cfg, ok);
  env.group_command(0, g, CMD_SET_EPOCH, cfg, ok);
  env.group_command(0, g, CMD_ENABLE, cfg, ok);
  env.check(ok, $sformatf("group %0d not enabled", g));
  bystander = pick_group();
  env.configure(0, bystander, group_cfg(64'h3 << BYSTANDER_MEMBER, '0, 1'b1, OP_ADD, BYSTANDER_TENANT));
  setup_fillers();

  for (int trial = 0; trial < WAIT_TRIALS; trial++) begin
    string what = $sformatf("trial %0d %s", trial, op.name());
    logic [EPOCH_W-1:0] old_epoch;
    int unsigned new_whole[$];
    logic [DATA_W-1:0] new_operand[$];
    bit in_window;
    logic [1:0] resp;

    if (env.model.grp[0][g].sense) plain_episode(g, op, tenant, all_members);
    old_epoch = env.model.grp[0][g].epoch;
    jam_port();
    abort_by_timeout(g, op, tenant, old_members, 8 + trial);

    snapshot_held(old_members);
    in_window = (held.size() > 0 && held[0] == old_members[0]);
    if (in_window) reached++;
    if (queued_fillers > 0) jammed++;

    env.gcmd_b_seen[0] = -1;
    fork
      begin
        gcfg_t set = cfg;
        set.epoch = old_epoch;
        set.sense = 1'b0;
        env.timed_command(0, g, CMD_SET_EPOCH, set);
        env.group_cmd(0, g, CMD_REARM);
        foreach (new_members[i]) begin
          new_whole.push_back($urandom_range(1000, 1));
          new_operand.push_back(wait_operand(op, new_whole[i]));
          env.arrive(0, new_members[i], g, new_operand[i], 1'b1, resp, tenant);
          env.check(resp == AXI_OKAY, $sformatf("%s: member %0d refused after the re-arm", what, new_members[i]));
        end
      end
      hold_then_clear("CMD_SET_EPOCH", bystander);
    join
    $display("%s: %0d members and %0d filler RELEASEs held when CMD_SET_EPOCH was written", what, held.size(),
             queued_fillers);

    expect_applied_first("CMD_SET_EPOCH");
    foreach (old_members[i]) expect_outcome(old_members[i], OUT_ABORT_TIMEOUT, old_epoch, what);
    foreach (new_members[i]) expect_counted(new_members[i], old_epoch, what);
    drain_port();
    env.wait_cycles(100);
    foreach (new_members[i]) expect_counted(new_members[i], old_epoch, {what, ", after the drain"});
    env.check_group(0, g);

    complete_episode(g, op, tenant, old_members, new_members, new_whole, new_operand, old_epoch, what);
    env.arrive(0, BYSTANDER_MEMBER + 1, bystander, {$urandom, $urandom}, 1'b0, resp, BYSTANDER_TENANT);
    env.check(resp == AXI_OKAY, $sformatf("%s: second bystander member refused", what));
    env.await_outcome(0, BYSTANDER_MEMBER, 1'b0);
    env.await_outcome(0, BYSTANDER_MEMBER + 1, 1'b0);
    env.check_group(0, g);
    expect_links_up();
  end
  $display("abort_fanout_set_epoch %s: the abort was held at the command in %0d of %0d trials, a filler in %0d",
           op.name(), reached, WAIT_TRIALS, jammed);
  env.check(reached > 0, "the abort never waited in the fan-out when CMD_SET_EPOCH was written");
  env.check_group(0, bystander);
  foreach (jam_fillers[k]) env.check_group(0, jam_fillers[k]);
  env.check_wakes(0);
endtask

// CMD_ENABLE after CMD_DISABLE of the aborted group while its abort is held, and CMD_REENABLE after a quiesce
// while a filler RELEASE is held. CMD_DISABLE does not wait.
task automatic test_abort_fanout_enable();
  int g;
  int old_members[$] = '{0, 2};
  int new_members[$] = '{1, 3};
  int reached = 0;
  int jammed = 0;
  logic [TENANT_W-1:0] tenant = 4'h7;
  gcfg_t cfg;
  boot(1'b1);
  env.lag_window = 20000;
  env.reg_write(0, REG_PRESCALE, PRESCALE_MIN);
  env.reg_write(0, REG_TIMEOUT0, TIMEOUT_MAX);
  g = pick_group();
  cfg = group_cfg(64'hf, '0, 1'b1, OP_ADD, tenant);
  cfg.timeout_sel = 2'd1;
  env.configure(0, g, cfg);
  setup_fillers();

  for (int trial = 0; trial < 2 * WAIT_TRIALS; trial++) begin
    bit quiesce = (trial % 2 == 1);
    cmd_e cmd = quiesce ? CMD_REENABLE : CMD_ENABLE;
    string what = $sformatf("trial %0d %s", trial, cmd.name());
    logic [EPOCH_W-1:0] new_epoch;
    int unsigned new_whole[$];
    logic [DATA_W-1:0] new_operand[$];
    int watched[$];
    longint disabled = -1;
    logic [1:0] resp;

    // g's abort waits behind the held RELEASE, or g is quiesced before the port is held
    if (quiesce) begin
      foreach (old_members[i]) begin
        env.arrive(0, old_members[i], g, {$urandom, $urandom}, 1'b1, resp, tenant);
        env.check(resp == AXI_OKAY, $sformatf("%s: member %0d refused before the quiesce", what, old_members[i]));
      end
      env.model.abort_tolerated[0][g] = 1'b1;
      env.group_cmd(0, g, CMD_QUIESCE);
      env.model.abort_tolerated[0][g] = 1'b0;
      foreach (old_members[i]) begin
        env.wait_wake(0, old_members[i]);
        expect_outcome(old_members[i], OUT_ABORT_RECONFIG, env.model.grp[0][g].epoch - 3'd1, what);
      end
      jam_port();
    end else begin
      jam_port();
      abort_by_timeout(g, OP_ADD, tenant, old_members, 8 + trial);
      watched = old_members;
    end
    new_epoch = env.model.grp[0][g].epoch;

    snapshot_held(watched);
    if (!quiesce && held.size() > 0 && held[0] == old_members[0]) reached++;
    if (queued_fillers > 0) jammed++;

    env.gcmd_b_seen[0] = -1;
    fork
      begin
        if (!quiesce) begin
          env.group_cmd(0, g, CMD_DISABLE);
          disabled = env.cycle;
        end
        env.timed_command(0, g, cmd, cfg);
        foreach (new_members[i]) begin
          new_whole.push_back($urandom_range(1000, 1));
          new_operand.push_back(wait_operand(OP_ADD, new_whole[i]));
          env.arrive(0, new_members[i], g, new_operand[i], 1'b1, resp, tenant);
          env.check(resp == AXI_OKAY, $sformatf("%s: member %0d refused in the new episode", what, new_members[i]));
        end
      end
      begin
        hold_then_clear(cmd.name());
        if (!quiesce) env.check(disabled >= 0, $sformatf("%s: CMD_DISABLE waited for the fan-out", what));
      end
    join
    $display("%s: %0d members and %0d filler RELEASEs held when the command was written", what, held.size(),
             queued_fillers);

    expect_applied_first(cmd.name());
    if (!quiesce) foreach (old_members[i]) expect_outcome(old_members[i], OUT_ABORT_TIMEOUT, new_epoch - 3'd1, what);
    foreach (new_members[i]) expect_counted(new_members[i], new_epoch, what);
    drain_port();
    env.wait_cycles(100);
    foreach (new_members[i]) expect_counted(new_members[i], new_epoch, {what, ", after the drain"});
    env.check_group(0, g);

    complete_episode(g, OP_ADD, tenant, old_members, new_members, new_whole, new_operand, new_epoch, what);
    env.check_group(0, g);
    expect_links_up();
  end
  $display("abort_fanout_enable: the abort was held at CMD_ENABLE in %0d of %0d trials, a filler at %0d commands",
           reached, WAIT_TRIALS, jammed);
  env.check(reached > 0, "the abort never waited in the fan-out when CMD_ENABLE was written");
  env.check(jammed == 2 * WAIT_TRIALS, "a command was written with no filler held in the fan-out");
  foreach (jam_fillers[k]) env.check_group(0, jam_fillers[k]);
  env.check_wakes(0);
endtask

// Group g has members a and b. a is counted when the deadline runs out, so the abort waits in the fan-out
// behind the last filler RELEASE, and CMD_REARM is written while it waits. The group stays ABORTED until the
// abort has reached a, and b is counted in the new episode only after the B response.
task automatic test_abort_fanout_rearm(op_e op);
  int g;
  int bystander;
  int a = 3;
  int b = 4;
  int reached = 0;
  int jammed = 0;
  int trials = 6;
  logic [TENANT_W-1:0] tenant = 4'h9;
  gcfg_t cfg;
  boot(1'b1);
  env.lag_window = 20000;
  env.reg_write(0, REG_PRESCALE, PRESCALE_MIN);
  env.reg_write(0, REG_TIMEOUT0, TIMEOUT_MAX);
  g = pick_group();
  cfg = group_cfg((64'(1) << a) | (64'(1) << b), '0, 1'b1, op, tenant);
  cfg.timeout_sel = 2'd1;
  env.configure(0, g, cfg);
  bystander = pick_group();
  env.configure(0, bystander, group_cfg(64'h3 << BYSTANDER_MEMBER, '0, 1'b1, OP_ADD, BYSTANDER_TENANT));
  setup_fillers();

  for (int trial = 0; trial < trials; trial++) begin
    string what = $sformatf("trial %0d %s", trial, op.name());
    logic [EPOCH_W-1:0] old_epoch = env.model.grp[0][g].epoch;
    int unsigned whole_b = $urandom_range(1000, 1);
    logic [DATA_W-1:0] operand_b = wait_operand(op, whole_b);
    member_status_t seen;
    logic [1:0] resp;

    // a is counted and the deadline runs out while the fillers hold port 0
    jam_port();
    env.wait_cycles(10 * trial);
    abort_by_timeout(g, op, tenant, '{a}, 4 + trial);

    env.arrive(0, b, g, {$urandom, $urandom}, 1'b0, resp, tenant);
    env.check(resp == AXI_SLVERR, $sformatf("%s: b's arrival to the aborted group answered %0d", what, resp));
    env.peek_status(0, b, seen);
    env.check(!seen.pending && seen.outcome == OUT_REF_ABORTED, $sformatf(
              "%s: b after its refused arrival: %h", what, seen));

    snapshot_held('{a});
    if (held.size() > 0) reached++;
    if (queued_fillers > 0) jammed++;

    // b is refused while CMD_REARM waits, because the group is still ABORTED
    env.gcmd_b_seen[0] = -1;
    fork
      env.timed_command(0, g, CMD_REARM, cfg);
      hold_then_clear("CMD_REARM", bystander);
      if (held.size() > 0 || queued_fillers > 0) begin
        env.wait_cycles(JAM_HOLD / 4);
        env.arrive(0, b, g, {$urandom, $urandom}, 1'b0, resp, tenant);
        env.check(resp == AXI_SLVERR, $sformatf("%s: b's arrival while CMD_REARM waits answered %0d", what, resp));
        env.read_status(0, b, seen);
        env.check(!seen.pending && seen.outcome == OUT_REF_ABORTED, $sformatf(
                  "%s: b after its arrival while CMD_REARM waits: %h", what, seen));
      end
    join
    $display("%s: %0d members and %0d filler RELEASEs held when CMD_REARM was written", what, held.size(),
             queued_fillers);

    // the abort reaches a before the re-arm is answered
    expect_applied_first("CMD_REARM");
    expect_outcome(a, OUT_ABORT_TIMEOUT, old_epoch, what);

    // b is counted once in the re-armed episode, before and after the fan-out drains
    env.arrive(0, b, g, operand_b, 1'b1, resp, tenant);
    env.check(resp == AXI_OKAY, $sformatf("%s: b's arrival after the re-arm answered %0d", what, resp));
    expect_counted(b, old_epoch + 3'd1, what);
    env.arrive(0, b, g, {$urandom, $urandom}, 1'b0, resp, tenant);
    env.check(resp == AXI_SLVERR, $sformatf("%s: b's second arrival in the episode answered %0d", what, resp));
    drain_port();
    env.wait_cycles(100);
    expect_counted(b, old_epoch + 3'd1, {what, ", after the drain"});
    env.arrive(0, b, g, {$urandom, $urandom}, 1'b0, resp, tenant);
    env.check(resp == AXI_SLVERR, $sformatf("%s: b's arrival after the drain answered %0d", what, resp));
    env.check_group(0, g);

    // a completes the episode, which holds exactly b's operand and a's new one
    complete_episode(g, op, tenant, '{a}, '{b}, '{whole_b}, '{operand_b}, old_epoch + 3'd1, what);
    env.arrive(0, BYSTANDER_MEMBER + 1, bystander, {$urandom, $urandom}, 1'b0, resp, BYSTANDER_TENANT);
    env.check(resp == AXI_OKAY, $sformatf("%s: second bystander member refused", what));
    env.await_outcome(0, BYSTANDER_MEMBER, 1'b0);
    env.await_outcome(0, BYSTANDER_MEMBER + 1, 1'b0);
    env.check_group(0, g);
    expect_links_up();
  end
  $display("abort_fanout_rearm %s: the abort was held at CMD_REARM in %0d of %0d trials, a filler in %0d", op.name(),
           reached, trials, jammed);
  env.check(reached > 0, "the abort never waited in the fan-out when CMD_REARM was written");
  env.check_group(0, bystander);
  foreach (jam_fillers[k]) env.check_group(0, jam_fillers[k]);
  env.check_wakes(0);
endtask
