`include "ddb_proto_steps.svh"

// link fault below mid hub 1 during a release
task automatic test_link_fault_during_release();
  int g, g_other;
  int mid = 1;
  int leaf = 5;
  int link = 4;
  int root_member;
  logic [1:0] resp;
  boot_tree();
  enable_irqs();
  g = pick_group();
  tree_group_exact(g, OP_ADD, 4'h3, ALL_HUBS, 1);
  g_other = pick_group();
  tree_group(g_other, OP_XOR, 4'h3, 21'h1e01f, 2);
  spawn_group(g, 1, 10);
  wait_workers();

  for (int trial = 0; trial < 2; trial++) begin
    spawn_group(g_other, 4, 40);
    root_member = last_member(g, 0);
    open_episode(g, 0, root_member);
    env.wait_cycles(400);

    tolerate_aborts(g, 1'b1);
    model_cut(link, 1'b1);
    env.arrive(0, root_member, g, 64'h99, 1'b1, resp, 4'h3);
    env.wait_cycles(4 * trial);
    u_tree.link_en[link] = 1'b0;
    env.model.link_down(mid, LINK_PARENT_PORT[link], env.cycle);
    env.wait_link_lost(mid, LINK_PARENT_PORT[link]);
    env.wait_link_lost(leaf, PORT_PARENT);
    wait_sweep_done(mid);
    wait_sweep_done(leaf);
    env.wait_cycles(400);
    tolerate_aborts(g, 1'b0);

    // below the mid hub the release and the sweep race, elsewhere the release has been applied
    for (int h = 0; h < hub_count; h++)
      for (int m = 0; m < member_count; m++) begin
        if (!tree_members[g][h][m]) continue;
        if (h == mid || (h > leaf && h < leaf + 4)) settle_either(h, m, OUT_ABORT_LINK, OUT_ABORT_REMOTE);
        else env.await_outcome(h, m, 1'b1);
      end
    check_groups(g);
    for (int h = 0; h < hub_count; h++)
      env.check(env.model.grp[h][g].sense == 1'b0 && env.model.grp[h][g].epoch == env.model.grp[0][g].epoch,
                $sformatf("hub %0d: model epoch and sense split", h));

    u_tree.link_en[link] = 1'b1;
    wait_link_active(link, 20000);
    model_cut(link, 1'b0);
    realign_tree(g);
    spawn_group(g, 2, 10);
    wait_workers();
  end
  check_tree();
endtask

// a timeout at every hub position
task automatic test_timeout_positions();
  int positions[3] = '{0, 2, 13};
  boot_tree();
  enable_irqs();
  foreach (positions[i]) begin
    int p = positions[i];
    int g = pick_group();
    int skip;
    env.reg_write(p, REG_PRESCALE, PRESCALE_MIN);
    // long enough for the other 41 members to arrive one after another
    env.reg_write(p, REG_TIMEOUT0, 64);
    tree_group_exact(g, OP_MAX_U, 4'(i + 1), ALL_HUBS, 2, p);
    spawn_group(g, 1, 10);
    wait_workers();

    skip = last_member(g, p);
    tolerate_aborts(g, 1'b1);
    open_episode(g, p, skip);
    env.wait_cycles(NUM_GROUPS * SCAN_GAP_MAX / 8 + 80 * PRESCALE_MIN + 800);
    env.model.abort_group(p, g, CAUSE_TIMEOUT, -1, env.cycle);
    tolerate_aborts(g, 1'b0);
    await_group(g);
    check_groups(g);
    for (int h = 0; h < hub_count; h++) env.reg_expect(h, REG_TIMEOUT_COUNT, env.model.timeout_count[h]);
    expect_fault(p, 32'h100, 32'h100);
    clear_faults(p);

    env.reg_write(p, REG_TIMEOUT0, 1000);
    realign_tree(g);
    spawn_group(g, 2, 10);
    wait_workers();
  end
  check_tree();
endtask
