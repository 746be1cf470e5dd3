// every primary link up but one, whose child end is a hub without an ACTIVE parent route
task automatic boot_tree_without(int down_link);
  repeat (8) @(posedge clk);
  @(negedge clk);
  rst_n = 1'b1;
  for (int h = 0; h < hub_count; h++) env.monitors_on[h] = 1;
  for (int h = 0; h < hub_count; h++) env.wait_init(h);
  for (int l = 0; l < NUM_LINKS; l++) if (primary_link(l) && l != down_link) enable_link(l);
  for (int l = 0; l < NUM_LINKS; l++) if (primary_link(l) && l != down_link) wait_link_active(l);
  env.model.parent_active[LINK_CHILD[down_link]] = 1'b0;
  model_cut(down_link, 1'b1);
endtask

// every member of g at hub h arrives and waits
task automatic arrive_all(int g, int h, logic [DATA_W-1:0] base = 64'h40);
  logic [1:0] resp;
  for (int m = 0; m < member_count; m++)
    if (tree_members[g][h][m]) begin
      env.arrive(h, m, g, base + 64'(m), 1'b1, resp, env.model.grp[h][g].tenant);
      env.check(resp == AXI_OKAY, $sformatf("hub %0d member %0d: arrival to group %0d refused", h, m, g));
    end
endtask

task automatic await_hub(int g, int h);
  for (int m = 0; m < member_count; m++) if (tree_members[g][h][m]) env.await_outcome(h, m, 1'b1);
endtask

task automatic expect_outcome(int g, int h, outcome_e want);
  for (int m = 0; m < member_count; m++)
    if (tree_members[g][h][m])
      env.check(env.model.mem[h][m].outcome == want, $sformatf("hub %0d member %0d: model outcome %s, expected %s", h,
                                                               m, env.model.mem[h][m].outcome.name(), want.name()));
endtask

// The link between the root and mid hub 1 never comes up. The subtree of hub 1 and leaf 4 completes, and
// hub 1 aborts the group with cause LINK instead of sending its ARRIVE. The ABORT takes the leaf down with
// it. After a re-arm the next episode ends the same way, with the last source now the leaf. Once the root
// is quiesced, the link is up and the tree is realigned, episodes run through the root.
task automatic test_mid_parent_down();
  int g, g_other;
  logic [NUM_HUBS-1:0] hubs = 5'b10011;
  logic [EPOCH_W-1:0] epoch;
  link_state_e state;
  boot_tree_without(0);
  enable_irqs();
  g = pick_group();
  tree_group(g, OP_ADD, 4'h6, hubs, 3);
  g_other = pick_group();
  tree_group(g_other, OP_XOR, 4'h2, 5'b01101, 2);
  spawn_group(g_other, 6, 20);
  epoch = env.model.grp[0][g].epoch;

  // the leaf completes first, the mid hub's own members last
  arrive_all(g, 4);
  env.wait_cycles(200);
  env.check(env.model.grp[4][g].complete && env.model.grp[1][g].state == GS_ACTIVE,
            "the model did not hold the leaf's subtree for its release");
  arrive_all(g, 1);
  expect_outcome(g, 1, OUT_ABORT_LINK);
  expect_outcome(g, 4, OUT_ABORT_REMOTE);
  await_hub(g, 1);
  await_hub(g, 4);
  env.check(env.model.grp[1][g].cause == CAUSE_LINK && env.model.grp[1][g].epoch == epoch + 1'b1,
            "the model did not abort the mid hub with cause LINK");
  check_groups(g);
  env.link_state(1, PORT_PARENT, state);
  env.check(state == LINK_DOWN, $sformatf("hub 1 parent port %s", state.name()));
  expect_fault(1, 32'h3f, 32'h0);
  for (int h = 0; h < hub_count; h++) begin
    env.reg_expect(h, REG_STALE_COUNT, env.model.stale_count[h]);
    env.reg_expect(h, REG_TIMEOUT_COUNT, 0);
  end

  // re-armed from the mid hub down, the next episode completes with the leaf's ARRIVE and aborts again
  env.group_cmd(1, g, CMD_REARM);
  env.group_cmd(4, g, CMD_REARM);
  arrive_all(g, 1, 64'h80);
  env.wait_cycles(100);
  arrive_all(g, 4, 64'h90);
  expect_outcome(g, 1, OUT_ABORT_LINK);
  expect_outcome(g, 4, OUT_ABORT_REMOTE);
  await_hub(g, 1);
  await_hub(g, 4);
  env.check(env.model.grp[1][g].epoch == epoch + 2'd2, "the model did not abort the re-armed episode");
  check_groups(g);
  wait_workers();

  // The root is still ACTIVE, so it is quiesced before the tree is realigned. Its ABORT is discarded on the
  // port that is down. The link then comes up and whole episodes run through the root.
  env.group_cmd(0, g, CMD_QUIESCE);
  env.check(env.model.grp[0][g].state == GS_QUIESCED, "the model did not quiesce the root");
  enable_link(0);
  wait_link_active(0);
  env.model.parent_active[1] = 1'b1;
  model_cut(0, 1'b0);
  check_groups(g);
  realign_tree(g);
  spawn_group(g, 3, 10);
  spawn_group(g_other, 2, 10);
  wait_workers();
  check_tree();
  expect_fault(1, 32'h3f, 32'h0);
endtask

// every member of g at hub h is counted and still waits for its outcome
task automatic expect_waiting(int g, int h);
  member_status_t seen;
  for (int m = 0; m < member_count; m++)
    if (tree_members[g][h][m]) begin
      env.read_status(h, m, seen);
      env.check(seen.pending && seen.counted, $sformatf("hub %0d member %0d left its episode: %h", h, m, seen));
    end
endtask

task automatic expect_tree_registers(int g);
  for (int h = 0; h < hub_count; h++) begin
    if (!tree_hubs[g][h]) continue;
    env.reg_expect(h, REG_STALE_COUNT, env.model.stale_count[h]);
    env.reg_expect(h, REG_PROTO_COUNT, env.model.proto_count[h]);
    env.reg_expect(h, REG_TIMEOUT_COUNT, env.model.timeout_count[h]);
    expect_fault(h, 32'hfff, 32'(env.model.fault[h]));
  end
endtask

// Hub 1 completes while its link to the root has never come up, so it aborts with cause LINK and the
// root keeps the old epoch. Hub 1 and the leaf are then re-armed with the link up but without an epoch
// alignment. Hub 1's next ARRIVE is stale at the root, and the members of hub 1 and the leaf wait, long
// past hub 1's deadline. A quiesce of the root brings it to hub 1's epoch, with an ABORT that is stale at
// hub 1. Re-enabled and quiesced again, the root aborts the waiting subtree, and the realigned tree runs.
task automatic test_parent_down_unaligned_rearm();
  int g;
  logic [NUM_HUBS-1:0] hubs = 5'b10011;
  int order[3] = '{4, 1, 0};
  logic [DATA_W-1:0] base[3] = '{64'hc0, 64'hd0, 64'he0};
  logic [EPOCH_W-1:0] epoch;
  logic [DATA_W-1:0] sum = '0;
  logic [DATA_W-1:0] result;
  bit ok;
  gcfg_t cfg = '0;
  boot_tree_without(0);
  enable_irqs();
  env.reg_write(1, REG_PRESCALE, PRESCALE_MIN);
  env.reg_write(1, REG_TIMEOUT0, 100);
  g = pick_group();
  tree_group_exact(g, OP_ADD, 4'h9, hubs, 2, 1);
  epoch = env.model.grp[0][g].epoch;

  // the leaf completes first, then hub 1 aborts for its parent route
  arrive_all(g, 4);
  env.wait_cycles(200);
  arrive_all(g, 1);
  expect_outcome(g, 1, OUT_ABORT_LINK);
  expect_outcome(g, 4, OUT_ABORT_REMOTE);
  await_hub(g, 1);
  await_hub(g, 4);
  env.check(env.model.grp[1][g].cause == CAUSE_LINK && env.model.grp[1][g].epoch == epoch + 1'b1 &&
            env.model.grp[0][g].state == GS_ACTIVE && env.model.grp[0][g].epoch == epoch,
            "the model did not split the epochs of the root and hub 1");
  check_groups(g);
  expect_tree_registers(g);

  // link up, and the subtree re-armed from hub 1 down with the root one epoch behind
  enable_link(0);
  wait_link_active(0);
  env.model.parent_active[1] = 1'b1;
  model_cut(0, 1'b0);
  wait_sweep_done(0);
  wait_sweep_done(1);
  env.group_cmd(1, g, CMD_REARM);
  env.group_cmd(4, g, CMD_REARM);
  arrive_all(g, 4, 64'h80);
  env.wait_cycles(200);
  arrive_all(g, 1, 64'h90);
  arrive_all(g, 0, 64'ha0);
  env.check(env.model.stale_count[0] == 1 && env.model.grp[1][g].complete && env.model.grp[0][g].counter == 1,
            "the model counted hub 1's ARRIVE at the root");

  // Hub 1 waits for a release and cannot time out. The wait covers its deadline and a full round of
  // timeout checks.
  env.wait_cycles(100 * PRESCALE_MIN + NUM_GROUPS * 68 + 500);
  for (int k = 0; k < 3; k++) expect_waiting(g, order[k]);
  check_groups(g);
  expect_tree_registers(g);

  // the root's own abort carries the old epoch, so only its members are aborted
  env.group_cmd(0, g, CMD_QUIESCE);
  env.wait_cycles(200);
  expect_outcome(g, 0, OUT_ABORT_RECONFIG);
  await_hub(g, 0);
  env.check(env.model.grp[0][g].state == GS_QUIESCED && env.model.grp[0][g].epoch == env.model.grp[1][g].epoch &&
            env.model.stale_count[1] == 1, "the model did not drop the root's ABORT at hub 1");
  expect_waiting(g, 1);
  expect_waiting(g, 4);
  check_groups(g);
  expect_tree_registers(g);

  // hub 1's epoch set at the root, and an episode there that cannot complete without hub 1
  cfg.epoch = env.model.grp[1][g].epoch;
  cfg.sense = env.model.grp[1][g].sense;
  env.group_command(0, g, CMD_SET_EPOCH, cfg, ok);
  env.check(ok, "SET_EPOCH at the root refused");
  env.group_cmd(0, g, CMD_REENABLE);
  arrive_all(g, 0, 64'hb0);
  env.wait_cycles(300);
  for (int k = 0; k < 3; k++) expect_waiting(g, order[k]);
  check_groups(g);

  // quiesced again, the root aborts the waiting subtree
  tolerate_aborts(g, 1'b1);
  env.group_cmd(0, g, CMD_QUIESCE);
  tolerate_aborts(g, 1'b0);
  expect_outcome(g, 0, OUT_ABORT_RECONFIG);
  expect_outcome(g, 1, OUT_ABORT_REMOTE);
  expect_outcome(g, 4, OUT_ABORT_REMOTE);
  for (int k = 0; k < 3; k++) await_hub(g, order[k]);
  env.check(env.model.grp[0][g].state == GS_QUIESCED && env.model.grp[1][g].state == GS_ABORTED &&
            env.model.grp[4][g].state == GS_ABORTED && env.model.grp[1][g].epoch == epoch + 2'd2 &&
            env.model.grp[4][g].epoch == epoch + 2'd2, "the model did not abort the subtree from the root");
  check_groups(g);
  expect_tree_registers(g);

  // one epoch for the tree, and an episode with its sum at every member
  realign_tree(g);
  foreach (order[k]) begin
    arrive_all(g, order[k], base[k]);
    for (int m = 0; m < member_count; m++) if (tree_members[g][order[k]][m]) sum += base[k] + 64'(m);
  end
  foreach (order[k]) begin
    expect_outcome(g, order[k], OUT_RELEASED);
    await_hub(g, order[k]);
    for (int m = 0; m < member_count; m++)
      if (tree_members[g][order[k]][m]) begin
        env.read_result(order[k], m, result);
        env.check(result == sum, $sformatf("hub %0d member %0d: result %h, expected %h", order[k], m, result, sum));
      end
  end
  check_tree();
  expect_tree_registers(g);
endtask

// four groups at hub 1 whose subtree is complete and whose root holds one member back, each quiesced
task automatic four_waiting_quiesces(ref int groups[4]);
  logic [31:0] status;
  foreach (groups[k]) begin
    groups[k] = pick_group();
    tree_group(groups[k], OP_OR, 4'h7, 5'b00011, 2);
  end
  foreach (groups[k]) open_episode(groups[k], 0, last_member(groups[k], 0));
  env.wait_cycles(300);
  foreach (groups[k]) begin
    env.check(env.model.grp[1][groups[k]].complete, $sformatf("group %0d: hub 1 not complete in the model", groups[k]));
    quiesce_accepted(1, groups[k]);
  end
  env.wait_cycles(100);
  env.reg_read(1, REG_STATUS, status);
  env.check(status[3], "REG_STATUS bit 3 clear with four quiesces waiting");
  foreach (groups[k]) env.check_group(1, groups[k]);
endtask

// the root's last member of each group arrives, the quiesces at hub 1 end, and the tree runs again
task automatic finish_waiting_quiesces(ref int groups[4], input int first);
  logic [1:0] resp;
  for (int k = first; k < 4; k++) begin
    env.arrive(0, last_member(groups[k], 0), groups[k], 64'h1, 1'b1, resp, 4'h7);
    env.check(resp == AXI_OKAY, $sformatf("group %0d: the root's last arrival refused", groups[k]));
  end
  env.wait_drain(1, 4000);
  foreach (groups[k]) begin
    await_group(groups[k]);
    env.check(env.model.grp[1][groups[k]].state == GS_QUIESCED, $sformatf("group %0d: hub 1 not QUIESCED in the model",
                                                                         groups[k]));
    check_groups(groups[k]);
    realign_tree(groups[k]);
    spawn_group(groups[k], 2, 10);
  end
  wait_workers();
  check_tree();
endtask

// cycles from the REG_GCMD write of a refused quiesce to its B response
localparam int QUIESCE_ANSWER_BOUND = 100;

// Four quiesces at hub 1 wait for releases from a root that is ACTIVE and holds one member back. A quiesce
// of a fifth group, with one of its two members counted at hub 1, is refused with SLVERR and changes
// nothing. Once the first release has let one of the four end and REG_STATUS bit 4 reads 0, the quiesce
// is written again and aborts the fifth group.
task automatic test_quiesce_fifth_retry();
  int groups[4];
  int g_fifth;
  int member;
  logic [1:0] resp;
  logic [1:0] fifth_resp;
  logic [31:0] status;
  longint written;
  longint answered = -1;
  longint released;
  member_status_t seen;
  bit ok;
  boot_tree();
  g_fifth = pick_group();
  tree_group_exact(g_fifth, OP_ADD, 4'h7, 5'b00011, 2);
  four_waiting_quiesces(groups);
  env.read_quiesce_status(1, status);
  env.check(status[4], $sformatf("REG_STATUS %08h with four quiesces waiting", status));
  member = last_member(g_fifth, 1);
  env.arrive(1, member, g_fifth, 64'h5, 1'b1, resp, 4'h7);
  env.check(resp == AXI_OKAY, "arrival to the fifth group refused");

  // refused at once, with nothing changed
  written = env.cycle;
  fork
    begin
      env.lite[1].write(REG_GCMD, {20'h0, 4'(CMD_QUIESCE), 8'(g_fifth)}, fifth_resp);
      answered = env.cycle;
    end
  join_none
  while (answered < 0 && env.cycle - written < QUIESCE_ANSWER_BOUND) @(posedge clk);
  if (answered < 0) begin
    env.fail($sformatf("the fifth quiesce got no B response within %0d cycles", QUIESCE_ANSWER_BOUND));
    return;
  end
  ok = env.model.command(1, g_fifth, CMD_QUIESCE, '0, env.cycle);
  env.check(!ok && fifth_resp == AXI_SLVERR, $sformatf("the fifth quiesce answered %0d, model %s", fifth_resp,
                                                       ok ? "accepts" : "refuses"));
  $display("  fifth quiesce answered %0d in %0d cycles", fifth_resp, answered - written);
  env.read_status(1, member, seen);
  env.check(seen.pending && seen.counted, $sformatf("member %0d of the fifth group settled: %h", member, seen));
  foreach (groups[k]) begin
    env.read_status(1, last_member(groups[k], 1), seen);
    env.check(seen.pending && seen.counted, $sformatf("group %0d: hub 1 member settled before its release: %h",
                                                      groups[k], seen));
  end
  env.check_group(1, g_fifth);
  foreach (groups[k]) env.check_group(1, groups[k]);
  env.read_quiesce_status(1, status);

  // the first release frees a place
  env.arrive(0, last_member(groups[0], 0), groups[0], 64'h1, 1'b1, resp, 4'h7);
  released = env.cycle;
  env.wait_quiesce_place(1);
  $display("  REG_STATUS bit 4 read 0 %0d cycles after the first release", env.cycle - released);

  // the abort of the fifth group can wake its member before the test sees the B response
  env.model.abort_tolerated[1][g_fifth] = 1'b1;
  env.lite[1].write(REG_GCMD, {20'h0, 4'(CMD_QUIESCE), 8'(g_fifth)}, resp);
  ok = env.model.command(1, g_fifth, CMD_QUIESCE, '0, env.cycle);
  env.check(ok && resp == AXI_OKAY, $sformatf("the fifth quiesce written again answered %0d", resp));
  env.check(env.model.mem[1][member].outcome == OUT_ABORT_RECONFIG, "the model did not abort the fifth group");
  env.model.abort_tolerated[1][g_fifth] = 1'b0;

  finish_waiting_quiesces(groups, 1);
  await_group(g_fifth);
  check_groups(g_fifth);
  realign_tree(g_fifth);
  spawn_group(g_fifth, 2, 10);
  wait_workers();
  check_tree();
endtask

// A repeated CMD_QUIESCE of a group whose quiesce is in progress is answered OKAY at once and changes
// nothing, also while four quiesces are in progress.
task automatic test_quiesce_repeat_at_limit();
  int groups[4];
  logic [1:0] resp;
  bit answered;
  longint start;
  gcfg_t cfg = '0;
  boot_tree();
  four_waiting_quiesces(groups);

  for (int k = 0; k < 4; k++) begin
    answered = 0;
    start = env.cycle;
    fork
      begin
        env.lite[1].write(REG_GCMD, {20'h0, 4'(CMD_QUIESCE), 8'(groups[k])}, resp);
        answered = 1;
      end
    join_none
    while (!answered && env.cycle - start < 300) @(posedge clk);
    env.check(answered, $sformatf("repeated quiesce of group %0d held for 300 cycles", groups[k]));
    if (!answered) begin
      // the release of one of the four lets a held write go on
      finish_waiting_quiesces(groups, 0);
      return;
    end
    env.check(resp == AXI_OKAY && env.model.command(1, groups[k], CMD_QUIESCE, cfg, env.cycle),
              $sformatf("repeated quiesce of group %0d answered %0d", groups[k], resp));
    $display("  repeated quiesce of group %0d answered in %0d cycles", groups[k], env.cycle - start);
  end
  foreach (groups[k]) env.check_group(1, groups[k]);
  finish_waiting_quiesces(groups, 0);
endtask

// An ABORT with an old epoch from a child port that the root's group does not map is stale: counted in
// REG_STALE_COUNT, not as a protocol error. Hub 2 runs the group three epochs ahead and quiesces it.
task automatic test_abort_stale_unmapped();
  int g;
  logic [NUM_MEMBERS-1:0] stray;
  logic [1:0] resp;
  member_status_t seen;
  bit ok;
  gcfg_t cfg = '0;
  boot_tree();
  enable_irqs();
  g = pick_group();
  tree_group(g, OP_ADD, 4'h9, 5'b00011, 3);
  stray = take_members(2, 2);
  cfg.member_mask = stray;
  cfg.op = OP_ADD;
  cfg.tenant = 4'h9;
  cfg.epoch = env.model.grp[0][g].epoch + 3'd3;
  env.group_command(2, g, CMD_SET_EPOCH, cfg, ok);
  env.check(ok, "SET_EPOCH at hub 2 refused");
  env.configure(2, g, cfg);

  open_episode(g, 0, last_member(g, 0));
  for (int m = 0; m < member_count; m++)
    if (stray[m]) begin
      env.arrive(2, m, g, 64'h3, 1'b1, resp, 4'h9);
      break;
    end
  env.group_command(2, g, CMD_QUIESCE, cfg, ok);
  env.check(ok, "quiesce at hub 2 refused");
  env.wait_cycles(200);
  env.check(env.model.stale_count[0] == 1 && env.model.proto_count[0] == 0, "the model did not count a stale ABORT");
  env.reg_expect(0, REG_STALE_COUNT, env.model.stale_count[0]);
  env.reg_expect(0, REG_PROTO_COUNT, env.model.proto_count[0]);
  expect_fault(0, 32'h200, 32'h0);
  check_groups(g);
  env.check_group(2, g);
  for (int h = 0; h < 2; h++)
    for (int m = 0; m < member_count; m++)
      if (tree_members[g][h][m] && !(h == 0 && m == last_member(g, 0))) begin
        env.read_status(h, m, seen);
        env.check(seen.pending && seen.counted, $sformatf("hub %0d member %0d left its episode: %h", h, m, seen));
      end

  env.arrive(0, last_member(g, 0), g, 64'h17, 1'b1, resp, 4'h9);
  env.check(resp == AXI_OKAY, "the root's last arrival was refused");
  await_group(g);
  for (int m = 0; m < member_count; m++) if (stray[m] && env.model.mem[2][m].wake) env.await_outcome(2, m, 1'b1);
  spawn_group(g, 2, 10);
  wait_workers();
  check_tree();
  env.reg_expect(0, REG_STALE_COUNT, env.model.stale_count[0]);
endtask

// An abort of a QUIESCED or DISABLED group keeps the state and records its cause. The root's group is
// quiesced (cause RECONFIG), then the leaf's ARRIVE aborts it with cause REMOTE, first QUIESCED, then
// again DISABLED after a second quiesce.
task automatic test_abort_cause_kept_state();
  int g;
  logic [NUM_HUBS-1:0] hubs = 5'b00101;
  logic [1:0] resp;
  bit ok;
  gcfg_t cfg = '0;
  boot_tree();
  g = pick_group();
  tree_group(g, OP_MAX_U, 4'hb, hubs, 2);

  for (int round = 0; round < 2; round++) begin
    // the root quiesces an open episode; the leaf gets the ABORT
    env.arrive(0, last_member(g, 0), g, 64'h7, 1'b1, resp, 4'hb);
    env.check(resp == AXI_OKAY, "the root's arrival refused");
    tolerate_aborts(g, 1'b1);
    env.group_command(0, g, CMD_QUIESCE, cfg, ok);
    env.check(ok, "quiesce at the root refused");
    tolerate_aborts(g, 1'b0);
    env.wait_cycles(100);
    await_group(g);
    env.check(env.model.grp[0][g].state == GS_QUIESCED && env.model.grp[0][g].cause == CAUSE_RECONFIG,
              "the model did not quiesce the root");
    check_groups(g);
    if (round == 1) env.group_cmd(0, g, CMD_DISABLE);

    // the re-armed leaf completes and its ARRIVE aborts the root in the state it is in
    env.group_cmd(2, g, CMD_REARM);
    arrive_all(g, 2);
    env.wait_cycles(200);
    await_hub(g, 2);
    expect_outcome(g, 2, OUT_ABORT_REMOTE);
    env.check(env.model.grp[0][g].state == ((round == 0) ? GS_QUIESCED : GS_DISABLED) &&
              env.model.grp[0][g].cause == CAUSE_REMOTE, "the model did not abort the root in its state");
    check_groups(g);
    realign_tree(g);
  end
  spawn_group(g, 2, 10);
  wait_workers();
  check_tree();
endtask

// A quiesce that waits for a release is dropped when software disables the group after an abort from
// above and before the hub repeats it. REG_STATUS bit 3 then reads 0 once no other quiesce is in
// progress. The root's quiesce sends the ABORT, and the DISABLE is written at hub 1 0 to 24 cycles after
// the abort raises the wake line of a hub 1 member.
task automatic test_quiesce_dropped_status();
  localparam int ROUNDS = 12;
  int g;
  int watched;
  int dropped = 0;
  logic [1:0] resp;
  logic [31:0] status;
  longint start;
  gcfg_t cfg = '0;
  boot_tree();
  g = pick_group();
  tree_group(g, OP_AND, 4'hc, 5'b00011, 2);
  watched = last_member(g, 1);

  for (int round = 0; round < ROUNDS; round++) begin
    open_episode(g, 0, last_member(g, 0));
    env.wait_cycles(200);
    env.check(env.model.grp[1][g].complete, "hub 1 not complete in the model");
    quiesce_accepted(1, g);
    quiesce_accepted(0, g);
    start = env.cycle;
    while (env.axi_vif[1].wake[watched] !== 1'b1 && env.cycle - start < 2000) @(posedge clk);
    env.check(env.axi_vif[1].wake[watched] === 1'b1, "the ABORT from the root did not reach hub 1");
    repeat ((round * 2) % 25) @(posedge clk);
    env.lite[1].write(REG_GCMD, {20'h0, 4'(CMD_DISABLE), 8'(g)}, resp);

    // the model repeats the quiesce at once, so a DISABLE that the hub takes is a dropped quiesce
    if (resp == AXI_OKAY) begin
      env.check(env.model.grp[1][g].state == GS_QUIESCING && env.model.grp[1][g].cause == CAUSE_REMOTE,
                "DISABLE accepted for a group that the model has not aborted from above");
      env.model.drop_quiesce(1, g);
      dropped++;
    end else begin
      env.check(!env.model.command(1, g, CMD_DISABLE, cfg, env.cycle), "DISABLE refused, the model accepts it");
    end
    env.wait_drain(1, 4000);
    env.wait_drain(0, 4000);
    env.reg_read(1, REG_STATUS, status);
    env.check(!status[3], $sformatf("round %0d: REG_STATUS bit 3 set after the quiesce %s", round,
                                     (resp == AXI_OKAY) ? "was dropped" : "drained"));
    await_group(g);
    check_groups(g);
    realign_tree(g);
  end
  $display("  %0d of %0d quiesces dropped by a DISABLE", dropped, ROUNDS);
  env.check(dropped > 0, "no DISABLE landed between the abort and the repeat of the quiesce");
  spawn_group(g, 2, 10);
  wait_workers();
  check_tree();
endtask

// REG_REPLAY_TIMER and REG_IDLE_DOWN at 0 are off, as REG_KEEPALIVE at 0 is. With all three at 0 on every
// hub, traffic runs without a replay and the links stay ACTIVE through a long silence.
task automatic test_link_timers_zero();
  int g;
  logic [31:0] replays;
  link_state_e state;
  boot_tree();
  enable_irqs();
  for (int h = 0; h < hub_count; h++) begin
    env.reg_write(h, REG_KEEPALIVE, 0);
    env.reg_write(h, REG_IDLE_DOWN, 0);
    env.reg_write(h, REG_REPLAY_TIMER, 0);
  end
  g = pick_group();
  tree_group(g, OP_ADD, 4'h1, 5'b11111, 3);
  spawn_group(g, 4, 20);
  wait_workers();

  // silent far past the reset values of the idle-down and keep-alive intervals
  env.wait_cycles(4 * IDLE_DOWN_RESET);
  for (int l = 0; l < NUM_LINKS; l++) begin
    if (!primary_link(l)) continue;
    env.link_state(LINK_PARENT[l], LINK_PARENT_PORT[l], state);
    env.check(state == LINK_ACTIVE, $sformatf("link %0d: parent end %s", l, state.name()));
    env.link_state(LINK_CHILD[l], LINK_CHILD_PORT[l], state);
    env.check(state == LINK_ACTIVE, $sformatf("link %0d: child end %s", l, state.name()));
  end
  spawn_group(g, 4, 20);
  wait_workers();
  for (int l = 0; l < NUM_LINKS; l++) begin
    if (!primary_link(l)) continue;
    env.reg_read(LINK_PARENT[l], env.link_reg(LINK_PARENT_PORT[l], REG_LINK_REPLAYS), replays);
    env.check(replays == 0, $sformatf("link %0d: %0d replays at the parent end", l, replays));
    env.reg_read(LINK_CHILD[l], env.link_reg(LINK_CHILD_PORT[l], REG_LINK_REPLAYS), replays);
    env.check(replays == 0, $sformatf("link %0d: %0d replays at the child end", l, replays));
  end
  for (int h = 0; h < hub_count; h++) expect_fault(h, 32'h3f, 32'h0);
  check_tree();
endtask
