`include "ddb_proto_steps.svh"

localparam int LINK_ROOT_HUB1 = 0;
localparam int LINK_ROOT_HUB2 = 1;
localparam int LINK_ROOT_HUB3 = 2;
localparam int LINK_HUB1_HUB4 = 3;
localparam int LINK_BACKUP = 4;

// a RELEASE reaching hub 1 while its port to hub 4 is down
task automatic test_release_child_down();
  int g = NUM_GROUPS - 1;
  int g_other;
  int root_member;
  logic [1:0] resp;
  boot_tree();
  enable_irqs();
  used_groups[g] = 1;
  tree_group(g, OP_ADD, 4'h7, 5'b10011, 3);
  g_other = pick_group();
  tree_group(g_other, OP_XOR, 4'h7, 5'b01101, 3);
  spawn_group(g, 1, 10);
  wait_workers();

  spawn_group(g_other, 10, 30);
  root_member = last_member(g, 0);
  open_episode(g, 0, root_member);
  env.wait_cycles(300);

  // the link drops once the root has released, so the RELEASE races hub 1's sweep
  tolerate_aborts(g, 1'b1);
  model_cut(LINK_HUB1_HUB4, 1'b1);
  env.arrive(0, root_member, g, 64'h5, 1'b1, resp, 4'h7);
  u_tree.link_en[LINK_HUB1_HUB4] = 1'b0;
  env.model.link_down(1, 0, env.cycle);
  env.wait_link_lost(1, 0);
  env.wait_link_lost(4, PORT_PARENT);
  wait_sweep_done(1);
  wait_sweep_done(4);
  tolerate_aborts(g, 1'b0);
  for (int m = 0; m < member_count; m++)
    if (tree_members[g][1][m]) settle_either(1, m, OUT_ABORT_LINK, OUT_ABORT_LINK);
  await_group(g);
  check_groups(g);
  expect_fault(1, 32'h1, 32'h1);
  expect_fault(4, 32'h10, 32'h10);

  u_tree.link_en[LINK_HUB1_HUB4] = 1'b1;
  wait_link_active(LINK_HUB1_HUB4, 20000);
  model_cut(LINK_HUB1_HUB4, 1'b0);
  realign_tree(g);
  spawn_group(g, 3, 10);
  wait_workers();
  check_tree();
endtask

// a group at hub 2 that the root does not map
task automatic test_arrive_unmapped_child();
  int g;
  bit ok;
  gcfg_t cfg = '0;
  boot_tree();
  enable_irqs();
  g = pick_group();
  tree_group(g, OP_OR, 4'h3, 5'b00011, 3);
  tree_members[g][2] = take_members(2, 2);
  cfg.member_mask = tree_members[g][2];
  cfg.op = OP_OR;
  cfg.tenant = 4'h3;
  cfg.epoch = env.model.grp[0][g].epoch;
  env.group_command(2, g, CMD_SET_EPOCH, cfg, ok);
  env.configure(2, g, cfg);
  tree_hubs[g][2] = 1'b1;

  for (int round = 0; round < 3; round++) begin
    for (int h = 0; h < 2; h++)
      for (int m = 0; m < member_count; m++) if (tree_members[g][h][m]) env.spawn_member(h, m, g, 3, 0, 30, 2);
    for (int m = 0; m < member_count; m++)
      if (tree_members[g][2][m]) env.spawn_arrival(2, m, g, 64'(1 << m), 20, 1'b1);
    wait_workers();
    env.check(env.model.grp[2][g].state == GS_ABORTED, "the unmapped child was not aborted in the model");
    check_groups(g);
    env.reg_expect(0, REG_STALE_COUNT, 0);
    env.reg_expect(0, REG_PROTO_COUNT, 0);

    // the child follows the root's epoch again
    cfg.epoch = env.model.grp[0][g].epoch;
    env.group_command(2, g, CMD_SET_EPOCH, cfg, ok);
    env.group_cmd(2, g, CMD_REARM);
  end
  check_tree();
endtask

// ABORTs that the receiver drops as protocol errors and that change nothing: one from a child port that the
// root's group does not map (hub 2 quiesces a group that the root runs with hub 1 only), and one from the
// parent for a group that hub 3 runs as a root of its own (the root quiesces a group that maps hub 3)
task automatic test_abort_protocol_errors();
  int g_up, g_down;
  int member;
  logic [NUM_MEMBERS-1:0] stray;
  logic [1:0] resp;
  member_status_t seen;
  bit ok;
  gcfg_t cfg = '0;
  boot_tree();
  enable_irqs();

  // hub 2 runs g_up at the root's epoch, unmapped
  g_up = pick_group();
  tree_group(g_up, OP_ADD, 4'h9, 5'b00011, 3);
  stray = take_members(2, 2);
  cfg.member_mask = stray;
  cfg.op = OP_ADD;
  cfg.tenant = 4'h9;
  env.configure(2, g_up, cfg);
  env.check(env.model.grp[2][g_up].epoch == env.model.grp[0][g_up].epoch, "hub 2 is not at the root's epoch");
  spawn_group(g_up, 1, 10);
  wait_workers();

  open_episode(g_up, 0, last_member(g_up, 0));
  env.group_command(2, g_up, CMD_QUIESCE, cfg, ok);
  env.check(ok, "quiesce at hub 2 refused");
  env.wait_cycles(200);
  env.check(env.model.proto_count[0] == 1 && env.model.grp[0][g_up].state == GS_ACTIVE,
            "the model did not drop the ABORT from the unmapped child");
  env.reg_expect(0, REG_PROTO_COUNT, env.model.proto_count[0]);
  expect_fault(0, 32'h200, 32'h200);
  env.check_group(2, g_up);
  check_groups(g_up);
  for (int h = 0; h < 2; h++)
    for (int m = 0; m < member_count; m++)
      if (tree_members[g_up][h][m] && !(h == 0 && m == last_member(g_up, 0))) begin
        env.read_status(h, m, seen);
        env.check(seen.pending && seen.counted, $sformatf("hub %0d member %0d left its episode: %h", h, m, seen));
      end
  env.arrive(0, last_member(g_up, 0), g_up, 64'h17, 1'b1, resp, 4'h9);
  env.check(resp == AXI_OKAY, "the root's last arrival was refused");
  await_group(g_up);
  spawn_group(g_up, 2, 10);
  wait_workers();
  clear_faults(0);

  // the root maps hub 3, which runs g_down as a root; hub 3 completes alone
  g_down = pick_group();
  tree_hubs[g_down] = 5'b01001;
  tree_groups.push_back(g_down);
  tree_members[g_down][0] = take_members(0, 2);
  tree_members[g_down][3] = take_members(3, 2);
  cfg = '0;
  cfg.member_mask = tree_members[g_down][0];
  cfg.child_mask = child_mask_of(0, tree_hubs[g_down]);
  cfg.root = 1'b1;
  cfg.op = OP_XOR;
  cfg.tenant = 4'ha;
  env.configure(0, g_down, cfg);
  cfg.member_mask = tree_members[g_down][3];
  cfg.child_mask = '0;
  env.configure(3, g_down, cfg);
  for (int m = 0; m < member_count; m++)
    if (tree_members[g_down][3][m]) env.spawn_member(3, m, g_down, 2, 0, 10, 2);
  wait_workers();

  // one member counted at each end, then the root's quiesce sends ABORT down to hub 3
  member = last_member(g_down, 3);
  env.arrive(3, member, g_down, 64'h30, 1'b1, resp, 4'ha);
  env.arrive(0, last_member(g_down, 0), g_down, 64'h31, 1'b1, resp, 4'ha);
  env.group_command(0, g_down, CMD_QUIESCE, cfg, ok);
  env.check(ok, "quiesce at the root refused");
  env.wait_cycles(200);
  env.check(env.model.proto_count[3] == 1 && env.model.grp[3][g_down].state == GS_ACTIVE,
            "the model did not drop the ABORT for hub 3's root group");
  env.reg_expect(3, REG_PROTO_COUNT, env.model.proto_count[3]);
  expect_fault(3, 32'h200, 32'h200);
  env.await_outcome(0, last_member(g_down, 0), 1'b1);
  check_groups(g_down);
  env.read_status(3, member, seen);
  env.check(seen.pending && seen.counted, $sformatf("hub 3 member %0d left its episode: %h", member, seen));
  for (int m = 0; m < member_count; m++)
    if (tree_members[g_down][3][m] && m != member) env.spawn_member(3, m, g_down, 1, 0, 10, 2);
  wait_workers();
  env.await_outcome(3, member, 1'b1);
  env.check(env.model.mem[3][member].outcome == OUT_RELEASED, "hub 3 member not released in the model");
  check_tree();
  for (int h = 0; h < hub_count; h++) env.reg_expect(h, REG_STALE_COUNT, env.model.stale_count[h]);
endtask

// the least time for which CMD_REARM must stay unanswered while the root's abort job is held
localparam int REARM_HOLD = 400;

// abort job held in the fan-out past a re-arm
task automatic test_abort_delayed_rearm();
  int g;
  int backlog[10];
  int late_member;
  int hits = 0;
  logic [1:0] resp;
  boot_tree();
  enable_irqs();
  for (int h = 0; h < 3; h++) begin
    env.reg_write(h, REG_RETRY_LIMIT, 255);
    env.reg_write(h, REG_IDLE_DOWN, 60000);
  end
  g = pick_group();
  tree_group_exact(g, OP_ADD, 4'h9, 5'b00111, 3);
  foreach (backlog[i]) begin
    backlog[i] = pick_group();
    tree_group(backlog[i], OP_XOR, 4'h9, 5'b00101, 1);
  end
  spawn_group(g, 1, 10);
  foreach (backlog[i]) spawn_group(backlog[i], 1, 10);
  wait_workers();

  for (int trial = 0; trial < 3; trial++) begin
    int root_waiting[$];
    int held[$];
    int released[10];
    int hold = REARM_HOLD + $urandom_range(200, 0);
    longint held_since;
    longint cleared;
    gcfg_t cfg = '0;
    member_status_t status;
    late_member = last_member(g, 0);

    // the root's members but one are counted, hub 1 and hub 2 stay open
    for (int m = 0; m < member_count; m++)
      if (tree_members[g][0][m] && m != late_member) begin
        env.arrive(0, m, g, 64'(m + 1), 1'b1, resp, 4'h9);
        root_waiting.push_back(m);
      end
    foreach (backlog[i])
      for (int m = 0; m < member_count; m++)
        if (tree_members[backlog[i]][2][m]) env.spawn_arrival(2, m, backlog[i], 64'(i), 0, 1'b1);
    env.wait_cycles(200);

    // ten releases wait for hub 2 on a link that loses every flit for a while. eight fill the replay
    // buffer and two wait in the fan-out ahead of the abort job.
    u_tree.corrupt_ab[LINK_ROOT_HUB2] = 1;
    foreach (backlog[i]) released[i] = env.model.grp[0][backlog[i]].releases;
    foreach (backlog[i])
      for (int m = 0; m < member_count; m++)
        if (tree_members[backlog[i]][0][m]) env.spawn_arrival(0, m, backlog[i], 64'(i), 0, 1'b1);
    foreach (backlog[i]) while (env.model.grp[0][backlog[i]].releases == released[i]) env.wait_cycles(1);
    env.wait_cycles(20);
    tolerate_aborts(g, 1'b1);
    env.group_cmd(1, g, CMD_QUIESCE);
    wait_group_state(0, g, GS_ABORTED);

    // a root member whose wake line is still low has not been reached by the abort
    held_since = env.cycle;
    foreach (root_waiting[i]) if (env.axi_vif[0].wake[root_waiting[i]] !== 1'b1) held.push_back(root_waiting[i]);
    if (held.size() > 0) hits++;

    // CMD_REARM waits for the held abort, and the late member is refused while the group is ABORTED
    cfg.epoch = env.model.grp[0][g].epoch;
    cfg.sense = env.model.grp[0][g].sense;
    env.gcmd_b_seen[0] = -1;
    fork
      env.timed_command(0, g, CMD_REARM, cfg);
      begin
        env.wait_cycles(hold / 2);
        if (held.size() > 0) begin
          env.arrive(0, late_member, g, 64'h2000, 1'b0, resp, 4'h9);
          env.check(resp == AXI_SLVERR, $sformatf("trial %0d: arrival while CMD_REARM waits answered %0d", trial,
                                                  resp));
          env.read_status(0, late_member, status);
          env.check(!status.pending && status.outcome == OUT_REF_ABORTED, $sformatf(
                    "trial %0d: member %0d after its arrival while CMD_REARM waits: %h", trial, late_member, status));
        end
        env.wait_cycles(hold - hold / 2);
        if (held.size() > 0)
          env.check(env.gcmd_b_seen[0] < 0, $sformatf(
                    "trial %0d: CMD_REARM answered at cycle %0d while the abort was held for %0d root members", trial,
                    env.gcmd_b_seen[0], held.size()));
        u_tree.corrupt_ab[LINK_ROOT_HUB2] = 0;
        cleared = env.cycle;
      end
    join
    foreach (held[i])
      env.check(env.rise_cycle[0][held[i]] > held_since && env.rise_cycle[0][held[i]] < env.gcmd_b_seen[0], $sformatf(
                "trial %0d: root member %0d held at cycle %0d woke at cycle %0d, CMD_REARM answered at cycle %0d",
                trial, held[i], held_since, env.rise_cycle[0][held[i]], env.gcmd_b_seen[0]));
    $display("trial %0d: %0d of %0d root members held at CMD_REARM, answered %0d cycles after the corruption ended",
             trial, held.size(), root_waiting.size(), env.gcmd_b_seen[0] - cleared);

    // the late member is counted once in the re-armed episode
    env.arrive(0, late_member, g, 64'h1000, 1'b0, resp, 4'h9);
    env.check(resp == AXI_OKAY, $sformatf("trial %0d: arrival after CMD_REARM answered %0d", trial, resp));
    env.arrive(0, late_member, g, 64'h3000, 1'b0, resp, 4'h9);
    env.check(resp == AXI_SLVERR, $sformatf("trial %0d: second arrival after CMD_REARM answered %0d", trial, resp));
    wait_workers();
    wait_group_state(2, g, GS_ABORTED);
    tolerate_aborts(g, 1'b0);
    foreach (root_waiting[i]) env.await_outcome(0, root_waiting[i], 1'b1);
    env.read_status(0, late_member, status);
    env.check(status.pending && status.counted && status.epoch == env.model.grp[0][g].epoch, $sformatf(
              "trial %0d: re-armed member %0d lost its arrival: %h", trial, late_member, status));
    check_groups(g);

    // the new episode completes with the late member in it, over links that stayed up
    env.group_cmd(1, g, CMD_REENABLE);
    env.group_cmd(2, g, CMD_REARM);
    for (int h = 0; h < 3; h++)
      for (int m = 0; m < member_count; m++)
        if (tree_members[g][h][m] && !(h == 0 && m == late_member)) env.spawn_arrival(h, m, g, 64'(m), 10, 1'b1);
    env.await_outcome(0, late_member, 1'b0);
    wait_workers();
    check_groups(g);
    for (int l = LINK_ROOT_HUB1; l <= LINK_ROOT_HUB2; l++) begin
      link_state_e parent_end, child_end;
      env.link_state(LINK_PARENT[l], LINK_PARENT_PORT[l], parent_end);
      env.link_state(LINK_CHILD[l], LINK_CHILD_PORT[l], child_end);
      env.check(parent_end == LINK_ACTIVE && child_end == LINK_ACTIVE, $sformatf(
                "trial %0d: link %0d is %s at hub %0d and %s at hub %0d", trial, l, parent_end.name(), LINK_PARENT[l],
                child_end.name(), LINK_CHILD[l]));
    end
    for (int h = 0; h < 3; h++) env.reg_expect(h, REG_FAULT, 32'h0, 32'h3f);
  end
  $display("abort job held in the fan-out at CMD_REARM in %0d of 3 trials", hits);
  env.check(hits > 0, "the abort was never held in the fan-out when CMD_REARM was written");
  check_tree();
  for (int h = 0; h < hub_count; h++) env.reg_expect(h, REG_STALE_COUNT, env.model.stale_count[h]);
endtask

// epochs split across link 0 and realigned
task automatic test_link_loss_realign();
  int g, g_other;
  logic [NUM_HUBS-1:0] hubs = 5'b10111;
  boot_tree();
  enable_irqs();
  g = pick_group();
  tree_group(g, OP_MIN_S, 4'h4, hubs, 3);
  g_other = pick_group();
  tree_group(g_other, OP_ADD, 4'h4, 5'b01001, 3);
  spawn_group(g, 2, 10);
  wait_workers();

  spawn_group(g_other, 12, 40);
  model_cut(LINK_ROOT_HUB1, 1'b1);
  u_tree.link_en[LINK_ROOT_HUB1] = 1'b0;
  env.model.link_down(0, 0, env.cycle);
  env.wait_link_lost(0, 0);
  env.wait_link_lost(1, PORT_PARENT);
  wait_sweep_done(0);
  wait_sweep_done(1);
  env.wait_cycles(200);

  // the root side aborts once more while the link is down
  env.group_cmd(0, g, CMD_REARM);
  env.group_cmd(2, g, CMD_REARM);
  env.group_cmd(0, g, CMD_QUIESCE);
  env.wait_cycles(200);
  env.check(env.model.grp[0][g].epoch != env.model.grp[1][g].epoch, "the two ends did not split");
  check_groups(g);

  u_tree.link_en[LINK_ROOT_HUB1] = 1'b1;
  wait_link_active(LINK_ROOT_HUB1, 20000);
  model_cut(LINK_ROOT_HUB1, 1'b0);
  wait_sweep_done(0);
  wait_sweep_done(1);
  check_groups(g);
  realign_tree(g);
  spawn_group(g, 3, 10);
  wait_workers();
  check_tree();
endtask

// reset of hub 1 alone in mid-traffic
task automatic test_hub_reset_realign();
  int g_chain, g_pair, g_local, g_far;
  int pending_member = -1;
  logic [1:0] resp;
  logic [31:0] data;
  member_status_t status;
  bit ok;
  gcfg_t cfg = '0;
  boot_tree();
  enable_irqs();
  g_chain = pick_group();
  tree_group(g_chain, OP_ADD, 4'h2, 5'b10011, 3);
  g_pair = pick_group();
  tree_group(g_pair, OP_MAX_U, 4'h2, 5'b00011, 3);
  g_local = pick_group();
  tree_hubs[g_local] = 5'b00010;
  tree_groups.push_back(g_local);
  tree_members[g_local][1] = take_members(1, 4);
  cfg.member_mask = tree_members[g_local][1];
  cfg.root = 1'b1;
  cfg.op = OP_OR;
  cfg.tenant = 4'h2;
  env.configure(1, g_local, cfg);
  g_far = pick_group();
  tree_group(g_far, OP_XOR, 4'h2, 5'b01101, 3);
  foreach (tree_groups[i]) spawn_group(tree_groups[i], 1, 10);
  wait_workers();

  // open episodes on the groups through hub 1, traffic on the rest
  open_episode(g_chain, 0, last_member(g_chain, 0));
  open_episode(g_pair, 0, last_member(g_pair, 0));
  open_episode(g_local, 1, last_member(g_local, 1));
  spawn_group(g_far, 15, 30);
  env.wait_cycles($urandom_range(400, 100));
  for (int m = 0; m < member_count; m++) if (env.model.mem[1][m].pending) pending_member = m;

  tolerate_aborts(g_chain, 1'b1);
  tolerate_aborts(g_pair, 1'b1);
  model_cut(LINK_ROOT_HUB1, 1'b1);
  model_cut(LINK_HUB1_HUB4, 1'b1);
  env.model.link_down(0, 0, env.cycle);
  env.model.link_down(1, 0, env.cycle);
  reset_one_hub(1);

  // the first cycle after the reset
  fork
    env.reg_read(1, REG_PRESCALE, data);
    env.arrive(1, 2, g_local, 64'h1, 1'b1, resp, 4'h2);
    if (pending_member >= 0) env.read_status(1, pending_member, status);
  join
  env.check(data == PRESCALE_RESET, $sformatf("PRESCALE %0d after reset", data));
  env.wait_init(1);
  env.wait_link_lost(0, 0);
  env.wait_link_lost(4, PORT_PARENT);
  wait_sweep_done(0);
  wait_sweep_done(4);
  tolerate_aborts(g_chain, 1'b0);
  tolerate_aborts(g_pair, 1'b0);
  await_group(g_chain);
  await_group(g_pair);
  expect_fault(0, 32'h1, 32'h1);
  expect_fault(4, 32'h10, 32'h10);
  env.reg_expect(1, REG_FAULT, 32'h0);

  // software brings hub 1 back
  reprogram_hub(1, g_chain);
  reprogram_hub(1, g_pair);
  cfg.member_mask = tree_members[g_local][1];
  env.configure(1, g_local, cfg);
  enable_link(LINK_ROOT_HUB1);
  enable_link(LINK_HUB1_HUB4);
  wait_link_active(LINK_ROOT_HUB1, 20000);
  wait_link_active(LINK_HUB1_HUB4, 20000);
  model_cut(LINK_ROOT_HUB1, 1'b0);
  model_cut(LINK_HUB1_HUB4, 1'b0);
  wait_workers();
  realign_tree(g_chain);
  realign_tree(g_pair);
  foreach (tree_groups[i]) spawn_group(tree_groups[i], 3, 10);
  wait_workers();
  check_tree();
endtask

// retrain of root port 1 alone
task automatic test_port_retrain_access();
  int g_link, g_other, g_root;
  int member, root_member;
  logic [1:0] resp_link, resp_root;
  logic [31:0] data;
  boot_tree();
  enable_irqs();
  g_link = pick_group();
  tree_group(g_link, OP_AND, 4'h8, 5'b00101, 3);
  g_other = pick_group();
  tree_group(g_other, OP_ADD, 4'h8, 5'b01001, 3);
  g_root = pick_group();
  tree_group(g_root, OP_ADD, 4'h8, 5'b00001, 3);
  spawn_group(g_link, 1, 10);
  spawn_group(g_root, 1, 10);
  wait_workers();

  env.axi[0].quiet_timing();
  spawn_group(g_other, 10, 30);
  env.wait_cycles($urandom_range(400, 100));
  member = last_member(g_link, 0);
  root_member = last_member(g_root, 0);
  env.reg_write(0, env.link_reg(1, REG_LINK_CTRL), 32'h3);
  env.model.link_down(0, 1, env.cycle);
  fork
    env.arrive(0, member, g_link, 64'h3, 1'b0, resp_link, 4'h8);
    env.arrive(0, root_member, g_root, 64'h4, 1'b0, resp_root, 4'h8);
    env.reg_read(0, env.link_reg(1, REG_LINK_STATUS), data);
  join
  env.check(link_state_e'(data[1:0]) != LINK_ACTIVE, "port 1 still ACTIVE after the retrain write");
  env.await_outcome(0, member, 1'b0);
  env.wait_link_lost(2, PORT_PARENT, 2000);
  wait_link_active(LINK_ROOT_HUB2, 20000);
  wait_sweep_done(0);
  wait_sweep_done(2);
  expect_fault(0, 32'h2, 32'h2);
  expect_fault(2, 32'h10, 32'h10);

  realign_tree(g_link);
  spawn_group(g_link, 3, 10);
  for (int m = 0; m < member_count; m++)
    if (tree_members[g_root][0][m] && m != root_member) env.spawn_arrival(0, m, g_root, 64'(m), 10, 1'b1);
  env.await_outcome(0, root_member, 1'b0);
  wait_workers();
  check_tree();
endtask

// root deadlines under a saturated engine
task automatic test_timeout_saturated();
  int traffic[8];
  int probes[3] = '{0, NUM_GROUPS / 2, NUM_GROUPS - 1};
  int timeout = 40;
  longint bound = longint'(timeout + 1) * PRESCALE_MIN + NUM_GROUPS * SCAN_GAP_MAX + 200;
  process saturators[$];
  boot_tree();
  enable_irqs();
  env.reg_write(0, REG_PRESCALE, PRESCALE_MIN - 1, AXI_SLVERR);
  env.reg_write(0, REG_PRESCALE, PRESCALE_MIN);
  env.reg_write(0, REG_TIMEOUT0, timeout);
  env.axi[0].quiet_timing();
  foreach (probes[i]) used_groups[probes[i]] = 1;
  foreach (traffic[i]) begin
    traffic[i] = pick_group();
    tree_group_exact(traffic[i], OP_ADD, 4'h1, 5'b00001, 7);
  end
  foreach (probes[i]) tree_group_exact(probes[i], OP_OR, 4'h1, 5'b00001, 2, 0);

  // every traffic member arrives again as soon as it is woken
  foreach (traffic[i])
    for (int m = 0; m < member_count; m++)
      if (tree_members[traffic[i]][0][m]) begin
        automatic int g = traffic[i];
        automatic int member = m;
        fork
          begin
            saturators.push_back(process::self());
            forever begin
              logic [1:0] resp;
              env.arrive(0, member, g, ddb_env::random_operand(OP_ADD), 1'b1, resp, 4'h1);
              env.wait_wake(0, member, 50000);
            end
          end
        join_none
      end
  env.wait_cycles(500);

  foreach (probes[i]) begin
    int g = probes[i];
    int first = -1;
    longint waited;
    logic [1:0] resp;
    longint arrivals_before = env.accepted_arrivals[0];
    longint start;
    for (int m = 0; m < member_count; m++) if (tree_members[g][0][m] && first < 0) first = m;
    tolerate_aborts(g, 1'b1);
    env.arrive(0, first, g, 64'h1, 1'b1, resp, 4'h1);
    start = env.accept_cycle[0][first];
    env.wait_wake(0, first, int'(bound) + 1000);
    waited = env.rise_cycle[0][first] - start;
    $display("group %0d: aborted %0d cycles after arming, bound %0d, %0.3f arrivals per cycle meanwhile", g, waited,
             bound, real'(env.accepted_arrivals[0] - arrivals_before) / real'(env.cycle - start));
    env.check(waited >= longint'(timeout - 1) * PRESCALE_MIN && waited <= bound,
              $sformatf("group %0d: timeout abort %0d cycles after arming", g, waited));
    env.model.abort_group(0, g, CAUSE_TIMEOUT, -1, env.cycle);
    tolerate_aborts(g, 1'b0);
    env.await_outcome(0, first, 1'b1);
  end

  foreach (saturators[i]) saturators[i].kill();
  env.wait_cycles(2000);
  env.reg_expect(0, REG_TIMEOUT_COUNT, env.model.timeout_count[0]);
  expect_fault(0, 32'h100, 32'h100);
  foreach (probes[i]) env.check_group(0, probes[i]);
  for (int h = 0; h < hub_count; h++) env.check_wakes(h);
endtask

// a timeout at every hub position
task automatic test_timeout_positions();
  int positions[4] = '{0, 1, 2, 4};
  boot_tree();
  enable_irqs();
  foreach (positions[i]) begin
    int p = positions[i];
    int g = pick_group();
    int skip;
    env.reg_write(p, REG_PRESCALE, PRESCALE_MIN);
    env.reg_write(p, REG_TIMEOUT0, 8);
    tree_group_exact(g, OP_ADD, 4'(i + 1), 5'b11111, 2, p);
    spawn_group(g, 1, 10);
    wait_workers();

    skip = last_member(g, p);
    tolerate_aborts(g, 1'b1);
    open_episode(g, p, skip);
    env.wait_cycles(NUM_GROUPS * SCAN_GAP_MAX / 8 + 24 * PRESCALE_MIN + 600);
    env.model.abort_group(p, g, CAUSE_TIMEOUT, -1, env.cycle);
    tolerate_aborts(g, 1'b0);
    await_group(g);
    check_groups(g);
    for (int h = 0; h < hub_count; h++) env.reg_expect(h, REG_TIMEOUT_COUNT, env.model.timeout_count[h]);
    expect_fault(p, 32'h100, 32'h100);
    clear_faults(p);

    // a long deadline from here on, so that the episodes below never race it
    env.reg_write(p, REG_TIMEOUT0, 1000);
    realign_tree(g);
    spawn_group(g, 2, 10);
    wait_workers();
  end
  check_tree();
endtask

// failover of hub 4 and route changes
task automatic test_failover();
  int g_chain, g_idle, g_far, g_pair;
  int root_member;
  logic [31:0] data;
  boot_tree();
  enable_irqs();
  if (BACKUP_EN) begin
    enable_link(LINK_BACKUP);
    wait_link_active(LINK_BACKUP, 20000);
  end
  g_chain = pick_group();
  tree_group(g_chain, OP_ADD, 4'hc, 5'b10011, 3);
  g_idle = pick_group();
  tree_group(g_idle, OP_OR, 4'hc, 5'b10011, 2);
  g_pair = pick_group();
  tree_group(g_pair, OP_MIN_U, 4'hc, 5'b00011, 2);
  g_far = pick_group();
  tree_group(g_far, OP_XOR, 4'hc, 5'b01101, 3);
  foreach (tree_groups[i]) spawn_group(tree_groups[i], 1, 10);
  wait_workers();
  expect_route(4, 1'b0);

  // primary parent lost in mid-episode
  spawn_group(g_far, 8, 40);
  root_member = last_member(g_chain, 0);
  open_episode(g_chain, 0, root_member);
  env.wait_cycles(300);
  tolerate_aborts(g_chain, 1'b1);
  tolerate_aborts(g_idle, 1'b1);
  model_cut(LINK_HUB1_HUB4, 1'b1);
  u_tree.link_en[LINK_HUB1_HUB4] = 1'b0;
  env.model.link_down(1, 0, env.cycle);
  env.wait_link_lost(1, 0);
  env.wait_link_lost(4, PORT_PARENT);
  wait_sweep_done(1);
  wait_sweep_done(4);
  env.wait_cycles(20);
  tolerate_aborts(g_chain, 1'b0);
  tolerate_aborts(g_idle, 1'b0);
  await_group(g_chain);
  check_groups(g_chain);
  check_groups(g_idle);
  env.check_group(0, g_pair);
  env.check_group(1, g_pair);
  expect_fault(1, 32'h1, 32'h1);
  env.reg_read(4, REG_FAULT, data);
  $display("hub 4 REG_FAULT %03h after the loss of its primary parent", data);
  wait_workers();

  if (!BACKUP_EN) begin
    expect_route(4, 1'b0);
    expect_fault(4, 32'hc30, 32'h010);
    env.reg_write(4, REG_ROUTE, 32'h1);
    expect_route(4, 1'b0);
    u_tree.link_en[LINK_HUB1_HUB4] = 1'b1;
    wait_link_active(LINK_HUB1_HUB4, 20000);
    model_cut(LINK_HUB1_HUB4, 1'b0);
    wait_sweep_done(1);
    wait_sweep_done(4);
    realign_tree(g_chain);
    realign_tree(g_idle);
    foreach (tree_groups[i]) spawn_group(tree_groups[i], 3, 10);
    wait_workers();
    check_tree();
    return;
  end

  // later episodes over the backup, once its retrain for the route change is over
  expect_route(4, 1'b1);
  expect_fault(4, 32'hc30, 32'h410);
  wait_link_active(LINK_BACKUP, 20000);
  wait_sweep_done(0);
  expect_fault(0, 32'h8, 32'h8);
  env.model.connect(0, 3, 4);
  rewrite_children(0, g_chain, 4'b1001);
  rewrite_children(1, g_chain, 4'b0000);
  rewrite_children(0, g_idle, 4'b1001);
  rewrite_children(1, g_idle, 4'b0000);
  realign_tree(g_chain);
  realign_tree(g_idle);
  foreach (tree_groups[i]) spawn_group(tree_groups[i], 3, 10);
  wait_workers();
  check_tree();

  // backup lost as well in mid-episode
  clear_faults(4);
  clear_faults(0);
  open_episode(g_chain, 0, root_member);
  env.wait_cycles(300);
  tolerate_aborts(g_chain, 1'b1);
  tolerate_aborts(g_idle, 1'b1);
  env.model.cut[0][3] = 1'b1;
  u_tree.link_en[LINK_BACKUP] = 1'b0;
  env.model.link_down(0, 3, env.cycle);
  env.wait_link_lost(0, 3);
  env.wait_link_lost(4, PORT_BACKUP);
  wait_sweep_done(0);
  wait_sweep_done(4);
  env.wait_cycles(20);
  tolerate_aborts(g_chain, 1'b0);
  tolerate_aborts(g_idle, 1'b0);
  await_group(g_chain);
  check_groups(g_chain);
  check_groups(g_idle);
  expect_route(4, 1'b1);
  expect_fault(4, 32'hc30, 32'h820);
  expect_fault(0, 32'h8, 32'h8);

  // primary back but unused
  u_tree.link_en[LINK_HUB1_HUB4] = 1'b1;
  wait_link_active(LINK_HUB1_HUB4, 20000);
  model_cut(LINK_HUB1_HUB4, 1'b0);
  env.wait_cycles(200);
  expect_route(4, 1'b1);
  check_groups(g_chain);
  check_groups(g_idle);

  // software route change to the primary
  clear_faults(4);
  clear_faults(1);
  env.reg_write(4, REG_ROUTE, 32'h0);
  env.model.connect(1, 0, 4);
  expect_route(4, 1'b0);
  env.wait_cycles(100);
  wait_link_active(LINK_HUB1_HUB4, 20000);
  wait_sweep_done(1);
  expect_fault(1, 32'h1, 32'h1);
  rewrite_children(0, g_chain, 4'b0001);
  rewrite_children(1, g_chain, 4'b0001);
  rewrite_children(0, g_idle, 4'b0001);
  rewrite_children(1, g_idle, 4'b0001);
  realign_tree(g_chain);
  realign_tree(g_idle);
  foreach (tree_groups[i]) spawn_group(tree_groups[i], 3, 10);
  wait_workers();
  expect_fault(4, 32'hc00, 32'h0);
  u_tree.link_en[LINK_BACKUP] = 1'b1;
  env.model.cut[0][3] = 1'b0;
  wait_link_active(LINK_BACKUP, 20000);
  check_tree();

  // software route change to the healthy backup
  env.group_cmd(4, g_chain, CMD_QUIESCE);
  env.group_cmd(4, g_idle, CMD_QUIESCE);
  clear_faults(4);
  env.reg_write(4, REG_ROUTE, 32'h1);
  model_cut(LINK_HUB1_HUB4, 1'b1);
  env.model.link_down(1, 0, env.cycle);
  env.model.connect(0, 3, 4);
  expect_route(4, 1'b1);
  env.wait_cycles(100);
  wait_link_active(LINK_HUB1_HUB4, 20000);
  wait_link_active(LINK_BACKUP, 20000);
  wait_sweep_done(0);
  wait_sweep_done(1);
  wait_sweep_done(4);
  expect_fault(4, 32'hc30, 32'h010);
  model_cut(LINK_HUB1_HUB4, 1'b0);
  rewrite_children(0, g_chain, 4'b1001);
  rewrite_children(1, g_chain, 4'b0000);
  rewrite_children(0, g_idle, 4'b1001);
  rewrite_children(1, g_idle, 4'b0000);
  realign_tree(g_chain);
  realign_tree(g_idle);
  foreach (tree_groups[i]) spawn_group(tree_groups[i], 3, 10);
  wait_workers();
  check_tree();
endtask

// quiesce while a release travels down
task automatic test_reconfig_release_in_flight();
  int g, g_other;
  int targets[2] = '{1, 4};
  int delays[5] = '{0, 6, 12, 20, 32};
  boot_tree();
  enable_irqs();
  g = pick_group();
  tree_group_exact(g, OP_ADD, 4'ha, 5'b10011, 2);
  g_other = pick_group();
  tree_group(g_other, OP_MAX_S, 4'ha, 5'b01101, 3);
  spawn_group(g, 1, 10);
  wait_workers();

  foreach (targets[t])
    foreach (delays[d]) begin
      int h = targets[t];
      int root_member = last_member(g, 0);
      logic [1:0] resp, quiesce_resp;
      bit ok;
      gcfg_t cfg = '0;
      spawn_group(g_other, 3, 40);
      open_episode(g, 0, root_member);
      env.wait_cycles(300);
      fork
        env.arrive(0, root_member, g, 64'h77, 1'b1, resp, 4'ha);
        begin
          env.wait_cycles(delays[d]);
          env.lite[h].write(REG_GCMD, {20'h0, 4'(CMD_QUIESCE), 8'(g)}, quiesce_resp);
        end
      join
      ok = env.model.command(h, g, CMD_QUIESCE, cfg, env.cycle);
      env.check(ok && quiesce_resp == AXI_OKAY, $sformatf("hub %0d: quiesce %0d cycles after the completing arrival answered %0d",
                                                          h, delays[d], quiesce_resp));
      if (quiesce_resp == AXI_OKAY) env.wait_drain(h);
      await_group(g);
      check_groups(g);
      env.check(env.model.grp[h][g].state == GS_QUIESCED && env.model.grp[h][g].cause == CAUSE_RECONFIG,
                "quiesced hub state in the model");
      realign_tree(g);
      spawn_group(g, 1, 10);
      wait_workers();
    end
  check_tree();
endtask

// reconfiguration of one group under traffic on seven
task automatic test_reconfig_under_traffic();
  int busy[7];
  int g;
  int window = 5000;
  int released_before, released_during;
  longint start;
  bit ok;
  gcfg_t cfg = '0;
  boot_tree();
  enable_irqs();
  g = pick_group();
  tree_group(g, OP_ADD, 4'h6, 5'b11111, 2);
  foreach (busy[i]) begin
    busy[i] = pick_group();
    tree_group(busy[i], (i % 2) ? OP_XOR : OP_ADD, 4'h6, 5'b11111, 2);
  end
  spawn_group(g, 2, 10);
  wait_workers();
  foreach (busy[i]) spawn_group(busy[i], 1000, 20);
  env.wait_cycles(1000);

  released_before = 0;
  foreach (busy[i]) released_before -= env.model.grp[0][busy[i]].releases;
  env.wait_cycles(window);
  foreach (busy[i]) released_before += env.model.grp[0][busy[i]].releases;

  start = env.cycle;
  released_during = 0;
  foreach (busy[i]) released_during -= env.model.grp[0][busy[i]].releases;
  env.group_command(4, g, CMD_QUIESCE, cfg, ok);
  tree_members[g][4] = take_members(4, 3);
  cfg.member_mask = tree_members[g][4];
  cfg.op = OP_ADD;
  cfg.tenant = 4'h6;
  env.group_command(4, g, CMD_WRITE, cfg, ok);
  env.check(ok, "rewrite of the quiesced leaf refused");
  realign_tree(g);
  $display("reconfiguration took %0d cycles", env.cycle - start);
  spawn_group(g, 3, 10);
  env.wait_cycles(int'(start + window - env.cycle));
  foreach (busy[i]) released_during += env.model.grp[0][busy[i]].releases;
  $display("releases of the seven busy groups: %0d in %0d cycles before, %0d in %0d cycles during",
           released_before, window, released_during, window);
  env.check(released_during * 100 >= released_before * 85, "the other groups slowed down during the reconfiguration");

  env.kill_workers();
  env.wait_cycles(3000);
  check_tree();
endtask
