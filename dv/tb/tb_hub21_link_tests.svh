// a link is lost while an episode is open: both ends abort, software realigns the tree, and episodes
// complete afterwards, while a group that does not use the link runs throughout
task automatic drop_link_mid_episode(int g, int link);
  int parent = LINK_PARENT[link];
  int port = LINK_PARENT_PORT[link];
  int child = LINK_CHILD[link];
  int last_member = -1;
  logic [1:0] resp;

  // everyone but one root member arrives and waits; the outcomes are read once the model has the loss
  for (int m = 0; m < member_count; m++) if (tree_members[g][0][m]) last_member = m;
  for (int h = 0; h < hub_count; h++)
    for (int m = 0; m < member_count; m++)
      if (tree_members[g][h][m] && !(h == 0 && m == last_member)) begin
        env.arrive(h, m, g, 64'(h * 64 + m), 1'b1, resp, env.model.grp[h][g].tenant);
        env.check(resp == AXI_OKAY, $sformatf("hub %0d member %0d: arrival refused", h, m));
      end
  env.wait_cycles(400);

  // the PHY drops the link at both ends, and the model applies the loss once both ends have swept
  env.model.cut[parent][port] = 1'b1;
  tolerate_aborts(g, 1'b1);
  u_tree.link_en[link] = 1'b0;
  env.wait_link_lost(parent, port);
  env.wait_link_lost(child, PORT_PARENT);
  env.wait_cycles(4 * NUM_GROUPS + 200);
  env.model.link_down(parent, port, env.cycle);
  env.model.cut[parent][port] = 1'b0;
  tolerate_aborts(g, 1'b0);
  env.check(env.model.grp[0][g].state == GS_ABORTED && env.model.grp[child][g].state == GS_ABORTED,
            "the model did not abort the group at both ends");

  for (int h = 0; h < hub_count; h++)
    for (int m = 0; m < member_count; m++)
      if (tree_members[g][h][m] && !(h == 0 && m == last_member)) env.await_outcome(h, m, 1'b1);

  // the last root member finds the group aborted
  env.arrive(0, last_member, g, 64'h1, 1'b0, resp, env.model.grp[0][g].tenant);
  env.check(resp == AXI_SLVERR, "arrival to an aborted group accepted");
  env.await_outcome(0, last_member, 1'b0);

  // back up, realigned from the model's epochs, and running again
  u_tree.link_en[link] = 1'b1;
  wait_link_active(link, 20000);
  for (int h = 0; h < hub_count; h++) if (tree_hubs[g][h]) env.check_group(h, g);
  realign(g);
  spawn_group(g, 3, 10);
endtask

task automatic test_link_drop();
  int g;
  int g_other;
  int leaf_link = 4 + $urandom_range(3, 0);
  int root_link = 1;
  logic [NUM_HUBS-1:0] other_hubs = '0;
  boot_tree();

  // the other group uses mid hub 4 and its leaves only
  other_hubs[0] = 1'b1;
  other_hubs[4] = 1'b1;
  for (int h = 17; h <= 20; h++) other_hubs[h] = 1'b1;
  g = pick_group();
  tree_group(g, OP_ADD, 4'h4, ALL_HUBS, 2);
  g_other = pick_group();
  tree_group(g_other, OP_XOR, 4'h5, other_hubs, 2);
  spawn_group(g, 2, 10);
  spawn_group(g_other, 2, 10);
  wait_workers();

  $display("link %0d lost under mid hub %0d", leaf_link, LINK_PARENT[leaf_link]);
  spawn_group(g_other, 6, 60);
  drop_link_mid_episode(g, leaf_link);
  wait_workers();

  $display("link %0d lost under the root", root_link);
  spawn_group(g_other, 6, 60);
  drop_link_mid_episode(g, root_link);
  wait_workers();

  env.check(env.model.grp[0][g_other].aborts == 0, "the other group was aborted");
  check_tree();
endtask
