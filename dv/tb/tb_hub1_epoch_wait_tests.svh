localparam int WAIT_TRIALS = 4;
localparam int JAM_HOLD = 400;

localparam int FILLER_MEMBER = 16;
localparam int SIDE_MEMBER = FILLER_MEMBER + FANOUT_GROUPS;
localparam int BYSTANDER_MEMBER = 40;
localparam int OTHER_MEMBER = 44;
localparam int SIDE_PORT = 2;
localparam logic [TENANT_W-1:0] FILLER_TENANT = 4'h2;
localparam logic [TENANT_W-1:0] BYSTANDER_TENANT = 4'h3;
localparam logic [TENANT_W-1:0] OTHER_TENANT = 4'h4;

int     jam_fillers[FANOUT_GROUPS];
int     side_fillers[REPLAY_DEPTH];
int     jam_count;
int     jam_inbox;
int     side_inbox;
int     held[$];
int     queued_fillers;
int     queued_aborts;
longint held_since;
longint ack_freed;
bit     abort_at_b;

task automatic setup_fillers();
  foreach (jam_fillers[k]) begin
    jam_fillers[k] = pick_group();
    env.configure(0, jam_fillers[k], group_cfg(64'(1) << (FILLER_MEMBER + k), 4'b0001, 1'b1, OP_ADD, FILLER_TENANT));
  end
endtask

task automatic setup_side_fillers();
  foreach (side_fillers[k]) begin
    side_fillers[k] = pick_group();
    env.configure(0, side_fillers[k], group_cfg(64'(1) << (SIDE_MEMBER + k), 4'b0100, 1'b1, OP_ADD,
                                                FILLER_TENANT));
  end
endtask

// the fillers complete onto the port while it delivers nothing
task automatic complete_fillers(int port, int groups[$], int first_member);
  logic [1:0] resp;
  foreach (groups[k]) send_arrive(port, groups[k], {$urandom, $urandom});
  env.wait_cycles(300);
  corrupt_ab[port] = 1;
  foreach (groups[k]) down_tx_start[port][groups[k]] = -1;
  foreach (groups[k]) begin
    env.arrive(0, first_member + k, groups[k], {$urandom, $urandom}, 1'b1, resp, FILLER_TENANT);
    env.check(resp == AXI_OKAY, $sformatf("filler member %0d refused", first_member + k));
  end
  env.wait_cycles(20);
endtask

// Eight filler RELEASEs fill the replay entries of child port 0. With the ninth, it and any job behind it stay
// in the fan-out, and with eight only the jobs for port 0 queued after them do.
task automatic jam_port(int count = FANOUT_GROUPS);
  int groups[$];
  jam_count = count;
  jam_inbox = far_inbox[0].size();
  for (int k = 0; k < count; k++) groups.push_back(jam_fillers[k]);
  complete_fillers(0, groups, FILLER_MEMBER);
endtask

// Every side filler RELEASE must have left the fan-out before port 0 is held, so the test waits until each
// has been sent. Replays after the far end's NAK can delay the last of them.
task automatic jam_side_port();
  int groups[$];
  int waited = 0;
  bit sent;
  side_inbox = far_inbox[SIDE_PORT].size();
  foreach (side_fillers[k]) groups.push_back(side_fillers[k]);
  complete_fillers(SIDE_PORT, groups, SIDE_MEMBER);
  do begin
    sent = 1'b1;
    foreach (side_fillers[k]) if (down_tx_start[SIDE_PORT][side_fillers[k]] < 0) sent = 1'b0;
    if (!sent) env.wait_cycles(1);
    waited++;
  end while (!sent && waited < JAM_HOLD);
  foreach (side_fillers[k])
    env.check(down_tx_start[SIDE_PORT][side_fillers[k]] >= 0, $sformatf(
              "side filler %0d: RELEASE not sent on port %0d", side_fillers[k], SIDE_PORT));
endtask

// after the corruption has ended, every filler RELEASE reaches the far end in order
task automatic drain_fillers(int port, int groups[$], int first_member, int inbox_base);
  wait_inbox(port, inbox_base + groups.size());
  foreach (groups[k]) env.await_outcome(0, first_member + k, 1'b1);
  foreach (groups[k]) begin
    msg_t msg;
    if (far_inbox[port].size() == 0) break;
    msg = far_inbox[port].pop_front();
    env.check(msg.ftype == FLIT_RELEASE && int'(msg.group) == groups[k], $sformatf(
              "port %0d carried %s of group %0d, expected the RELEASE of filler %0d", port, msg.ftype.name(),
              msg.group, groups[k]));
  end
endtask

task automatic drain_port();
  int groups[$];
  for (int k = 0; k < jam_count; k++) groups.push_back(jam_fillers[k]);
  drain_fillers(0, groups, FILLER_MEMBER, jam_inbox);
endtask

task automatic drain_side_port();
  int groups[$];
  foreach (side_fillers[k]) groups.push_back(side_fillers[k]);
  drain_fillers(SIDE_PORT, groups, SIDE_MEMBER, side_inbox);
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
  queued_aborts = 0;
  for (int k = 0; k < jam_count; k++) if (down_tx_start[0][jam_fillers[k]] < 0) queued_fillers++;
endtask

// an ABORT of g for port 0 that has not been sent while port 0 has no free replay entry is still in the fan-out
function automatic void snapshot_abort(int g);
  if (abort_tx_start[0][g] < 0) queued_aborts++;
endfunction

function automatic bit fanout_held();
  return held.size() > 0 || queued_fillers > 0 || queued_aborts > 0;
endfunction

// the first acknowledgment that port p receives from now on, which frees the oldest of its held replay entries
task automatic watch_acks(int p);
  int unsigned moves = ack_moves[p];
  ack_freed = -1;
  fork
    begin
      longint start = env.cycle;
      while (ack_moves[p] == moves && env.cycle - start < 20000) @(negedge clk);
      if (ack_moves[p] != moves) ack_freed = env.cycle;
    end
  join_none
endtask

// Every held member is a waiting one, so its wake line shows when its release or abort was applied. A held job
// needs a free replay entry of port 0, which only an acknowledgment after the corruption gives.
task automatic expect_applied_first(string what);
  foreach (held[i]) begin
    longint rise = env.rise_cycle[0][held[i]];
    env.check(rise > held_since && rise < env.gcmd_b_seen[0], $sformatf(
              "%s: member %0d held at cycle %0d settled at cycle %0d, B response at cycle %0d", what, held[i],
              held_since, rise, env.gcmd_b_seen[0]));
  end
  if (queued_fillers > 0 || queued_aborts > 0)
    env.check(ack_freed >= 0 && ack_freed < env.gcmd_b_seen[0], $sformatf(
              "%s: B response at cycle %0d, first acknowledgment on port 0 after the corruption at cycle %0d", what,
              env.gcmd_b_seen[0], ack_freed));
endtask

// the corruption ends after JAM_HOLD cycles or more; a command held by the fan-out must not have answered
task automatic hold_then_clear(string what, input int bystander = -1);
  logic [1:0] resp;
  int hold = JAM_HOLD + $urandom_range(200, 0);
  env.wait_cycles(hold / 2);
  if (bystander >= 0) begin
    env.arrive(0, BYSTANDER_MEMBER, bystander, {$urandom, $urandom}, 1'b0, resp, BYSTANDER_TENANT);
    env.check(resp == AXI_OKAY, $sformatf("%s: bystander arrival answered %0d", what, resp));
    if (fanout_held())
      env.check(env.gcmd_b_seen[0] < 0, $sformatf("%s: answered before the bystander arrival was counted", what));
  end
  env.wait_cycles(hold - hold / 2);
  if (fanout_held())
    env.check(env.gcmd_b_seen[0] < 0, $sformatf(
              "%s: B response at cycle %0d while %0d members, %0d filler RELEASEs and %0d ABORTs were held in the fan-out",
              what, env.gcmd_b_seen[0], held.size(), queued_fillers, queued_aborts));
  corrupt_ab[0] = 0;
  watch_acks(0);
endtask

// a command that must not wait for the fan-out, answered while port 0 is still held
task automatic prompt_command(int g, cmd_e cmd, gcfg_t cfg, string what);
  longint start = env.cycle;
  env.gcmd_b_seen[0] = -1;
  fork
    env.timed_command(0, g, cmd, cfg);
    begin
      while (env.gcmd_b_seen[0] < 0 && env.cycle - start < JAM_HOLD) env.wait_cycles(1);
      env.check(env.gcmd_b_seen[0] >= 0, $sformatf("%s: %s unanswered after %0d cycles while port 0 was held", what,
                                                   cmd.name(), JAM_HOLD));
      if (env.gcmd_b_seen[0] < 0) corrupt_ab[0] = 0;
    end
  join
endtask

function automatic bit inbox_holds(int p, flit_type_e ftype, int g);
  foreach (far_inbox[p][i]) if (far_inbox[p][i].ftype == ftype && int'(far_inbox[p][i].group) == g) return 1;
  return 0;
endfunction

// A REG_GCMD write whose answer the test judges itself. abort_at_b tells whether the far end of port 0 had
// received an ABORT of g when BVALID was first seen.
task automatic raw_command(int g, cmd_e cmd, gcfg_t cfg, output logic [1:0] resp);
  logic [63:0] mask = 64'(cfg.member_mask);
  env.reg_write(0, REG_GCFG_MASK_LO, mask[31:0]);
  env.reg_write(0, REG_GCFG_MASK_HI, mask[63:32]);
  env.reg_write(0, REG_GCFG, env.pack_cfg(cfg));
  env.gcmd_b_seen[0] = -1;
  abort_at_b = 1'b0;
  fork
    while (env.gcmd_b_seen[0] < 0) begin
      @(negedge clk);
      if (env.lite_vif[0].bvalid) begin
        env.gcmd_b_seen[0] = env.cycle;
        abort_at_b = inbox_holds(0, FLIT_ABORT, g);
      end
    end
  join_none
  env.lite[0].write(REG_GCMD, {20'h0, 4'(cmd), 8'(g)}, resp);
endtask

// ABORT from the far end of port p at the group's current epoch
task automatic send_abort(int p, int g);
  msg_t msg = '0;
  msg.ftype = FLIT_ABORT;
  msg.group = FLIT_GROUP_W'(g);
  msg.epoch = env.model.grp[0][g].epoch;
  env.model.remote_abort(0, g, msg.epoch, p, env.cycle);
  far_outbox[p].push_back(msg);
endtask

// the specification leaves the sense and operand of an ABORT open
task automatic expect_abort(int p, int g, logic [EPOCH_W-1:0] epoch, string what);
  msg_t msg;
  wait_inbox(p, 1, 4000);
  if (far_inbox[p].size() == 0) return;
  msg = far_inbox[p].pop_front();
  env.check(msg.ftype == FLIT_ABORT && int'(msg.group) == g && msg.epoch == epoch, $sformatf(
            "%s: port %0d carried %s of group %0d at epoch %0d, expected the ABORT of group %0d at epoch %0d", what, p,
            msg.ftype.name(), msg.group, msg.epoch, g, epoch));
endtask

task automatic expect_inbox_empty(int p, string what);
  env.check(far_inbox[p].size() == 0, $sformatf("%s: %0d more messages on port %0d, the first %s of group %0d", what,
                                                far_inbox[p].size(), p,
                                                (far_inbox[p].size() > 0) ? far_inbox[p][0].ftype.name() : "",
                                                (far_inbox[p].size() > 0) ? int'(far_inbox[p][0].group) : -1));
endtask

task automatic wait_epoch(int g, logic [EPOCH_W-1:0] want, string what);
  gstate_e state;
  logic [EPOCH_W-1:0] epoch;
  int polls = 0;
  do begin
    peek_group(g, state, epoch);
    polls++;
  end while (epoch != want && polls < 200);
  env.check(epoch == want, $sformatf("%s: group %0d at epoch %0d, expected %0d", what, g, epoch, want));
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
      if (fanout_held()) begin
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

// The members of g arrive waiting and the child ports send their ARRIVEs. Every member, those counted before
// included, gets the sum, and every child port gets the RELEASE.
task automatic child_episode(int g, logic [TENANT_W-1:0] tenant, int late[$], logic [NUM_CHILDREN-1:0] children,
                             int early[$], logic [DATA_W-1:0] early_operand[$], string what);
  logic [EPOCH_W-1:0] epoch = env.model.grp[0][g].epoch;
  logic sense = env.model.grp[0][g].sense;
  logic [DATA_W-1:0] sum = '0;
  logic [1:0] resp;
  longint last_source;
  int members[$];
  foreach (early_operand[i]) sum += early_operand[i];
  clear_child_rx(g);
  for (int p = 0; p < NUM_CHILDREN; p++)
    if (children[p]) begin
      logic [DATA_W-1:0] operand = {$urandom, $urandom};
      sum += operand;
      send_arrive(p, g, operand);
    end
  env.wait_cycles(40);
  foreach (late[i]) begin
    logic [DATA_W-1:0] operand = {$urandom, $urandom};
    sum += operand;
    env.arrive(0, late[i], g, operand, 1'b1, resp, tenant);
    env.check(resp == AXI_OKAY, $sformatf("%s: member %0d refused in the episode at epoch %0d", what, late[i],
                                          epoch));
  end
  last_source = env.accept_cycle[0][late[late.size()-1]];
  if (last_child_rx(g) > last_source) last_source = last_child_rx(g);
  members = {early, late};
  foreach (members[i]) begin
    member_status_t seen;
    logic [DATA_W-1:0] result;
    env.wait_wake(0, members[i]);
    env.check(env.rise_cycle[0][members[i]] >= last_source, $sformatf(
              "%s: member %0d released at cycle %0d, before the last source at cycle %0d", what, members[i],
              env.rise_cycle[0][members[i]], last_source));
    env.read_status(0, members[i], seen);
    env.check(!seen.pending && seen.outcome == OUT_RELEASED && seen.epoch == epoch && seen.sense == sense,
              $sformatf("%s: member %0d status %h, expected released at epoch %0d sense %0b", what, members[i], seen,
                        epoch, sense));
    env.read_result(0, members[i], result);
    env.check(result == sum, $sformatf("%s: member %0d result %h, expected %h", what, members[i], result, sum));
  end
  for (int p = 0; p < NUM_CHILDREN; p++)
    if (children[p]) expect_message(p, FLIT_RELEASE, g, epoch, sense, sum);
endtask

// Group g (ADD) has members 0 to 3 and child ports 0 and 1 at the hub, which is its root. In odd trials g is
// quiesced with members 0 and 2 and child port 1 counted while the fillers hold port 0, so the abort's job with
// the ABORT for ports 0 and 1 waits, behind the last filler RELEASE or at the head of the fan-out, and
// CMD_REENABLE is written while the group is QUIESCING. In even trials g is QUIESCED before the fillers hold
// port 0, and an ABORT from child port 1 at its epoch sends one to port 0, which waits in the same way.
task automatic test_abort_fanout_reenable();
  int g;
  int members[$] = '{0, 1, 2, 3};
  int old_members[$] = '{0, 2};
  logic [NUM_CHILDREN-1:0] children = 4'b0011;
  logic [TENANT_W-1:0] tenant = 4'hb;
  int trials = 2 * WAIT_TRIALS;
  int reached = 0;
  int members_held = 0;
  int refused = 0;
  gcfg_t cfg;
  boot(1'b1);
  env.lag_window = 20000;
  g = pick_group();
  cfg = group_cfg(64'hf, children, 1'b1, OP_ADD, tenant);
  env.configure(0, g, cfg);
  setup_fillers();

  for (int trial = 0; trial < trials; trial++) begin
    bit remote = (trial % 2 == 0);
    int fillers = ((trial / 2) % 2 == 0) ? FANOUT_GROUPS : REPLAY_DEPTH;
    string what = $sformatf("trial %0d (%0d fillers, quiesce)", trial, fillers);
    logic [EPOCH_W-1:0] aborted_epoch;
    int watched[$];
    logic [1:0] resp;
    bit ok;

    if (remote) begin
      what = $sformatf("trial %0d (%0d fillers, remote ABORT)", trial, fillers);
      env.group_cmd(0, g, CMD_QUIESCE);
      expect_abort(0, g, env.model.grp[0][g].epoch - 3'd1, what);
      expect_abort(1, g, env.model.grp[0][g].epoch - 3'd1, what);
      jam_port(fillers);
      abort_tx_start[0][g] = -1;
      aborted_epoch = env.model.grp[0][g].epoch;
      send_abort(1, g);
      wait_epoch(g, aborted_epoch + 3'd1, what);
    end else begin
      foreach (old_members[i]) begin
        env.arrive(0, old_members[i], g, {$urandom, $urandom}, 1'b1, resp, tenant);
        env.check(resp == AXI_OKAY, $sformatf("%s: member %0d refused before the quiesce", what, old_members[i]));
      end
      send_arrive(1, g, {$urandom, $urandom});
      jam_port(fillers);
      abort_tx_start[0][g] = -1;
      aborted_epoch = env.model.grp[0][g].epoch;
      env.model.abort_tolerated[0][g] = 1'b1;
      prompt_command(g, CMD_QUIESCE, cfg, what);
      env.model.abort_tolerated[0][g] = 1'b0;
      watched = old_members;
    end

    snapshot_held(watched);
    snapshot_abort(g);
    if (queued_aborts > 0) reached++;
    if (held.size() > 0) members_held++;

    // a refusal while QUIESCING waits as well
    env.gcmd_b_seen[0] = -1;
    fork
      if (remote) env.timed_command(0, g, CMD_REENABLE, cfg);
      else raw_command(g, CMD_REENABLE, cfg, resp);
      hold_then_clear("CMD_REENABLE");
    join
    $display("%s: %0d members, %0d filler RELEASEs and %0d ABORTs held when CMD_REENABLE was written", what,
             held.size(), queued_fillers, queued_aborts);
    expect_applied_first(what);

    // the drain needs the ABORT acknowledged, so an executed CMD_REENABLE comes after the far end has it
    if (!remote) begin
      foreach (old_members[i]) expect_outcome(old_members[i], OUT_ABORT_RECONFIG, aborted_epoch, what);
      if (resp == AXI_OKAY) begin
        env.check(abort_at_b, $sformatf("%s: CMD_REENABLE executed before port 0 delivered the ABORT", what));
        env.model.drained(0);
        ok = env.model.command(0, g, CMD_REENABLE, cfg, env.cycle);
      end else begin
        refused++;
        env.check(resp == AXI_SLVERR, $sformatf("%s: CMD_REENABLE answered %0d", what, resp));
        env.wait_drain(0);
        env.check_group(0, g);
        env.group_command(0, g, CMD_REENABLE, cfg, ok);
      end
      env.check(ok, $sformatf("%s: group %0d not re-enabled", what, g));
    end

    // the ABORT carries the aborted epoch, after the filler RELEASEs, and goes to no other port
    drain_port();
    expect_abort(0, g, aborted_epoch, what);
    if (!remote) expect_abort(1, g, aborted_epoch, what);
    env.wait_cycles(100);
    expect_inbox_empty(0, what);
    expect_inbox_empty(1, what);
    env.check_group(0, g);

    child_episode(g, tenant, members, children, '{}, '{}, what);
    env.check_group(0, g);
    expect_links_up();
  end
  $display("abort_fanout_reenable: the ABORT was held at CMD_REENABLE in %0d of %0d trials, with members in %0d, refused while QUIESCING in %0d",
           reached, trials, members_held, refused);
  env.check(reached == trials, "a trial wrote CMD_REENABLE with no ABORT held in the fan-out");
  env.check(members_held > 0, "the quiesce's abort never held its members when CMD_REENABLE was written");
  env.reg_expect(0, REG_PROTO_COUNT, env.model.proto_count[0]);
  foreach (jam_fillers[k]) env.check_group(0, jam_fillers[k]);
  env.check_wakes(0);
endtask

// Group g (ADD) has members 0 to 3 and child port 0 at the hub, which is its root. Members 0 and 2 are counted
// at epoch e and sense 0 when the deadline runs out, so the abort's job holds the members and an ABORT at epoch e
// for port 0 while the fillers hold that port, behind the last filler RELEASE in even trials and at the head of
// the fan-out in odd ones. CMD_SET_EPOCH writes e and sense 0 again, so that job would match the episode that
// CMD_REARM then opens, with members 1 and 3 and the child counted at epoch e.
task automatic test_abort_fanout_child_set_epoch();
  int g;
  int bystander;
  int old_members[$] = '{0, 2};
  int new_members[$] = '{1, 3};
  int all_members[$] = '{0, 1, 2, 3};
  logic [NUM_CHILDREN-1:0] children = 4'b0001;
  logic [TENANT_W-1:0] tenant = 4'hc;
  int reached = 0;
  int members_held = 0;
  gcfg_t cfg;
  bit ok;
  boot(1'b1);
  env.lag_window = 20000;
  env.reg_write(0, REG_PRESCALE, PRESCALE_MIN);
  env.reg_write(0, REG_TIMEOUT0, TIMEOUT_MAX);
  g = pick_group();
  cfg = group_cfg(64'hf, children, 1'b1, OP_ADD, tenant);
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
    int fillers = (trial % 2 == 0) ? FANOUT_GROUPS : REPLAY_DEPTH;
    string what = $sformatf("trial %0d (%0d fillers)", trial, fillers);
    logic [EPOCH_W-1:0] old_epoch;
    logic [DATA_W-1:0] new_operand[$];
    logic [1:0] resp;

    if (env.model.grp[0][g].sense) child_episode(g, tenant, all_members, children, '{}, '{}, what);
    old_epoch = env.model.grp[0][g].epoch;
    abort_tx_start[0][g] = -1;
    jam_port(fillers);
    abort_by_timeout(g, OP_ADD, tenant, old_members, 8 + trial);

    snapshot_held(old_members);
    snapshot_abort(g);
    if (queued_aborts > 0) reached++;
    if (held.size() > 0) members_held++;

    env.gcmd_b_seen[0] = -1;
    fork
      begin
        gcfg_t set = cfg;
        set.epoch = old_epoch;
        set.sense = 1'b0;
        env.timed_command(0, g, CMD_SET_EPOCH, set);
        env.group_cmd(0, g, CMD_REARM);
        foreach (new_members[i]) begin
          new_operand.push_back({$urandom, $urandom});
          env.arrive(0, new_members[i], g, new_operand[i], 1'b1, resp, tenant);
          env.check(resp == AXI_OKAY, $sformatf("%s: member %0d refused after the re-arm", what, new_members[i]));
        end
      end
      hold_then_clear("CMD_SET_EPOCH", bystander);
    join
    $display("%s: %0d members, %0d filler RELEASEs and %0d ABORTs held when CMD_SET_EPOCH was written", what,
             held.size(), queued_fillers, queued_aborts);

    expect_applied_first("CMD_SET_EPOCH");
    foreach (old_members[i]) expect_outcome(old_members[i], OUT_ABORT_TIMEOUT, old_epoch, what);
    foreach (new_members[i]) expect_counted(new_members[i], old_epoch, what);

    // exactly one ABORT of g reaches port 0, after the filler RELEASEs
    drain_port();
    expect_abort(0, g, old_epoch, what);
    env.wait_cycles(100);
    expect_inbox_empty(0, what);
    foreach (new_members[i]) expect_counted(new_members[i], old_epoch, {what, ", after the drain"});
    env.check_group(0, g);

    // the child and members 0 and 2 complete the episode, which holds exactly the operands counted after
    // CMD_REARM
    child_episode(g, tenant, old_members, children, new_members, new_operand, what);
    env.arrive(0, BYSTANDER_MEMBER + 1, bystander, {$urandom, $urandom}, 1'b0, resp, BYSTANDER_TENANT);
    env.check(resp == AXI_OKAY, $sformatf("%s: second bystander member refused", what));
    env.await_outcome(0, BYSTANDER_MEMBER, 1'b0);
    env.await_outcome(0, BYSTANDER_MEMBER + 1, 1'b0);
    env.check_group(0, g);
    expect_links_up();
  end
  $display("abort_fanout_child_set_epoch: the ABORT was held at CMD_SET_EPOCH in %0d of %0d trials, with members in %0d",
           reached, WAIT_TRIALS, members_held);
  env.check(reached == WAIT_TRIALS, "a trial wrote CMD_SET_EPOCH with no ABORT held in the fan-out");
  env.check(members_held > 0, "the abort never held its members when CMD_SET_EPOCH was written");
  env.check_group(0, bystander);
  foreach (jam_fillers[k]) env.check_group(0, jam_fillers[k]);
  env.check_wakes(0);
endtask

// CMD_REARM of group g waits for g's abort behind the last filler RELEASE on port 0, as in abort_fanout_rearm.
// Meanwhile group y (ADD), which is not a root and has members 44 and 45 and child port 2, completes and sends
// its ARRIVE up, and the parent's RELEASE of y queues behind the abort. Eight earlier RELEASEs hold port 2, so
// y's job stays in the fan-out after port 0 delivers again, and CMD_REARM must be answered while it waits.
task automatic test_abort_fanout_other_group();
  int g;
  int y;
  int bystander;
  int old_members[$] = '{0, 2};
  int new_members[$] = '{1, 3};
  int y_members[$] = '{OTHER_MEMBER, OTHER_MEMBER + 1};
  logic [TENANT_W-1:0] tenant = 4'hd;
  int reached = 0;
  int later_held = 0;
  gcfg_t cfg;
  boot(1'b1);
  env.lag_window = 20000;
  env.reg_write(0, REG_PRESCALE, PRESCALE_MIN);
  env.reg_write(0, REG_TIMEOUT0, TIMEOUT_MAX);
  g = pick_group();
  cfg = group_cfg(64'hf, '0, 1'b1, OP_ADD, tenant);
  cfg.timeout_sel = 2'd1;
  env.configure(0, g, cfg);
  y = pick_group();
  setup_group(y, OP_ADD, 64'h3 << OTHER_MEMBER, 4'b0100, 1'b0, OTHER_TENANT);
  bystander = pick_group();
  env.configure(0, bystander, group_cfg(64'h3 << BYSTANDER_MEMBER, '0, 1'b1, OP_ADD, BYSTANDER_TENANT));
  setup_fillers();
  setup_side_fillers();

  for (int trial = 0; trial < WAIT_TRIALS; trial++) begin
    string what = $sformatf("trial %0d", trial);
    logic [EPOCH_W-1:0] old_epoch = env.model.grp[0][g].epoch;
    logic [EPOCH_W-1:0] y_epoch = env.model.grp[0][y].epoch;
    logic y_sense = env.model.grp[0][y].sense;
    logic [DATA_W-1:0] y_result;
    int unsigned new_whole[$];
    logic [DATA_W-1:0] new_operand[$];
    longint b_side_queued = -1;
    bit y_early;
    logic [1:0] resp;

    jam_side_port();
    down_tx_start[SIDE_PORT][y] = -1;
    jam_port();
    abort_by_timeout(g, OP_ADD, tenant, old_members, 8 + trial);
    snapshot_held(old_members);
    if (fanout_held()) reached++;

    env.gcmd_b_seen[0] = -1;
    fork
      begin
        env.timed_command(0, g, CMD_REARM, cfg);
        foreach (new_members[i]) begin
          new_whole.push_back(0);
          new_operand.push_back({$urandom, $urandom});
          env.arrive(0, new_members[i], g, new_operand[i], 1'b1, resp, tenant);
          env.check(resp == AXI_OKAY, $sformatf("%s: member %0d refused after the re-arm", what, new_members[i]));
        end
      end
      begin
        int hold = JAM_HOLD + $urandom_range(200, 0);
        longint start = env.cycle;
        logic [DATA_W-1:0] sum = '0;
        logic [DATA_W-1:0] child_operand = {$urandom, $urandom};
        longint waited;

        // y's subtree completes and its ARRIVE goes up while CMD_REARM waits
        env.wait_cycles(40);
        foreach (y_members[i]) begin
          logic [DATA_W-1:0] operand = {$urandom, $urandom};
          sum += operand;
          env.arrive(0, y_members[i], y, operand, 1'b1, resp, OTHER_TENANT);
          env.check(resp == AXI_OKAY, $sformatf("%s: member %0d of group %0d answered %0d while CMD_REARM waits", what,
                                                y_members[i], y, resp));
        end
        sum += child_operand;
        send_arrive(SIDE_PORT, y, child_operand);
        expect_message(PORT_PARENT, FLIT_ARRIVE, y, y_epoch, y_sense, sum);
        env.arrive(0, BYSTANDER_MEMBER, bystander, {$urandom, $urandom}, 1'b0, resp, BYSTANDER_TENANT);
        env.check(resp == AXI_OKAY, $sformatf("%s: bystander arrival answered %0d", what, resp));
        if (fanout_held())
          env.check(env.gcmd_b_seen[0] < 0, $sformatf("%s: CMD_REARM answered before group %0d sent its ARRIVE up",
                                                      what, y));

        // the parent's RELEASE of y queues behind g's abort, which holds it
        send_release(y, y_members[0], y_result);
        while (env.cycle - start < hold) env.wait_cycles(1);
        if (fanout_held())
          env.check(env.gcmd_b_seen[0] < 0, $sformatf(
                    "%s: CMD_REARM answered at cycle %0d while %0d members and %0d filler RELEASEs were held", what,
                    env.gcmd_b_seen[0], held.size(), queued_fillers));

        // port 0 delivers again and port 2 does not
        corrupt_ab[0] = 0;
        watch_acks(0);
        waited = 0;
        while (env.gcmd_b_seen[0] < 0 && waited < JAM_HOLD) begin
          env.wait_cycles(1);
          waited++;
        end
        env.check(env.gcmd_b_seen[0] >= 0, $sformatf(
                  "%s: CMD_REARM unanswered %0d cycles after port 0 delivered again, with the RELEASE of group %0d queued",
                  what, JAM_HOLD, y));
        if (env.gcmd_b_seen[0] >= 0 && down_tx_start[SIDE_PORT][y] < 0) b_side_queued = env.gcmd_b_seen[0];

        // whether y's members are released while its RELEASE waits for port 2 is left to the design
        waited = 0;
        while (!(&env.axi_vif[0].wake[OTHER_MEMBER+:2]) && waited < JAM_HOLD) begin
          env.wait_cycles(1);
          waited++;
        end
        y_early = &env.axi_vif[0].wake[OTHER_MEMBER+:2];
        env.check(down_tx_start[SIDE_PORT][y] < 0, $sformatf("%s: the RELEASE of group %0d sent on a full port %0d",
                                                             what, y, SIDE_PORT));
        corrupt_ab[SIDE_PORT] = 0;
      end
    join
    if (b_side_queued >= 0) later_held++;
    $display("%s: %0d members and %0d filler RELEASEs held when CMD_REARM was written, answered %0d cycles after the first acknowledgment on port 0, %s, y's members released %s port 2 delivered",
             what, held.size(), queued_fillers, env.gcmd_b_seen[0] - ack_freed,
             (b_side_queued >= 0) ? "with the RELEASE of y still queued" : "after the RELEASE of y left",
             y_early ? "before" : "after");

    expect_applied_first("CMD_REARM");
    foreach (old_members[i]) expect_outcome(old_members[i], OUT_ABORT_TIMEOUT, old_epoch, what);
    foreach (new_members[i]) expect_counted(new_members[i], old_epoch + 3'd1, what);

    // every RELEASE reaches its port in order, y's behind the side fillers
    drain_port();
    drain_side_port();
    expect_message(SIDE_PORT, FLIT_RELEASE, y, y_epoch, y_sense, y_result);
    env.wait_cycles(100);
    expect_inbox_empty(0, what);
    expect_inbox_empty(SIDE_PORT, what);
    expect_inbox_empty(PORT_PARENT, what);
    foreach (y_members[i]) env.await_outcome(0, y_members[i], 1'b1);
    env.check_group(0, y);

    env.arrive(0, BYSTANDER_MEMBER + 1, bystander, {$urandom, $urandom}, 1'b0, resp, BYSTANDER_TENANT);
    env.check(resp == AXI_OKAY, $sformatf("%s: second bystander member refused", what));
    env.await_outcome(0, BYSTANDER_MEMBER, 1'b0);
    env.await_outcome(0, BYSTANDER_MEMBER + 1, 1'b0);
    complete_episode(g, OP_ADD, tenant, old_members, new_members, new_whole, new_operand, old_epoch + 3'd1, what);
    env.check_group(0, g);
    expect_links_up();
  end
  $display("abort_fanout_other_group: the abort was held at CMD_REARM in %0d of %0d trials, answered with the RELEASE of y queued in %0d",
           reached, WAIT_TRIALS, later_held);
  env.check(reached == WAIT_TRIALS, "a trial wrote CMD_REARM with nothing held in the fan-out");
  env.check(later_held == WAIT_TRIALS, "a trial answered CMD_REARM after the RELEASE of y had left");
  env.check_group(0, bystander);
  foreach (jam_fillers[k]) env.check_group(0, jam_fillers[k]);
  foreach (side_fillers[k]) env.check_group(0, side_fillers[k]);
  env.check_wakes(0);
endtask
