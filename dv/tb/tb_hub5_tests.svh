// a random subtree of the root; hub 4 needs hub 1 above it
function automatic logic [NUM_HUBS-1:0] random_hubs();
  logic [NUM_HUBS-1:0] hubs = NUM_HUBS'($urandom) | 1;
  if (hubs[4]) hubs[1] = 1'b1;
  return hubs;
endfunction

// tests

task automatic test_tree_all_ops();
  op_e ops[$] = {OP_NONE, OP_ADD, OP_MIN_S, OP_MIN_U, OP_MAX_S, OP_MAX_U, OP_AND, OP_OR, OP_XOR};
  if (FP32_EN) ops.push_back(OP_FMAX);
  boot_tree();
  foreach (ops[i]) tree_group(pick_group(), ops[i], 4'($urandom), random_hubs(), 4);
  foreach (tree_groups[i]) spawn_group(tree_groups[i], 5, 30);
  wait_workers();
  check_tree();
endtask

task automatic test_link_corrupt();
  int rates[2] = '{100, 1000};
  boot_tree();
  foreach (rates[r]) begin
    int first = tree_groups.size();
    set_corruption(rates[r]);
    for (int k = 0; k < hub_count - 1; k++) tree_group(pick_group(), (k % 2) ? OP_ADD : OP_XOR, 4'h3, 5'h1f, 3);
    for (int i = first; i < tree_groups.size(); i++) spawn_group(tree_groups[i], (r == 0) ? 20 : 30, 20);
    wait_workers();
    $display("corruption 1 in %0d flits:", rates[r]);
    report_links();
  end
  set_corruption(0);
  env.wait_cycles(500);
  check_tree();
  for (int h = 0; h < hub_count; h++) env.reg_expect(h, REG_STALE_COUNT, 0);
endtask

// one direction of link 0 corrupted until both ends give up (root to hub 1)
task automatic test_link_one_way_down();
  int g;
  logic [NUM_HUBS-1:0] hubs = 5'b10011;
  int last_member;
  logic [1:0] resp;
  boot_tree();
  g = pick_group();
  tree_group(g, OP_ADD, 4'h5, hubs, 3);
  spawn_group(g, 2, 10);
  wait_workers();

  // everyone but one root member arrives, waiting
  for (int m = 0; m < member_count; m++) if (tree_members[g][0][m]) last_member = m;
  for (int h = 0; h < hub_count; h++)
    for (int m = 0; m < member_count; m++)
      if (tree_members[g][h][m] && !(h == 0 && m == last_member)) env.arrive(h, m, g, 64'(m + 1), 1'b1, resp, 4'h5);
  env.wait_cycles(300);

  // the release from the root never gets through
  env.model.cut[0][0] = 1'b1;
  u_tree.corrupt_ab[0] = 1;
  tolerate_aborts(g, 1'b1);
  env.arrive(0, last_member, g, 64'h100, 1'b1, resp, 4'h5);
  env.wait_link_lost(0, 0);
  env.wait_link_lost(1, PORT_PARENT);
  env.wait_cycles(4 * NUM_GROUPS + 200);
  env.model.link_down(0, 0, env.cycle);
  env.model.cut[0][0] = 1'b0;
  tolerate_aborts(g, 1'b0);
  for (int h = 0; h < hub_count; h++)
    for (int m = 0; m < member_count; m++) if (tree_members[g][h][m]) env.await_outcome(h, m, 1'b1);
  env.reg_expect(0, REG_FAULT, 32'h1, 32'h1);
  env.reg_expect(1, REG_FAULT, 32'h10, 32'h10);

  // healed: realign and run again
  u_tree.corrupt_ab[0] = 0;
  wait_link_active(0, 20000);
  realign(g);
  spawn_group(g, 2, 10);
  wait_workers();
  check_tree();
endtask

// idle groups on a lost link split their epochs until software realigns them
task automatic test_link_loss_idle_groups();
  int g_lost, g_other;
  boot_tree();
  g_lost = pick_group();
  tree_group(g_lost, OP_MAX_S, 4'h1, 5'b10111, 3);
  g_other = pick_group();
  tree_group(g_other, OP_ADD, 4'h1, 5'b01001, 3);
  spawn_group(g_lost, 2, 10);
  spawn_group(g_other, 2, 10);
  wait_workers();

  // the other group keeps running while link 0 is lost and comes back
  spawn_group(g_other, 8, 40);
  u_tree.link_en[0] = 1'b0;
  env.model.link_down(0, 0, env.cycle);
  env.wait_cycles(300);
  u_tree.link_en[0] = 1'b1;
  wait_link_active(0, 20000);
  wait_workers();
  foreach (tree_groups[i])
    for (int h = 0; h < hub_count; h++) if (tree_hubs[tree_groups[i]][h]) env.check_group(h, tree_groups[i]);

  realign(g_lost);
  spawn_group(g_lost, 3, 10);
  spawn_group(g_other, 2, 10);
  wait_workers();
  check_tree();
endtask

// after a timeout at the root, the leaves are re-armed first and abort the tree again
task automatic test_rearm_leaves_first();
  int g;
  int skip;
  logic [1:0] resp;
  boot_tree();
  g = pick_group();
  tree_group(g, OP_OR, 4'h2, 5'h1f, 2, 1);
  spawn_group(g, 2, 10);
  wait_workers();

  // The short deadline is set only now, because an episode over three levels can take longer than
  // 4 ticks at the root and would then be aborted.
  env.reg_write(0, REG_PRESCALE, PRESCALE_MIN);
  env.reg_write(0, REG_TIMEOUT0, 4);

  // every member but one at the root arrives; the root times out
  for (int m = 0; m < member_count; m++) if (tree_members[g][0][m]) skip = m;
  tolerate_aborts(g, 1'b1);
  for (int h = 0; h < hub_count; h++)
    for (int m = 0; m < member_count; m++)
      if (tree_members[g][h][m] && !(h == 0 && m == skip)) env.arrive(h, m, g, 64'(1 << m), 1'b1, resp, 4'h2);
  env.wait_cycles(4 * NUM_GROUPS + 16 * PRESCALE_MIN + 400);
  env.model.abort_group(0, g, CAUSE_TIMEOUT, -1, env.cycle);
  tolerate_aborts(g, 1'b0);
  for (int h = 0; h < hub_count; h++)
    for (int m = 0; m < member_count; m++)
      if (tree_members[g][h][m] && !(h == 0 && m == skip)) env.await_outcome(h, m, 1'b1);

  // leaves first: each completing leaf aborts the whole tree again
  foreach (LINK_CHILD[l]) begin
    int leaf = LINK_CHILD[l];
    if (!primary_link(l) || leaf == 1) continue;
    env.group_cmd(leaf, g, CMD_REARM);
    for (int m = 0; m < member_count; m++) if (tree_members[g][leaf][m]) env.arrive(leaf, m, g, 64'h1, 1'b1, resp, 4'h2);
    for (int m = 0; m < member_count; m++) if (tree_members[g][leaf][m]) env.await_outcome(leaf, m, 1'b1);
    env.wait_cycles(400);
    for (int h = 0; h < hub_count; h++) env.check_group(h, g);
  end

  // root first, then every hub: the tree completes again
  env.group_cmd(0, g, CMD_REARM);
  for (int h = 1; h < hub_count; h++) if (env.model.grp[h][g].state == GS_ABORTED) env.group_cmd(h, g, CMD_REARM);
  spawn_group(g, 3, 10);
  wait_workers();
  check_tree();
endtask

// a software retrain of link 1 while other groups run
task automatic test_link_retrain_mid_traffic();
  int g_link, g_other;
  logic [1:0] resp;
  int member = -1;
  boot_tree();
  g_link = pick_group();
  tree_group(g_link, OP_MIN_U, 4'h6, 5'b00101, 3);
  g_other = pick_group();
  tree_group(g_other, OP_XOR, 4'h6, 5'b11011, 3);
  spawn_group(g_link, 2, 10);
  wait_workers();

  spawn_group(g_other, 10, 30);
  env.wait_cycles($urandom_range(600, 100));
  env.reg_write(0, env.link_reg(1, REG_LINK_CTRL), 32'h3);
  env.model.link_down(0, 1, env.cycle);
  env.wait_link_lost(2, PORT_PARENT, 2000);
  wait_link_active(1, 20000);

  // an arrival right after the link is back finds the group aborted
  for (int m = 0; m < member_count; m++) if (tree_members[g_link][2][m]) member = m;
  env.arrive(2, member, g_link, 64'h7, 1'b0, resp, 4'h6);
  env.await_outcome(2, member, 1'b0);
  realign(g_link);
  spawn_group(g_link, 3, 10);
  wait_workers();
  check_tree();
endtask

// a leaf quiesces an open episode, which aborts it across the tree, and rejoins with new members
// while another group runs throughout
task automatic test_reconfig_tree();
  int g;
  int g_other;
  int leaf = 4;
  int waiting[$];
  int other_before;
  int drain_cycles = 0;
  logic [1:0] resp;
  bit ok;
  gcfg_t cfg = '0;
  boot_tree();
  g = pick_group();
  tree_group(g, OP_ADD, 4'h5, 5'b10011, 3);
  g_other = pick_group();
  tree_group(g_other, OP_XOR, 4'h6, 5'b01101, 3);
  spawn_group(g, 2, 10);
  wait_workers();
  spawn_group(g_other, 12, 40);

  // an open episode in which the root's members wait
  tolerate_aborts(g, 1'b1);
  for (int m = 0; m < member_count; m++) begin
    if (!tree_members[g][0][m]) continue;
    env.arrive(0, m, g, 64'(m + 1), 1'b1, resp, 4'h5);
    env.check(resp == AXI_OKAY, "root arrival refused");
    waiting.push_back(m);
  end
  env.wait_cycles(100);

  // the leaf's abort goes up the tree, and its drain waits for the parent link's acknowledgment
  other_before = env.model.grp[0][g_other].releases;
  fork
    forever begin
      @(posedge clk);
      if (u_tree.g_hub[4].u_hub.u_hub.u_reconfig.busy_o) drain_cycles++;
    end
  join_none
  env.group_command(leaf, g, CMD_QUIESCE, cfg, ok);
  env.check(ok, "quiesce at the leaf refused");
  $display("leaf drain: %0d cycles", drain_cycles);
  env.check(drain_cycles >= 16, $sformatf("drain of %0d cycles did not wait for the parent link",
                                          drain_cycles));
  foreach (waiting[i]) env.await_outcome(0, waiting[i], 1'b1);
  tolerate_aborts(g, 1'b0);
  env.check(env.model.grp[leaf][g].state == GS_QUIESCED && env.model.grp[0][g].state == GS_ABORTED,
            "group states after the quiesce");
  for (int h = 0; h < hub_count; h++) if (tree_hubs[g][h]) env.check_group(h, g);

  // new members at the leaf, one epoch for the tree, then the leaf re-enabled last
  tree_members[g][leaf] = take_members(leaf, 2);
  cfg.member_mask = tree_members[g][leaf];
  cfg.op = OP_ADD;
  cfg.tenant = 4'h5;
  env.group_command(leaf, g, CMD_WRITE, cfg, ok);
  env.check(ok, "rewrite of the quiesced leaf refused");
  realign(g);
  env.group_cmd(leaf, g, CMD_REENABLE);
  spawn_group(g, 3, 10);
  wait_workers();
  env.check(env.model.grp[0][g_other].releases > other_before,
            "the other group made no progress during the reconfiguration");
  check_tree();
endtask

// the leaf's parent link fails while the leaf drains, and the port counts as drained
task automatic test_reconfig_link_loss();
  int g;
  int leaf = 4;
  int link = 3;
  int g_idle;
  int drain_cycles = 0;
  logic [31:0] status;
  logic [1:0] resp;
  bit ok;
  gcfg_t cfg = '0;
  boot_tree();
  g = pick_group();
  tree_group(g, OP_MAX_U, 4'h4, 5'b10011, 3);
  g_idle = pick_group();
  tree_group(g_idle, OP_OR, 4'h2, 5'b10011, 2);
  spawn_group(g, 2, 10);
  wait_workers();

  // every flit from the leaf to its parent is corrupted, so the leaf's abort is never acknowledged
  tolerate_aborts(g, 1'b1);
  for (int m = 0; m < member_count; m++) begin
    if (!tree_members[g][0][m]) continue;
    env.arrive(0, m, g, 64'(m + 1), 1'b1, resp, 4'h4);
  end
  env.wait_cycles(100);
  env.model.cut[LINK_PARENT[link]][LINK_PARENT_PORT[link]] = 1'b1;
  u_tree.corrupt_ba[link] = 1;
  fork
    forever begin
      @(posedge clk);
      if (u_tree.g_hub[4].u_hub.u_hub.u_reconfig.busy_o) drain_cycles++;
    end
  join_none
  env.lite[leaf].write(REG_GCMD, {20'h0, 4'(CMD_QUIESCE), 8'(g)}, resp);
  ok = env.model.command(leaf, g, CMD_QUIESCE, cfg, env.cycle);
  env.check(ok && resp == AXI_OKAY, "quiesce at the leaf refused");

  // a second quiesce during the drain is accepted and drains after the first
  env.lite[leaf].write(REG_GCMD, {20'h0, 4'(CMD_QUIESCE), 8'(g_idle)}, resp);
  ok = env.model.command(leaf, g_idle, CMD_QUIESCE, cfg, env.cycle);
  env.check(ok && resp == AXI_OKAY, "second quiesce refused during a drain");
  env.reg_read(leaf, REG_STATUS, status);
  env.check(status[3], "REG_STATUS drain bit clear during the drain");
  env.wait_drain(leaf);
  $display("leaf drain over a failing link: %0d cycles", drain_cycles);
  env.check(drain_cycles > 96, "drain ended before the link gave up");
  env.wait_link_lost(LINK_PARENT[link], LINK_PARENT_PORT[link]);
  env.wait_link_lost(leaf, PORT_PARENT);
  env.model.link_down(LINK_PARENT[link], LINK_PARENT_PORT[link], env.cycle);
  u_tree.corrupt_ba[link] = 0;
  env.model.cut[LINK_PARENT[link]][LINK_PARENT_PORT[link]] = 1'b0;
  wait_link_active(link, 20000);
  env.wait_cycles(200);
  tolerate_aborts(g, 1'b0);
  for (int h = 0; h < hub_count; h++) if (tree_hubs[g][h]) env.check_group(h, g);

  // the tree rejoins with the leaf re-enabled last
  realign(g);
  env.group_cmd(leaf, g, CMD_REENABLE);
  spawn_group(g, 3, 10);
  wait_workers();
  check_tree();
endtask

task automatic run_test(string name);
  case (name)
    "tree_all_ops": test_tree_all_ops();
    "link_corrupt": test_link_corrupt();
    "link_one_way_down": test_link_one_way_down();
    "link_loss_idle_groups": test_link_loss_idle_groups();
    "rearm_leaves_first": test_rearm_leaves_first();
    "link_retrain_mid_traffic": test_link_retrain_mid_traffic();
    "reconfig_tree": test_reconfig_tree();
    "reconfig_link_loss": test_reconfig_link_loss();
    "tree_fp32": test_tree_fp32("hub5");
    "fadd_inf_zero": test_tree_fadd_inf_zero();
    "fadd_all_groups": test_fadd_all_groups();
    "fadd_abort_during_fold": test_fadd_abort_during_fold();
    "quiesce_aborted_tree": test_quiesce_aborted_tree();
    "release_child_down": test_release_child_down();
    "arrive_unmapped_child": test_arrive_unmapped_child();
    "abort_delayed_rearm": test_abort_delayed_rearm();
    "link_loss_realign": test_link_loss_realign();
    "hub_reset_realign": test_hub_reset_realign();
    "port_retrain_access": test_port_retrain_access();
    "timeout_saturated": test_timeout_saturated();
    "timeout_positions": test_timeout_positions();
    "failover": test_failover();
    "reconfig_release_in_flight": test_reconfig_release_in_flight();
    "reconfig_under_traffic": test_reconfig_under_traffic();
    "link_lost_ack": test_link_lost_ack();
    "early_arrive": test_early_arrive();
    "early_release": test_early_release();
    "early_group_flip": test_early_group_flip();
    "early_back_to_back": test_early_back_to_back();
    "quiesce_complete_subtree": test_quiesce_complete_subtree();
    "quiesce_port_lost": test_quiesce_port_lost();
    "op_mismatch_rearm": test_op_mismatch_rearm();
    "grd_acc_open_fadd": test_grd_acc_open_fadd();
    "fadd_abort_race_child": test_fadd_abort_race_child();
    "fadd_abort_race_down_port": test_fadd_abort_race_down_port(26, 1'b0);
    "fadd_abort_race_down_port_window": test_fadd_abort_race_down_port(42, 1'b1);
    "credit_block_idle": test_credit_block_idle();
    "link_loss_event_abort": test_link_loss_event_abort();
    "link_loss_child_arrive": test_link_loss_child_arrive();
    "quiesce_repeated": test_quiesce_repeated();
    "link_both_credit_blocked": test_link_both_credit_blocked();
    "credit_wait_unequal_timers": test_credit_wait_unequal_timers();
    "credit_wait_mid_hub": test_credit_wait_mid_hub();
    "quiesce_while_draining": test_quiesce_while_draining();
    "abort_protocol_errors": test_abort_protocol_errors();
    "mid_parent_down": test_mid_parent_down();
    "parent_down_unaligned_rearm": test_parent_down_unaligned_rearm();
    "quiesce_fifth_retry": test_quiesce_fifth_retry();
    "quiesce_repeat_at_limit": test_quiesce_repeat_at_limit();
    "abort_stale_unmapped": test_abort_stale_unmapped();
    "abort_cause_kept_state": test_abort_cause_kept_state();
    "quiesce_dropped_status": test_quiesce_dropped_status();
    "link_timers_zero": test_link_timers_zero();
    default: begin
      bit found;
      run_half_test(name, found);
      if (!found) $fatal(1, "FAIL %s: no such test in tb_hub5", name);
    end
  endcase
endtask
