// helpers
task automatic clear_seen();
  seen_dec.delete();
  seen_dj.delete();
  seen_up.delete();
  seen_cmd.delete();
  seen_stale = 0;
  seen_proto = 0;
  seen_timeout = 0;
  seen_mark = 0;
  seen_fold.delete();
  fold_outputs = 0;
  fold_cancels = 0;
endtask

task automatic reset_dut();
  @(negedge clk_i);
  rst_raw_n = 1'b0;
  model = new();
  arr_q.delete();
  foreach (rx_q[p]) rx_q[p].delete();
  sweep_q.delete();
  cmd_q.delete();
  grant_q.delete();
  grant_parent_q.delete();
  grant_item_q.delete();
  foreach (claim_decision[p]) begin
    claim_decision[p] = 0;
    rx_hold_until[p]  = 0;
  end
  early_pct = 0;
  kill_pct = 0;
  early_commits = 0;
  early_kills = 0;
  replays = 0;
  pend_q.delete();
  delayed_q.delete();
  exp_dec.delete();
  exp_dec_at.delete();
  exp_mark.delete();
  exp_mark_at.delete();
  exp_up.delete();
  exp_up_at.delete();
  exp_dj.delete();
  exp_dj_at.delete();
  exp_cmd.delete();
  exp_cmd_at.delete();
  exp_stale_at.delete();
  exp_proto_at.delete();
  exp_timeout_at.delete();
  exp_fold.delete();
  exp_fold_at.delete();
  foreach (ctx[c]) ctx[c].valid = 0;
  fold_delay = 6;
  dj_queue.delete();
  child_busy.delete();
  clear_seen();
  check_budget = 0;
  check_next = 0;
  up_count = REPLAY_DEPTH;
  up_drain_pct = 100;
  dj_drain_pct = 100;
  auto_parent = 0;
  parent_abort_pct = 0;
  tag_next = 0;
  foreach (group_op[g]) group_op[g] = OP_NONE;
  route = 1'b0;
  link_active = '1;
  port_fault = '0;
  timeouts = {12'd400, 12'd12, 12'd5};
  grants = 0;
  arrival_grants = 0;
  parent_run = 0;
  max_parent_run = 0;
  track_gaps = 0;
  foreach (member_pending[m]) begin
    member_pending[m] = 0;
    member_counted[m] = 0;
  end
  repeat (4) @(negedge clk_i);
  rst_raw_n = 1'b1;
endtask

// queued requests are dropped at a clock edge, after that edge's pops
task automatic flush_sources();
  flush_request = 1;
  @(negedge clk_i);
endtask

task automatic wait_init();
  while (!init_done) @(negedge clk_i);
endtask

function automatic bit sources_empty();
  bit empty = arr_q.size() == 0 && cmd_q.size() == 0 && sweep_q.size() == 0 &&
        delayed_q.size() == 0 && grant_q.size() == 0 && pend_q.size() == 0;
  foreach (rx_q[p]) empty &= rx_q[p].size() == 0;
  return empty;
endfunction

// every source drained and every expected output seen
task automatic wait_idle();
  int quiet = 0;
  while (quiet < 8) begin
    @(negedge clk_i);
    if (sources_empty() && exp_dec.size() == 0 && exp_up.size() == 0 && exp_dj.size() == 0 &&
          exp_cmd.size() == 0 && exp_mark.size() == 0 && exp_stale_at.size() == 0 &&
          exp_proto_at.size() == 0 && exp_timeout_at.size() == 0 && exp_fold.size() == 0 &&
          !fold_busy())
      quiet++;
    else quiet = 0;
  end
endtask

function automatic bit fold_busy();
  foreach (ctx[c]) if (ctx[c].valid) return 1;
  return 0;
endfunction

task automatic send_cmd(int group, cmd_e cmd, gcfg_t cfg = '0);
  tb_event_t e = '0;
  if (cmd == CMD_WRITE) group_op[group] = cfg.op;
  e.kind  = EV_CMD;
  e.group = GROUP_W'(group);
  e.cmd   = cmd;
  e.cfg   = cfg;
  cmd_q.push_back(e);
endtask

function automatic gcfg_t make_cfg(logic [NUM_MEMBERS-1:0] members,
                                   logic [NUM_CHILDREN-1:0] children, bit root, op_e op,
                                   logic [TENANT_W-1:0] tenant, logic [TIMEOUT_SEL_W-1:0] sel);
  gcfg_t cfg = '0;
  cfg.member_mask = members;
  cfg.child_mask = children;
  cfg.root = root;
  cfg.op = op;
  cfg.tenant = tenant;
  cfg.timeout_sel = sel;
  return cfg;
endfunction

function automatic gcfg_t epoch_cfg(int epoch, bit sense);
  gcfg_t cfg = '0;
  cfg.epoch = EPOCH_W'(epoch);
  cfg.sense = sense;
  return cfg;
endfunction

task automatic configure(int group, logic [NUM_MEMBERS-1:0] members,
                         logic [NUM_CHILDREN-1:0] children, bit root, op_e op,
                         logic [TENANT_W-1:0] tenant = 4'd3, logic [TIMEOUT_SEL_W-1:0] sel = 0);
  send_cmd(group, CMD_WRITE, make_cfg(members, children, root, op, tenant, sel));
  send_cmd(group, CMD_ENABLE);
endtask

task automatic arrive(int group, int member, logic [DATA_W-1:0] operand,
                      logic [TENANT_W-1:0] tenant = 4'd3);
  tb_event_t e = '0;
  e.kind = EV_ARRIVE;
  e.group = GROUP_W'(group);
  e.arrival.member = MEMBER_IDX_W'(member);
  e.arrival.tenant = tenant;
  e.arrival.tag = ARR_TAG_W'(tag_next);
  e.arrival.operand = operand;
  tag_next++;
  arr_q.push_back(e);
  if (member < NUM_MEMBERS) member_pending[member] = 1;
endtask

// a flit carries the group's operator unless the test gives another
task automatic send_msg(int port, flit_type_e ftype, int group, int epoch, bit sense,
                        logic [DATA_W-1:0] operand = '0, int op = -1);
  msg_t m = '0;
  m.op      = (op < 0) ? group_op[group % NUM_GROUPS] : op_e'(op);
  m.ftype   = ftype;
  m.group   = FLIT_GROUP_W'(group);
  m.epoch   = EPOCH_W'(epoch);
  m.sense   = sense;
  m.operand = operand;
  rx_q[port].push_back(plan_item(m, random_plan()));
endtask

// a message the link offers on its header, with the decision it will take
task automatic send_early(int port, rx_plan_e plan, flit_type_e ftype, int group, int epoch,
                          bit sense, logic [DATA_W-1:0] operand = '0, int op = -1);
  msg_t m = '0;
  m.op      = (op < 0) ? group_op[group % NUM_GROUPS] : op_e'(op);
  m.ftype   = ftype;
  m.group   = FLIT_GROUP_W'(group);
  m.epoch   = EPOCH_W'(epoch);
  m.sense   = sense;
  m.operand = operand;
  rx_q[port].push_back(plan_item(m, plan));
endtask

// every up, down and fold slot is back once the engine is idle
task automatic expect_slots_free();
  expect_true(u_sched.up_resv_q == '0, "up-job slots still reserved");
  expect_true(u_sched.dj_resv_q == '0, "down-job slots still reserved");
  expect_true(u_sched.item_resv == '0 && u_sched.done_resv == '0, "fold slots still reserved");
endtask

task automatic expect_true(bit condition, string what);
  if (!condition) $fatal(1, "%s: %s", test_name, what);
endtask

task automatic finish_test();
  check_budget = 0;
  auto_parent  = 0;
  wait_idle();
  expect_slots_free();
  $display("  %s done at cycle %0d", test_name, cycle);
endtask

// after reset the table reads DISABLED everywhere, and held requests wait for the sweep
task automatic test_init();
  longint released;
  test_name = "init";
  reset_dut();
  released = cycle;
  arrive(1, 0, 64'd1);
  send_cmd(2, CMD_READ);
  send_msg(0, FLIT_ARRIVE, 3, 0, 0);
  check_budget = 1;
  while (!init_done) begin
    @(negedge clk_i);
    expect_true(!ev_valid, "event granted during the init sweep");
  end
  expect_true(cycle - released <= NUM_GROUPS + 8, "init sweep too slow");
  expect_true(cycle - released >= NUM_GROUPS, "init sweep too fast");
  for (int g = 0; g < NUM_GROUPS; g++) send_cmd(g, CMD_READ);
  finish_test();
  expect_true(seen_dec.size() == 1 && seen_dec[0].outcome == OUT_REF_TENANT,
              "held arrival not refused on a disabled group");
  foreach (seen_cmd[i]) begin
    expect_true(seen_cmd[i].ok && seen_cmd[i].entry == '0, "entry not cleared by the sweep");
  end
endtask

// every command in the states it can meet
task automatic test_commands();
  gcfg_t cfg;
  bit expected_ok[$];
  int group = 5;
  test_name = "commands";
  reset_dut();
  wait_init();
  cfg = make_cfg(64'hF0, 4'b0011, 1, OP_ADD, 4'd2, 2'd1);

  // disabled
  send_cmd(group, CMD_READ);
  expected_ok.push_back(1);
  send_cmd(group, CMD_WRITE, cfg);
  expected_ok.push_back(1);
  cfg.epoch = 3;
  cfg.sense = 1;
  send_cmd(group, CMD_SET_EPOCH, cfg);
  expected_ok.push_back(1);
  send_cmd(group, CMD_REARM);
  expected_ok.push_back(0);
  send_cmd(group, CMD_REENABLE);
  expected_ok.push_back(0);
  send_cmd(group, CMD_QUIESCE);
  expected_ok.push_back(0);
  send_cmd(group, CMD_DISABLE);
  expected_ok.push_back(1);
  send_cmd(group, CMD_ENABLE);
  expected_ok.push_back(1);

  // active
  send_cmd(group, CMD_WRITE, cfg);
  expected_ok.push_back(0);
  send_cmd(group, CMD_SET_EPOCH, cfg);
  expected_ok.push_back(0);
  send_cmd(group, CMD_ENABLE);
  expected_ok.push_back(0);
  send_cmd(group, CMD_REARM);
  expected_ok.push_back(0);
  send_cmd(group, CMD_REENABLE);
  expected_ok.push_back(0);
  send_cmd(group, CMD_DISABLE);
  expected_ok.push_back(0);
  send_cmd(group, CMD_NOP);
  expected_ok.push_back(1);
  send_cmd(group, cmd_e'(4'hF));
  expected_ok.push_back(0);
  send_cmd(group, CMD_READ);
  expected_ok.push_back(1);
  wait_idle();

  // aborted, by a child abort of the current epoch
  send_msg(0, FLIT_ABORT, group, 3, 1);
  wait_idle();
  expect_true(
      seen_dj.size() == 1 && seen_dj[0].kind == DJ_ABORT &&
                seen_dj[0].child_ports == 4'b0010 && seen_dj[0].outcome == OUT_ABORT_REMOTE,
      "child abort did not go to the other child");
  send_cmd(group, CMD_ENABLE);
  expected_ok.push_back(0);
  send_cmd(group, CMD_REENABLE);
  expected_ok.push_back(0);
  cfg.op = OP_FADD;
  send_cmd(group, CMD_WRITE, cfg);
  expected_ok.push_back(FP32_EN);
  cfg.op = OP_HADD;
  send_cmd(group, CMD_WRITE, cfg);
  expected_ok.push_back(FP32_EN);
  cfg.op = op_e'(4'hF);
  send_cmd(group, CMD_WRITE, cfg);
  expected_ok.push_back(0);
  cfg.op = OP_FMAX;
  send_cmd(group, CMD_WRITE, cfg);
  expected_ok.push_back(FP32_EN);
  cfg.op = OP_XOR;
  cfg.member_mask = 64'h3;
  send_cmd(group, CMD_WRITE, cfg);
  expected_ok.push_back(1);
  cfg.epoch = 6;
  cfg.sense = 0;
  send_cmd(group, CMD_SET_EPOCH, cfg);
  expected_ok.push_back(1);
  send_cmd(group, CMD_REARM);
  expected_ok.push_back(1);
  send_cmd(group, CMD_READ);
  expected_ok.push_back(1);
  wait_idle();
  expect_true(
      seen_cmd[seen_cmd.size()-1].entry.counter == 4 &&
                seen_cmd[seen_cmd.size()-1].entry.epoch == 6 &&
                seen_cmd[seen_cmd.size()-1].entry.state == GS_ACTIVE,
      "rearm did not reload two members and two children");

  // aborted again, then disabled and enabled
  send_msg(1, FLIT_ABORT, group, 6, 0);
  wait_idle();
  send_cmd(group, CMD_DISABLE);
  expected_ok.push_back(1);
  send_cmd(group, CMD_REARM);
  expected_ok.push_back(0);
  send_cmd(group, CMD_DISABLE);
  expected_ok.push_back(1);
  send_cmd(group, CMD_ENABLE);
  expected_ok.push_back(1);
  finish_test();

  expect_true(seen_cmd.size() == expected_ok.size(), "command count");
  foreach (expected_ok[i]) begin
    if (seen_cmd[i].ok != expected_ok[i])
      $fatal(
          1,
          "%s: command %0d answered %0d, expected %0d",
          test_name,
          i,
          seen_cmd[i].ok,
          expected_ok[i]
      );
  end
endtask

// four arrivals in consecutive slots on one group are all counted
task automatic test_back_to_back();
  longint s0[$];
  int group = 7;
  test_name = "back_to_back";
  reset_dut();
  wait_init();
  configure(group, 64'hF, 4'b0, 1, OP_ADD);
  wait_idle();
  for (int m = 0; m < 4; m++) arrive(group, m, 64'(m + 1));
  while (s0.size() < 4) begin
    @(negedge clk_i);
    if (ev_valid && ev.kind == EV_ARRIVE) s0.push_back(cycle);
  end
  finish_test();
  for (int i = 1; i < 4; i++)
    expect_true(s0[i] - s0[i-1] == 2, "arrivals not in back-to-back slots");
  expect_true(seen_dec.size() == 4, "decision count");
  foreach (seen_dec[i]) expect_true(seen_dec[i].counted, "arrival not counted");
  expect_true(seen_dj.size() == 1 && seen_dj[0].kind == DJ_RELEASE && seen_dj[0].result == 64'd10,
              "release missing or wrong sum");
endtask

// an arrival for episode n+1 reads the table the cycle that release n is written
task automatic test_next_episode();
  longint s0[$];
  int group = 9;
  test_name = "next_episode";
  reset_dut();
  wait_init();
  configure(group, 64'h3, 4'b0, 1, OP_ADD);
  wait_idle();
  clear_seen();
  arrive(group, 0, 64'd5);
  arrive(group, 1, 64'd6);
  arrive(group, 0, 64'd7);
  while (s0.size() < 3) begin
    @(negedge clk_i);
    if (ev_valid && ev.kind == EV_ARRIVE) s0.push_back(cycle);
  end
  send_cmd(group, CMD_READ);
  finish_test();
  expect_true(s0[2] - s0[1] == 2, "next-episode arrival not in the adjacent slot");
  expect_true(seen_dec[0].counted && seen_dec[1].counted && seen_dec[2].counted, "not counted");
  expect_true(seen_dec[1].sense == 0 && seen_dec[2].sense == 1, "episode sense");
  expect_true(seen_dj.size() == 1 && seen_dj[0].result == 64'd11, "release of episode n");
  expect_true(
      seen_cmd[0].entry.counter == 1 && seen_cmd[0].entry.acc == 64'd7 &&
                seen_cmd[0].entry.sense == 1,
      "episode n+1 state");
endtask

// a check and the completing arrival in adjacent slots, both orders
task automatic test_timeout_race();
  int group = 11;
  test_name = "timeout_race";
  reset_dut();
  wait_init();
  configure(group, 64'h3, 4'b0, 1, OP_ADD, 4'd3, 2'd1);
  wait_idle();

  // arrival first: completes, the check finds nothing
  arrive(group, 0, 64'd1);
  wait_idle();
  repeat (TICK_DIV * 8) @(negedge clk_i);
  check_next   = group;
  check_budget = 1;
  arrive(group, 1, 64'd2);
  finish_test();
  expect_true(seen_timeout == 0 && seen_dj.size() == 1 && seen_dj[0].kind == DJ_RELEASE,
              "arrival-first race");
  clear_seen();

  // check first: aborts, the arrival is refused
  arrive(group, 0, 64'd1);
  wait_idle();
  repeat (TICK_DIV * 8) @(negedge clk_i);
  check_next   = group;
  check_budget = 1;
  while (!check_pop) @(negedge clk_i);
  arrive(group, 1, 64'd2);
  finish_test();
  expect_true(
      seen_timeout == 1 && seen_dj.size() == 1 && seen_dj[0].kind == DJ_ABORT &&
                seen_dj[0].outcome == OUT_ABORT_TIMEOUT,
      "check-first race");
  expect_true(seen_dec.size() == 2 && seen_dec[1].outcome == OUT_REF_ABORTED,
              "refusal after abort");
endtask

// child protocol errors, stale epochs and aborts from children
task automatic test_child_errors();
  int group = 13;
  test_name = "child_errors";
  reset_dut();
  wait_init();
  configure(group, 64'h1, 4'b0011, 1, OP_MAX_U);
  wait_idle();
  send_msg(0, FLIT_ARRIVE, group, 0, 0, 64'd40);
  wait_idle();
  send_msg(0, FLIT_ARRIVE, group, 0, 0, 64'd41);
  send_msg(1, FLIT_ARRIVE, group, 0, 1, 64'd42);
  send_msg(1, FLIT_ARRIVE, group, 5, 0, 64'd43);
  send_msg(2, FLIT_ARRIVE, group, 0, 0, 64'd44);
  send_msg(PORT_PARENT, FLIT_ARRIVE, group, 0, 0, 64'd45);
  send_msg(1, FLIT_RELEASE, group, 0, 0, 64'd46);
  send_msg(1, FLIT_NULL, group, 0, 0, 64'd47);
  wait_idle();
  expect_true(seen_proto == 5 && seen_stale == 1, "protocol error and stale counts");
  expect_true(
      seen_dj.size() == 1 && seen_dj[0].kind == DJ_ABORT && !seen_dj[0].local_members &&
                seen_dj[0].child_ports == 4'b0100 && seen_dj[0].epoch == 0,
      "abort to the sender outside the map");
  send_msg(1, FLIT_ARRIVE, group, 0, 0, 64'd30);
  arrive(group, 0, 64'd50);
  wait_idle();
  expect_true(seen_dj.size() == 2 && seen_dj[1].kind == DJ_RELEASE && seen_dj[1].result == 64'd50,
              "release after both children and the member");

  // abort from child 0, then an arrive of the new epoch to the aborted group
  send_msg(0, FLIT_ABORT, group, 0, 1);
  wait_idle();
  expect_true(seen_dj.size() == 3 && seen_dj[2].child_ports == 4'b0010, "abort skips its sender");
  send_msg(1, FLIT_ARRIVE, group, 1, 0, 64'd1);
  send_cmd(group, CMD_READ);
  finish_test();
  expect_true(
      seen_dj.size() == 4 && seen_dj[3].child_ports == 4'b0011 &&
                seen_dj[3].epoch == 1 && seen_dj[3].outcome == OUT_ABORT_REMOTE,
      "arrive to an aborted group aborts every child");
  expect_true(
      seen_cmd[seen_cmd.size()-1].entry.epoch == 2 &&
                seen_cmd[seen_cmd.size()-1].entry.state == GS_ABORTED,
      "epoch after two aborts");
endtask

// a group below a parent: up arrive, release and abort from the parent
task automatic test_parent();
  int group = 15;
  test_name = "parent";
  reset_dut();
  wait_init();
  configure(group, 64'h3, 4'b0100, 0, OP_XOR, 4'd3, 2'd3);
  configure(16, 64'h4, 4'b0, 1, OP_ADD);
  wait_idle();
  arrive(group, 0, 64'hF0);
  arrive(group, 1, 64'h0F);
  send_msg(2, FLIT_ARRIVE, group, 0, 0, 64'h100);
  wait_idle();
  expect_true(
      seen_up.size() == 1 && seen_up[0].ftype == FLIT_ARRIVE && seen_up[0].operand == 64'h1FF,
      "subtree arrive to the parent");
  send_msg(PORT_PARENT, FLIT_RELEASE, group, 4, 0, 64'd9);
  send_msg(PORT_PARENT, FLIT_RELEASE, group, 0, 1, 64'd9);
  if (BACKUP_EN) send_msg(PORT_BACKUP, FLIT_RELEASE, group, 0, 0, 64'd9);
  send_msg(PORT_PARENT, FLIT_RELEASE, 16, 0, 0, 64'd9);
  send_msg(PORT_PARENT, FLIT_RELEASE, group, 0, 0, 64'h1234);
  wait_idle();
  expect_true(seen_stale == 1 && seen_proto == (BACKUP_EN ? 3 : 2), "parent release errors");
  expect_true(
      seen_dj.size() == 1 && seen_dj[0].kind == DJ_RELEASE && seen_dj[0].result == 64'h1234 &&
                seen_dj[0].child_ports == 4'b0100,
      "release from the parent");

  // parent abort goes only down
  arrive(group, 0, 64'd1);
  wait_idle();
  send_msg(PORT_PARENT, FLIT_ABORT, group, 0, 1);
  wait_idle();
  expect_true(
      seen_up.size() == 1 && seen_dj.size() == 2 && seen_dj[1].kind == DJ_ABORT &&
                seen_dj[1].child_ports == 4'b0100 && seen_dj[1].outcome == OUT_ABORT_REMOTE,
      "abort from the parent");
  send_cmd(group, CMD_REARM);
  send_msg(PORT_PARENT, FLIT_RELEASE, group, 1, 0, 64'd3);
  wait_idle();
  expect_true(seen_proto == (BACKUP_EN ? 4 : 3), "release before the subtree completed");

  // child abort goes up and to the other children
  send_msg(2, FLIT_ABORT, group, 1, 0);
  wait_idle();
  expect_true(
      seen_up.size() == 2 && seen_up[1].ftype == FLIT_ABORT && seen_up[1].epoch == 1 &&
                seen_dj[2].child_ports == 4'b0000,
      "child abort forwarded up");
  send_cmd(group, CMD_REARM);
  wait_idle();

  // parent link down: the completion cannot go up, so the group aborts with cause LINK
  link_active[PORT_PARENT] = 1'b0;
  arrive(group, 0, 64'd1);
  arrive(group, 1, 64'd1);
  send_msg(2, FLIT_ARRIVE, group, 2, 0, 64'd1);
  wait_idle();
  expect_true(seen_up.size() == 2, "up message sent to a link that is down");
  expect_true(
      seen_dj.size() == 4 && seen_dj[3].kind == DJ_ABORT && seen_dj[3].epoch == 2 &&
                seen_dj[3].child_ports == 4'b0100 && seen_dj[3].outcome == OUT_ABORT_LINK &&
                seen_dj[3].local_members,
      "completion towards a link that is down aborts");
  link_active[PORT_PARENT] = 1'b1;
  send_msg(PORT_PARENT, FLIT_RELEASE, group, 2, 0, 64'd5);
  wait_idle();
  expect_true(seen_stale == 2, "release of the aborted episode is stale");
  send_cmd(group, CMD_REARM);
  wait_idle();

  // backup route
  if (BACKUP_EN) begin
    route = 1'b1;
    arrive(group, 0, 64'd2);
    arrive(group, 1, 64'd2);
    send_msg(2, FLIT_ARRIVE, group, 3, 0, 64'd2);
    wait_idle();
    send_msg(PORT_PARENT, FLIT_RELEASE, group, 3, 0, 64'd7);
    send_msg(PORT_BACKUP, FLIT_RELEASE, group, 3, 0, 64'd8);
    wait_idle();
    expect_true(seen_dj[seen_dj.size()-1].result == 64'd8, "release over the backup route");
    route = 1'b0;
  end
  finish_test();
endtask

// NULL holds only for decided messages and for events that may complete their group
int parent_hold_cycles;
int child_hold_cycles;

always @(negedge clk_i) begin
  if (rst_ni && parent_hold) parent_hold_cycles++;
  if (rst_ni && child_hold != '0) child_hold_cycles++;
end

task automatic test_null_hold();
  int group = 40;
  int root = 41;
  entry_t e;
  test_name = "null_hold";
  reset_dut();
  wait_init();
  configure(group, 64'h7, 4'b0000, 0, OP_ADD, 4'd3, 2'd3);
  configure(root, 64'h18, 4'b0011, 1, OP_ADD, 4'd3, 2'd3);
  wait_idle();
  clear_seen();

  // timeout checks in every idle slot hold nothing
  parent_hold_cycles = 0;
  child_hold_cycles = 0;
  check_budget = 200;
  while (check_budget != 0) @(negedge clk_i);
  wait_idle();
  expect_true(parent_hold_cycles == 0 && child_hold_cycles == 0, "timeout checks hold a port");

  // arrivals that cannot complete hold at most until their count is read
  arrive(group, 0, 64'd1);
  wait_idle();
  arrive(group, 1, 64'd2);
  wait_idle();
  expect_true(parent_hold_cycles == 1 && child_hold_cycles == 1,
              "arrivals that cannot complete hold past s0");

  // the completing arrival holds the parent from s0 until its ARRIVE leaves
  parent_hold_cycles = 0;
  child_hold_cycles = 0;
  arrive(group, 2, 64'd3);
  wait_idle();
  expect_true(seen_up.size() == 1 && seen_up[0].ftype == FLIT_ARRIVE, "ARRIVE missing");
  expect_true(parent_hold_cycles == 4, $sformatf(
              "completing arrival held the parent for %0d cycles", parent_hold_cycles));

  // a RELEASE from the parent holds its children, and an open root arrival holds nothing
  e = model.get(group);
  send_msg(PORT_PARENT, FLIT_RELEASE, group, e.epoch, e.sense, 64'd6);
  wait_idle();
  arrive(root, 3, 64'd1);
  wait_idle();
  parent_hold_cycles = 0;
  child_hold_cycles = 0;
  arrive(root, 4, 64'd1);
  wait_idle();
  send_msg(0, FLIT_ARRIVE, root, 0, 0, 64'd1);
  wait_idle();
  expect_true(parent_hold_cycles == 0 && child_hold_cycles == 0,
              "open arrivals at a root hold a port");

  // the last child completes the root and holds its children until the release job
  child_hold_cycles = 0;
  send_msg(1, FLIT_ARRIVE, root, 0, 0, 64'd1);
  wait_idle();
  expect_true(seen_dj.size() == 2 && seen_dj[1].kind == DJ_RELEASE && seen_dj[1].group == root,
              "root release missing");
  expect_true(child_hold_cycles == 4, $sformatf(
              "completing ARRIVE held the children for %0d cycles", child_hold_cycles));

  // an expired check holds from its decision
  arrive(group, 0, 64'd1);
  wait_idle();
  parent_hold_cycles = 0;
  repeat (TICK_DIV * 500) @(negedge clk_i);
  check_next   = group;
  check_budget = 1;
  wait_idle();
  expect_true(seen_timeout == 1 && parent_hold_cycles == 2, $sformatf(
              "expired check held the parent for %0d cycles", parent_hold_cycles));
  finish_test();
endtask

// a non-root completion while the parent route is not ACTIVE aborts with cause LINK
task automatic test_parent_down();
  int completions;
  test_name = "parent_down";
  reset_dut();
  wait_init();
  configure(20, 64'h3, 4'b0101, 0, OP_ADD, 4'd3, 2'd3);
  configure(21, 64'h30, 4'b0000, 0, OP_FADD);
  configure(22, 64'hC0, 4'b0001, 1, OP_ADD);
  wait_idle();
  clear_seen();
  link_active[PORT_PARENT] = 1'b0;
  if (BACKUP_EN) link_active[PORT_BACKUP] = 1'b1;

  // the last source is a child, which gets the ABORT too
  arrive(20, 0, 64'd1);
  arrive(20, 1, 64'd2);
  send_msg(2, FLIT_ARRIVE, 20, 0, 0, 64'd3);
  wait_idle();
  send_msg(0, FLIT_ARRIVE, 20, 0, 0, 64'd4);
  wait_idle();
  expect_true(seen_up.size() == 0, "up message towards a port that is not ACTIVE");
  expect_true(
      seen_dj.size() == 1 && seen_dj[0].kind == DJ_ABORT && seen_dj[0].group == 20 &&
                seen_dj[0].epoch == 0 && seen_dj[0].child_ports == 4'b0101 &&
                seen_dj[0].outcome == OUT_ABORT_LINK && seen_dj[0].local_members,
      "child completion aborts");
  expect_true(seen_dec.size() == 2 && seen_dec[0].counted && seen_dec[1].counted,
              "members counted before the abort");
  expect_true(model.get(20).state == GS_ABORTED && model.get(20).epoch == 1 &&
                  !model.get(20).armed, "group aborted with its deadline stopped");

  // an FADD completion aborts before the fold, with no completion job
  if (FP32_EN) begin
    clear_seen();
    arrive(21, 4, 64'h3F80_0000);
    arrive(21, 5, 64'h4000_0000);
    wait_idle();
    completions = 0;
    foreach (seen_fold[i]) completions += seen_fold[i].complete;
    expect_true(completions == 0 && seen_fold.size() == 1 && seen_fold[0].count,
                "fold jobs of an FADD completion that cannot go up");
    expect_true(
        seen_dj.size() == 1 && seen_dj[0].kind == DJ_ABORT && seen_dj[0].group == 21 &&
                  seen_dj[0].outcome == OUT_ABORT_LINK && seen_up.size() == 0,
        "FADD completion aborts");
  end

  // a root group and an open episode are not affected
  clear_seen();
  arrive(22, 6, 64'd5);
  send_msg(0, FLIT_ARRIVE, 22, 0, 0, 64'd6);
  arrive(22, 7, 64'd7);
  wait_idle();
  expect_true(seen_dj.size() == 1 && seen_dj[0].kind == DJ_RELEASE && seen_dj[0].result == 64'd18,
              "root release with the parent down");

  // once the port is ACTIVE again the re-armed group sends its ARRIVE
  link_active[PORT_PARENT] = 1'b1;
  clear_seen();
  send_cmd(20, CMD_REARM);
  wait_idle();
  arrive(20, 0, 64'd1);
  arrive(20, 1, 64'd2);
  send_msg(2, FLIT_ARRIVE, 20, 1, 0, 64'd3);
  send_msg(0, FLIT_ARRIVE, 20, 1, 0, 64'd4);
  wait_idle();
  expect_true(
      seen_up.size() == 1 && seen_up[0].ftype == FLIT_ARRIVE && seen_up[0].operand == 64'd10 &&
                seen_dj.size() == 0, "ARRIVE after the re-arm");
  finish_test();
endtask

// link-fault sweep and events on groups that use a faulted port
task automatic test_sweep_fault();
  test_name = "sweep_fault";
  reset_dut();
  wait_init();
  configure(20, 64'h3, 4'b0010, 1, OP_ADD);
  configure(21, 64'h3, 4'b0100, 1, OP_ADD);
  configure(22, 64'h3, 4'b0000, 0, OP_ADD);
  send_cmd(23, CMD_WRITE, make_cfg(64'h3, 4'b0010, 1, OP_ADD, 4'd3, 2'd0));
  configure(24, 64'h3, 4'b0010, 1, OP_ADD);
  wait_idle();
  send_msg(1, FLIT_ABORT, 24, 0, 0);
  arrive(20, 0, 64'd1);
  wait_idle();
  clear_seen();

  port_fault[1] = 1'b1;
  for (int g = 19; g <= 25; g++) sweep_q.push_back(GROUP_W'(g));
  wait_idle();
  expect_true(
      seen_dj.size() == 1 && seen_dj[0].group == 20 && seen_dj[0].outcome == OUT_ABORT_LINK &&
                seen_mark == 1,
      "sweep aborts only the open group on the faulted port");
  arrive(21, 0, 64'd1);
  wait_idle();
  expect_true(seen_dec[0].counted, "arrival to a group off the faulted port");

  port_fault[PORT_PARENT] = 1'b1;
  arrive(22, 0, 64'd1);
  wait_idle();
  expect_true(
      seen_dec[1].outcome == OUT_REF_ABORTED && seen_dj.size() == 2 &&
                seen_dj[1].outcome == OUT_ABORT_LINK && seen_up.size() == 1 &&
                seen_up[0].ftype == FLIT_ABORT,
      "arrival to a group on a faulted parent");
  port_fault = '0;
  send_cmd(22, CMD_REARM);
  wait_idle();
  port_fault[2] = 1'b1;
  check_next = 21;
  check_budget = 1;
  wait_idle();
  expect_true(seen_dj.size() == 3 && seen_dj[2].group == 21 && seen_dj[2].outcome == OUT_ABORT_LINK,
              "check on a group with a faulted child");
  port_fault = '0;
  finish_test();
endtask

// any arrival to an ACTIVE group on a faulted port aborts the group before it is refused or counted
task automatic test_fault_arrival();
  int fadd = 50;
  test_name = "fault_arrival";
  reset_dut();
  wait_init();
  configure(30, 64'h3, 4'b0010, 1, OP_ADD);
  configure(31, 64'h3, 4'b0000, 0, OP_ADD);
  configure(32, 64'h3, 4'b0010, 1, OP_ADD);
  configure(33, 64'h3, 4'b0100, 1, OP_ADD);
  configure(34, 64'h3, 4'b0010, 1, OP_ADD);
  wait_idle();
  clear_seen();

  // refused for its member or tenant, and the group still aborts
  port_fault[1] = 1'b1;
  arrive(30, 5, 64'd1);
  wait_idle();
  expect_true(
      seen_dec.size() == 1 && seen_dec[0].outcome == OUT_REF_MEMBER && seen_dj.size() == 1 &&
                seen_dj[0].group == 30 && seen_dj[0].kind == DJ_ABORT &&
                seen_dj[0].outcome == OUT_ABORT_LINK && seen_mark == 1 &&
                model.get(30).state == GS_ABORTED && model.get(30).cause == CAUSE_LINK,
      "non-member arrival to a group on a faulted child");
  port_fault[PORT_PARENT] = 1'b1;
  arrive(31, 0, 64'd1, 4'd7);
  wait_idle();
  expect_true(
      seen_dec.size() == 2 && seen_dec[1].outcome == OUT_REF_TENANT && seen_dj.size() == 2 &&
                seen_dj[1].group == 31 && seen_dj[1].outcome == OUT_ABORT_LINK &&
                seen_up.size() == 1 && seen_up[0].ftype == FLIT_ABORT && seen_mark == 2,
      "arrival of another tenant to a group on a faulted parent");

  // a member is refused as aborted
  arrive(32, 1, 64'd1);
  wait_idle();
  expect_true(
      seen_dec.size() == 3 && seen_dec[2].outcome == OUT_REF_ABORTED && seen_dj.size() == 3 &&
                seen_dj[2].group == 32 && seen_dj[2].outcome == OUT_ABORT_LINK && seen_mark == 3,
      "member arrival to a group on a faulted child");

  // off the faulted ports, or already aborted, nothing more happens
  arrive(33, 5, 64'd1);
  arrive(30, 5, 64'd1);
  wait_idle();
  expect_true(
      seen_dec.size() == 5 && seen_dec[3].outcome == OUT_REF_MEMBER &&
                seen_dec[4].outcome == OUT_REF_MEMBER && seen_dj.size() == 3 && seen_mark == 3 &&
                model.get(33).state == GS_ACTIVE,
      "non-member arrival to a group off the faulted ports or already aborted");
  port_fault = '0;

  // an integer group is not held, so the abort follows its release in the next slot
  clear_seen();
  arrive(34, 0, 64'd1);
  send_msg(1, FLIT_ARRIVE, 34, 0, 0, 64'd2);
  wait_idle();
  watch(34);
  arrive(34, 1, 64'd3);
  arrive(34, 5, 64'd4);
  while (group_s0.size() == 0) @(negedge clk_i);
  while (cycle < group_s0[0] + 3) @(negedge clk_i);
  port_fault[1] = 1'b1;
  wait_idle();
  port_fault = '0;
  expect_true(group_s0.size() == 2 && group_s0[1] - group_s0[0] == 2,
              "integer non-member arrival not granted in the next slot");
  expect_true(
      seen_dj.size() == 2 && seen_dj[0].kind == DJ_RELEASE && seen_dj[0].result == 64'd6 &&
                seen_dj[1].kind == DJ_ABORT && seen_dj[1].outcome == OUT_ABORT_LINK &&
                seen_dj[1].epoch == 0 && seen_dj[1].sense == 1,
      "integer release and the abort by the non-member");
  watch(-1);

  // An FADD non-member arrival right behind the completing arrival waits for the sum, and aborts
  // the next episode. The fault comes after the completing arrival has read its port map.
  if (FP32_EN) begin
    configure(fadd, 64'h3, 4'b0001, 1, OP_FADD);
    wait_idle();
    clear_seen();
    send_msg(0, FLIT_ARRIVE, fadd, 0, 0, 64'h3F80_0000);
    arrive(fadd, 0, 64'h3F80_0000);
    wait_idle();
    watch(fadd);
    arrive(fadd, 1, 64'h4000_0000);
    arrive(fadd, 5, 64'h4040_0000);
    while (group_s0.size() == 0) @(negedge clk_i);
    while (cycle < group_s0[0] + 3) @(negedge clk_i);
    port_fault[0] = 1'b1;
    wait_idle();
    port_fault = '0;
    expect_true(group_s0.size() == 2 && group_s0[1] > fold_free_cycle[fadd],
                "FADD non-member arrival granted before the sum left");
    expect_true(
        fold_outputs == 1 && fold_cancels == 0 && seen_mark == 1 && seen_dec.size() == 3 &&
                    seen_dec[2].outcome == OUT_REF_MEMBER && seen_dj.size() == 1 &&
                    seen_dj[0].kind == DJ_ABORT && seen_dj[0].outcome == OUT_ABORT_LINK &&
                    seen_dj[0].sense == 1 && model.get(fadd).state == GS_ABORTED,
        "FADD release and the abort by the non-member");
    watch(-1);
  end
  finish_test();
endtask

// parent traffic saturated: every other source still gets slots
task automatic test_starvation();
  longint bound;
  test_name = "starvation";
  reset_dut();
  wait_init();
  dj_drain_pct = 100;
  for (int i = 0; i < NUM_RR_SOURCES; i++) begin
    last_grant_slot[i] = 0;
    max_gap[i] = 0;
  end
  track_gaps = 1;
  check_budget = -1;
  last_check_cycle = cycle;
  max_check_gap = 0;
  repeat (6000) begin
    @(negedge clk_i);
    while (rx_q[PORT_PARENT].size() < 4) send_msg(PORT_PARENT, FLIT_RELEASE, 0, 5, 0);
    if (BACKUP_EN) while (rx_q[PORT_BACKUP].size() < 4) send_msg(PORT_BACKUP, FLIT_ABORT, 1, 6, 0);
    while (arr_q.size() < 2) arrive(2, 63 % NUM_MEMBERS, 64'd0, 4'd0);
    for (int c = 0; c < NUM_CHILDREN; c++)
    while (rx_q[c].size() < 2) send_msg(c, FLIT_ARRIVE, 3, 7, 0);
    while (sweep_q.size() < 2) sweep_q.push_back(GROUP_W'(4));
    while (cmd_q.size() < 2) send_cmd(5, CMD_READ);
  end
  track_gaps   = 0;
  check_budget = 0;
  flush_sources();
  finish_test();
  bound = NUM_RR_SOURCES * (PARENT_BURST + 1) + 2;
  for (int i = 0; i < NUM_RR_SOURCES; i++) begin
    $display("  source %0d longest wait %0d grants (bound %0d)", i, max_gap[i], bound);
    expect_true(max_gap[i] > 0 && max_gap[i] <= bound, "source starved");
  end
  $display("  longest parent run %0d, longest check gap %0d cycles", max_parent_run, max_check_gap);
  expect_true(max_parent_run == PARENT_BURST, "parent run not cut after the burst");
  expect_true(max_check_gap <= SCAN_GAP_MAX, "check not forced in time");
endtask

// 8 root groups of 8 members, arrivals always waiting
task automatic test_throughput();
  longint start_cycle;
  longint start_arrivals;
  real rate;
  int groups = NUM_MEMBERS / 8;
  test_name = "throughput";
  reset_dut();
  wait_init();
  for (int g = 0; g < groups; g++) configure(g, 64'hFF << (8 * g), 4'b0, 1, OP_ADD);
  wait_idle();
  check_budget = -1;
  start_cycle = 0;
  start_arrivals = 0;
  for (int i = 0; i < 24000; i++) begin
    int order[NUM_MEMBERS];
    @(negedge clk_i);
    if (i == 2000) begin
      start_cycle = cycle;
      start_arrivals = arrival_grants;
    end
    foreach (order[m]) order[m] = m;
    order.shuffle();
    foreach (order[k]) begin
      int m = order[k];
      if (!member_pending[m]) arrive(m / 8, m, {$urandom, $urandom});
    end
  end
  rate = real'(arrival_grants - start_arrivals) / real'(cycle - start_cycle);
  flush_sources();
  finish_test();
  $display("  throughput %0.3f arrivals per cycle", rate);
  expect_true(rate >= 0.45, "throughput below 0.45 arrivals per cycle");
endtask

// random traffic on a mix of root and non-root groups
// with_fold 1 adds FADD groups, and 2 groups of every fold format
task automatic test_random(int cycles, int with_fold = 0);
  int group_ids[$];
  int releases = 0;
  int counted = 0;
  int owner[NUM_MEMBERS];
  test_name = (with_fold == 2) ? "random_fold" : (with_fold == 1) ? "random_fadd" : "random";
  reset_dut();
  wait_init();
  auto_parent = 1;
  parent_abort_pct = 10;
  early_pct = 30;
  kill_pct = 40;
  up_drain_pct = 40;
  dj_drain_pct = 60;
  timeouts = {12'd300, 12'd120, 12'd60};

  // members mostly in one group each, so groups do not block each other
  foreach (owner[m]) owner[m] = $urandom_range(99) < 85 ? $urandom_range(11) : -1;
  for (int i = 0; i < 12; i++) begin
    int g;
    logic [NUM_MEMBERS-1:0] members;
    logic [NUM_CHILDREN-1:0] children;
    op_e op;
    do g = $urandom_range(NUM_GROUPS - 1); while (g inside {group_ids});
    group_ids.push_back(g);
    members = '0;
    for (int m = 0; m < NUM_MEMBERS; m++) members[m] = owner[m] == i;
    children = NUM_CHILDREN'($urandom);
    op = op_e'($urandom_range(int'(OP_XOR)));
    if (FP32_EN && $urandom_range(4) == 0) op = OP_FMAX;
    if (FP32_EN && with_fold == 1 && $urandom_range(1) == 0) op = OP_FADD;
    if (FP32_EN && with_fold == 2 && $urandom_range(1) == 0) begin
      op_e fold_ops[3] = '{OP_FADD, OP_BADD, OP_HADD};
      op = fold_ops[$urandom_range(2)];
    end
    begin
      gcfg_t epoch_cfg = '0;
      epoch_cfg.epoch = EPOCH_W'($urandom);
      epoch_cfg.sense = 1'($urandom);
      send_cmd(g, CMD_SET_EPOCH, epoch_cfg);
    end
    configure(g, members, children, i < 8, op, TENANT_W'(i), TIMEOUT_SEL_W'($urandom_range(1, 3)));
    for (int c = 0; c < NUM_CHILDREN; c++) child_busy[g][c] = 0;
  end
  wait_idle();
  check_budget = -1;

  for (int i = 0; i < cycles; i++) begin
    @(negedge clk_i);

    // local arrivals, mostly from members of the group
    if ($urandom_range(99) < 30) begin
      int g = group_ids[$urandom_range(group_ids.size()-1)];
      entry_t e = model.get(g);
      int free[$];
      for (int m = 0; m < NUM_MEMBERS; m++) begin
        if (!member_pending[m] && (e.member_mask[m] || $urandom_range(19) == 0)) free.push_back(m);
      end
      if (free.size() != 0) begin
        arrive(g, free[$urandom_range(free.size()-1)], {$urandom, $urandom}, ($urandom_range(49
               ) == 0) ? 4'hF : e.tenant);
      end
    end

    // children send one arrive per episode, now and then a bad message
    if ($urandom_range(99) < 20) begin
      int g = group_ids[$urandom_range(group_ids.size()-1)];
      int c = $urandom_range(NUM_CHILDREN - 1);
      entry_t e = model.get(g);
      if ($urandom_range(99) < 4) begin
        send_msg(c, flit_type_e'($urandom_range(5)), g, $urandom_range(7), 1'($urandom), {
                 $urandom, $urandom}, $urandom_range(10));
      end else if (e.child_mask[c] && !child_busy[g][c] && e.state == GS_ACTIVE) begin
        send_msg(c, FLIT_ARRIVE, g, e.epoch, e.sense, {$urandom, $urandom}, e.op);
        child_busy[g][c] = 1;
      end
    end

    // stray parent messages
    if ($urandom_range(999) < 5) begin
      int g = group_ids[$urandom_range(group_ids.size()-1)];
      send_msg($urandom_range(PORT_PARENT, BACKUP_EN ? PORT_BACKUP : PORT_PARENT),
               flit_type_e'($urandom_range(3, 5)), g, $urandom_range(7), 1'($urandom));
    end

    // software: reads, re-arms and the odd command
    if ($urandom_range(99) < 6) begin
      int g = group_ids[$urandom_range(group_ids.size()-1)];
      entry_t e = model.get(g);
      if (e.state == GS_ABORTED) send_cmd(g, CMD_REARM);
      else if (e.state == GS_QUIESCING) send_cmd(g, CMD_QUIESCE);
      else if (e.state == GS_QUIESCED) send_cmd(g, CMD_REENABLE);
      else send_cmd(g, CMD_READ);
    end
    if ($urandom_range(999) < 3) begin
      int g = group_ids[$urandom_range(group_ids.size()-1)];
      gcfg_t any_cfg = '0;
      any_cfg.member_mask = NUM_MEMBERS'({$urandom, $urandom});
      any_cfg.child_mask = NUM_CHILDREN'($urandom);
      any_cfg.op = op_e'($urandom_range(10));
      any_cfg.tenant = model.get(g).tenant;
      any_cfg.timeout_sel = 2'd3;
      any_cfg.epoch = EPOCH_W'($urandom);
      send_cmd(g, cmd_e'($urandom_range(8)), any_cfg);
    end
  end
  auto_parent = 0;
  finish_test();
  foreach (group_ids[i]) send_cmd(group_ids[i], CMD_READ);
  finish_test();
  foreach (seen_dj[i]) if (seen_dj[i].kind == DJ_RELEASE) releases++;
  foreach (seen_dec[i]) if (seen_dec[i].counted) counted++;
  $display("  %0d grants, %0d decisions (%0d counted), %0d down jobs (%0d releases)", grants,
           seen_dec.size(), counted, seen_dj.size(), releases);
  $display("  %0d up messages, %0d stale, %0d protocol errors, %0d timeouts", seen_up.size(),
           seen_stale, seen_proto, seen_timeout);
  $display("  %0d early messages committed, %0d killed and sent again", early_commits,
           early_kills);
  expect_true(releases > 0 && seen_timeout > 0 && seen_stale > 0 && seen_proto > 0,
              "random run missed a case");
  expect_true(early_commits > 0 && early_kills > 0 && replays == early_kills,
              "random run missed an early case");
  if (with_fold != 0) begin
    int completions = 0;
    int formats[4] = '{default: 0};
    foreach (seen_fold[i]) begin
      completions += seen_fold[i].complete;
      formats[seen_fold[i].fmt] += seen_fold[i].complete;
    end
    $display("  %0d fold jobs, %0d completions (%0d FP32, %0d bfloat16, %0d binary16), %0d sums handed on",
             seen_fold.size(), completions, formats[FOLD_F32], formats[FOLD_BF16], formats[FOLD_F16],
             fold_outputs);
    expect_true(completions > 0, "random run completed no fold episode");
  end
endtask

// fold operators: fold jobs for members and the completion, parked child partials, holds and
// cancels
task automatic test_fold(op_e op);
  longint next_grant;
  entry_t e;
  int completions;
  test_name = fold_name(op);
  reset_dut();
  wait_init();
  configure(30, 64'hF, 4'b0011, 1, op);
  configure(31, 64'h30, 4'b0000, 0, op);
  configure(32, 64'hC0, 4'b0001, 1, op);
  wait_idle();
  clear_seen();

  // root: four members and two children in scheduler order
  for (int m = 0; m < 4; m++) arrive(30, m, {32'hDEAD_0000 + 32'(m), 32'h3F80_0000 + 32'(m)});
  send_msg(0, FLIT_ARRIVE, 30, 0, 0, 64'h4000_0000);
  send_msg(1, FLIT_ARRIVE, 30, 0, 0, 64'h4040_0000);
  wait_idle();
  completions = 0;
  foreach (seen_fold[i]) completions += seen_fold[i].complete;
  expect_true(completions == 1 && seen_fold.size() inside {4, 5}, "root fold jobs");
  expect_true(seen_dj.size() == 0 && seen_up.size() == 0, "engine output for a fold completion");
  expect_true(fold_outputs == 1, "fold output of the root episode");

  // the next episode waits while the sum is on the way out
  clear_seen();
  fold_delay = 40;
  for (int m = 0; m < 3; m++) arrive(30, m, 64'(m));
  send_msg(0, FLIT_ARRIVE, 30, 0, 1, 64'h4000_0000);
  send_msg(1, FLIT_ARRIVE, 30, 0, 1, 64'h4040_0000);
  arrive(30, 3, 64'h3);
  while (seen_fold.size() == 0 || !seen_fold[$].complete) @(negedge clk_i);
  arrive(30, 0, 64'h7);
  next_grant = 0;
  while (next_grant == 0) begin
    @(negedge clk_i);
    if (ev_valid && ev.kind == EV_ARRIVE && ev.group == 30) next_grant = cycle;
  end
  wait_idle();
  expect_true(next_grant > fold_free_cycle[30], "arrival granted before the sum left");
  expect_true(seen_dec.size() == 5 && seen_dec[4].counted && seen_dec[4].sense == 0,
              "next episode arrival");
  fold_delay = 6;

  // non-root: the fold sends the ARRIVE, the parent's release comes back through the engine
  clear_seen();
  arrive(31, 4, 64'h3F80_0000);
  arrive(31, 5, 64'h3F80_0000);
  wait_idle();
  expect_true(
      seen_fold.size() == 2 && seen_fold[1].complete && seen_fold[1].send && !seen_fold[1].root,
      "non-root completion");
  expect_true(fold_outputs == 1 && seen_up.size() == 0, "non-root ARRIVE from the fold");
  e = model.get(31);
  send_msg(PORT_PARENT, FLIT_RELEASE, 31, e.epoch, e.sense, 64'h4000_0000);
  wait_idle();
  expect_true(
      seen_dj.size() == 1 && seen_dj[0].kind == DJ_RELEASE && seen_dj[0].result == 64'h4000_0000,
      "release from the parent");

  // an abort marks the group, which cancels its open fold work
  clear_seen();
  arrive(32, 6, 64'h3F80_0000);
  wait_idle();
  send_msg(0, FLIT_ABORT, 32, 0, 0);
  wait_idle();
  expect_true(seen_mark == 1 && fold_outputs == 0, "cancel on abort");
  finish_test();
endtask

// quiesce of an open episode, of a complete subtree and refusals, with another group running
task automatic test_quiesce();
  entry_t e;
  int open_group = 40;
  int wait_group = 41;
  int busy_group = 42;
  int empty_group = 43;
  int idle_group = 44;
  test_name = "quiesce";
  reset_dut();
  wait_init();
  configure(open_group, 64'hF, 4'b0011, 1, OP_ADD, 4'd3, 2'd1);
  configure(wait_group, 64'h3, 4'b0100, 0, OP_ADD);
  configure(busy_group, 64'h300, 4'b0000, 1, OP_ADD);
  send_cmd(empty_group, CMD_WRITE, make_cfg('0, '0, 0, OP_OR, 4'd3, 2'd0));
  send_cmd(empty_group, CMD_SET_EPOCH, epoch_cfg(5, 1));
  send_cmd(empty_group, CMD_ENABLE);
  wait_idle();
  clear_seen();

  // open episode: aborted with cause RECONFIG while the other group releases
  arrive(open_group, 0, 64'd5);
  arrive(busy_group, 8, 64'd1);
  arrive(open_group, 1, 64'd6);
  arrive(busy_group, 9, 64'd2);
  wait_idle();
  send_cmd(open_group, CMD_QUIESCE);
  arrive(busy_group, 8, 64'd3);
  arrive(busy_group, 9, 64'd4);
  wait_idle();
  expect_true(seen_cmd.size() == 1 && seen_cmd[0].ok, "quiesce of an open episode refused");
  e = seen_cmd[0].entry;
  expect_true(
      e.state == GS_QUIESCING && e.cause == CAUSE_RECONFIG && e.epoch == 1 && !e.sense &&
                  e.counter == 6 && !e.armed,
      "entry after the quiesce");
  expect_true(seen_mark == 1, "queued arrivals not marked");
  expect_true(seen_up.size() == 0, "a root sent its abort up");
  begin
    int aborts = 0;
    int releases = 0;
    foreach (seen_dj[i]) begin
      if (seen_dj[i].group == GROUP_W'(open_group)) begin
        aborts++;
        expect_true(
            seen_dj[i].kind == DJ_ABORT && seen_dj[i].outcome == OUT_ABORT_RECONFIG &&
                        seen_dj[i].epoch == 0 && seen_dj[i].child_ports == 4'b0011 &&
                        seen_dj[i].local_members,
            "abort job of the quiesce");
      end else if (seen_dj[i].kind == DJ_RELEASE) begin
        releases++;
      end
    end
    expect_true(aborts == 1 && releases == 2, "down jobs during the quiesce");
  end

  // a quiescing group refuses arrivals and every command but the end of its drain
  clear_seen();
  arrive(open_group, 2, 64'd7);
  send_msg(0, FLIT_ARRIVE, open_group, 0, 0);
  send_cmd(open_group, CMD_WRITE, make_cfg(64'hF0, 4'b0001, 1, OP_MAX_U, 4'd3, 2'd0));
  send_cmd(open_group, CMD_SET_EPOCH, '0);
  send_cmd(open_group, CMD_DISABLE);
  send_cmd(open_group, CMD_REENABLE);
  send_cmd(open_group, CMD_REARM);
  wait_idle();
  expect_true(seen_dec.size() == 1 && seen_dec[0].outcome == OUT_REF_QUIESCED,
              "arrival to a quiescing group");
  expect_true(seen_stale == 1, "old-epoch arrive from a child not dropped");
  foreach (seen_cmd[i]) expect_true(!seen_cmd[i].ok, "command accepted while quiescing");

  // the drain ends, the group is rewritten and runs episodes with the new map
  clear_seen();
  send_cmd(open_group, CMD_QUIESCE);
  send_cmd(open_group, CMD_QUIESCE);
  send_cmd(open_group, CMD_WRITE, make_cfg(64'hF0, 4'b0001, 1, OP_MAX_U, 4'd3, 2'd0));
  send_cmd(open_group, CMD_SET_EPOCH, epoch_cfg(4, 0));
  send_cmd(open_group, CMD_REENABLE);
  send_cmd(open_group, CMD_READ);
  wait_idle();
  expect_true(seen_cmd.size() == 6, "command count");
  expect_true(seen_cmd[0].ok && seen_cmd[0].entry.state == GS_QUIESCED, "drain end");
  expect_true(!seen_cmd[1].ok, "quiesce of a quiesced group accepted");
  expect_true(seen_cmd[2].ok && seen_cmd[3].ok && seen_cmd[4].ok, "rewrite refused");
  e = seen_cmd[5].entry;
  expect_true(
      e.state == GS_ACTIVE && e.member_mask == 64'hF0 && e.child_mask == 4'b0001 &&
                  e.epoch == 4 && e.counter == 5,
      "entry after the re-enable");
  expect_true(seen_dj.size() == 0 && seen_up.size() == 0 && seen_mark == 0,
              "output from the end of the drain");
  clear_seen();
  arrive(open_group, 1, 64'd9);
  for (int m = 4; m < 8; m++) arrive(open_group, m, 64'(m * 3));
  send_msg(0, FLIT_ARRIVE, open_group, 4, 0, 64'd20);
  wait_idle();
  expect_true(seen_dec.size() == 5 && seen_dec[0].outcome == OUT_REF_MEMBER,
              "old member counted in the new map");
  expect_true(
      seen_dj.size() == 1 && seen_dj[0].kind == DJ_RELEASE && seen_dj[0].result == 64'd21 &&
                  seen_dj[0].epoch == 4 && seen_dj[0].child_ports == 4'b0001,
      "release with the new map");

  // complete subtree waiting for its release: refused and unchanged, then quiesced after it
  clear_seen();
  arrive(wait_group, 0, 64'd1);
  arrive(wait_group, 1, 64'd2);
  send_msg(2, FLIT_ARRIVE, wait_group, 0, 0, 64'd3);
  wait_idle();
  expect_true(seen_up.size() == 1 && seen_up[0].ftype == FLIT_ARRIVE, "subtree arrive");
  send_cmd(wait_group, CMD_QUIESCE);
  send_cmd(wait_group, CMD_READ);
  wait_idle();
  expect_true(
      !seen_cmd[0].ok && seen_cmd[1].entry.state == GS_ACTIVE &&
                  seen_cmd[1].entry.counter == 0 && seen_cmd[1].entry.epoch == 0,
      "quiesce of a complete subtree not refused");
  expect_true(seen_dj.size() == 0 && seen_mark == 0 && seen_up.size() == 1,
              "refused quiesce had output");
  send_msg(PORT_PARENT, FLIT_RELEASE, wait_group, 0, 0, 64'd30);
  wait_idle();
  expect_true(seen_dj.size() == 1 && seen_dj[0].kind == DJ_RELEASE && seen_dj[0].result == 64'd30,
              "release after the refused quiesce");

  // the next episode has not started, so the retry aborts it and the abort goes up and down
  clear_seen();
  send_cmd(wait_group, CMD_QUIESCE);
  wait_idle();
  expect_true(
      seen_cmd.size() == 1 && seen_cmd[0].ok &&
                  seen_cmd[0].entry.state == GS_QUIESCING && seen_cmd[0].entry.epoch == 1,
      "retried quiesce");
  expect_true(
      seen_up.size() == 1 && seen_up[0].ftype == FLIT_ABORT && seen_up[0].epoch == 0 &&
                  seen_up[0].sense == 1,
      "abort to the parent");
  expect_true(
      seen_dj.size() == 1 && seen_dj[0].kind == DJ_ABORT &&
                  seen_dj[0].child_ports == 4'b0100 && seen_dj[0].outcome == OUT_ABORT_RECONFIG,
      "abort to the child");

  // an aborted group is taken as it is, a disabled one refused, and an empty group that can
  // never complete is aborted
  send_msg(0, FLIT_ABORT, open_group, 4, 0);
  wait_idle();
  clear_seen();
  send_cmd(open_group, CMD_QUIESCE);
  send_cmd(idle_group, CMD_QUIESCE);
  send_cmd(empty_group, CMD_QUIESCE);
  send_cmd(empty_group, CMD_READ);
  wait_idle();
  expect_true(seen_cmd.size() == 4, "command count");
  expect_true(seen_cmd[0].ok && seen_cmd[0].entry.state == GS_QUIESCING,
              "quiesce of an aborted group");
  expect_true(!seen_cmd[1].ok, "quiesce of a disabled group");
  expect_true(
      seen_cmd[2].ok && seen_cmd[3].entry.state == GS_QUIESCING &&
                  seen_cmd[3].entry.epoch == 6 && !seen_cmd[3].entry.sense,
      "quiesce of an empty group");
  expect_true(
      seen_dj.size() == 1 && seen_dj[0].child_ports == '0 && seen_up.size() == 1 &&
                  seen_up[0].ftype == FLIT_ABORT && seen_up[0].epoch == 5,
      "abort of the empty group");
  finish_test();
endtask

initial begin
  int seed;
  string which;
  // a falling edge is needed to reset the asynchronous flops from their random start values
  rst_raw_n = 1'b1;
  #1 rst_raw_n = 1'b0;
  if (!$value$plusargs("SEED=%d", seed)) seed = 1;
  if (!$value$plusargs("TEST=%s", which)) which = "all";
  void'($urandom(seed));
  model = new();
  $display("tb_engine: test %s seed %0d", which, seed);
  if (!(which inside {"all", "init", "commands", "back_to_back", "next_episode", "timeout_race",
                      "child_errors", "parent", "parent_down", "null_hold", "sweep_fault", "fault_arrival", "starvation",
                      "throughput", "fadd", "hadd", "fold_contexts", "quiesce", "early_commit",
                      "early_kill", "fadd_bit", "badd_bit", "hadd_bit", "op_mismatch", "format_mismatch",
                      "fadd_hold", "badd_hold", "hadd_hold", "fadd_lockstep", "hadd_lockstep",
                      "fadd_reserve", "badd_reserve", "random", "random_fadd", "random_fold"}))
    $fatal(1, "unknown test %s", which);
  if (which inside {"all", "init"}) test_init();
  if (which inside {"all", "commands"}) test_commands();
  if (which inside {"all", "back_to_back"}) test_back_to_back();
  if (which inside {"all", "next_episode"}) test_next_episode();
  if (which inside {"all", "timeout_race"}) test_timeout_race();
  if (which inside {"all", "child_errors"}) test_child_errors();
  if (which inside {"all", "parent"}) test_parent();
  if (which inside {"all", "parent_down"}) test_parent_down();
  if (which inside {"all", "null_hold"}) test_null_hold();
  if (which inside {"all", "sweep_fault"}) test_sweep_fault();
  if (which inside {"all", "fault_arrival"}) test_fault_arrival();
  if (which inside {"all", "starvation"}) test_starvation();
  if (which inside {"all", "throughput"}) test_throughput();
  if (which inside {"all", "fadd"} && FP32_EN) test_fold(OP_FADD);
  if (which inside {"all", "hadd"} && FP32_EN) test_fold(OP_HADD);
  if (which inside {"all", "fold_contexts"} && FP32_EN) test_fold_contexts();
  if (which inside {"all", "quiesce"}) test_quiesce();
  if (which inside {"all", "early_commit"}) test_early_commit();
  if (which inside {"all", "early_kill"}) test_early_kill();
  if (which inside {"all", "fadd_bit"}) test_fold_bit(OP_FADD);
  if (which inside {"all", "badd_bit"}) test_fold_bit(OP_BADD);
  if (which inside {"all", "hadd_bit"}) test_fold_bit(OP_HADD);
  if (which inside {"all", "op_mismatch"}) test_op_mismatch();
  if (which inside {"all", "format_mismatch"}) test_format_mismatch();
  if (which inside {"all", "fadd_hold"} && FP32_EN) test_fold_hold(OP_FADD);
  if (which inside {"all", "badd_hold"} && FP32_EN) test_fold_hold(OP_BADD);
  if (which inside {"all", "hadd_hold"} && FP32_EN) test_fold_hold(OP_HADD);
  if (which inside {"all", "fadd_lockstep"} && FP32_EN) test_fold_lockstep(OP_FADD);
  if (which inside {"all", "hadd_lockstep"} && FP32_EN) test_fold_lockstep(OP_HADD);
  if (which inside {"all", "fadd_reserve"} && FP32_EN) test_fold_reserve(OP_FADD);
  if (which inside {"all", "badd_reserve"} && FP32_EN) test_fold_reserve(OP_BADD);
  if (which inside {"all", "random"}) test_random(40000);
  if (which inside {"all", "random_fadd"} && FP32_EN) test_random(40000, 1);
  if (which inside {"all", "random_fold"} && FP32_EN) test_random(40000, 2);
  $display("PASS tb_engine %s", which);
  $finish;
end
