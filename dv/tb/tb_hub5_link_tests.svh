// lost acknowledgment: every flit from hub 1 to hub 4 that acknowledges hub 4's ARRIVE is lost, so hub 4
// replays it and hub 1 receives the same sequence number twice, and then the same for a RELEASE
task automatic test_link_lost_ack();
  int link = 3;
  int g;
  int leaf = LINK_CHILD[link];
  int mid = LINK_PARENT[link];
  int last_member = -1;
  int seq;
  logic [31:0] replays_before;
  logic [31:0] replays_after;
  logic [1:0] resp;
  boot_tree();
  g = pick_group();
  tree_group(g, OP_ADD, 4'h9, 5'b10011, 3);
  spawn_group(g, 3, 10);
  wait_workers();

  // everyone but one leaf member arrives and waits
  for (int m = 0; m < member_count; m++) if (tree_members[g][leaf][m]) last_member = m;
  for (int h = 0; h < hub_count; h++)
    for (int m = 0; m < member_count; m++)
      if (tree_members[g][h][m] && !(h == leaf && m == last_member))
        env.spawn_arrival(h, m, g, 64'(h * 100 + m), 0, 1'b1);
  env.wait_cycles(300);

  // the leaf's next ARRIVE takes the next sequence number of its direction
  seq = (u_tree.last_seq_ba[link] + 1) % 16;
  env.reg_read(leaf, env.link_reg(PORT_PARENT, REG_LINK_REPLAYS), replays_before);
  u_tree.drop_ack_ab[link] = seq;
  env.spawn_arrival(leaf, last_member, g, 64'h55, 0, 1'b1);
  wait_workers();
  u_tree.drop_ack_ab[link] = -1;
  env.reg_read(leaf, env.link_reg(PORT_PARENT, REG_LINK_REPLAYS), replays_after);
  $display("lost ack %0d: %0d flits dropped, ARRIVE delivered %0d times, leaf replays %0d", seq,
           u_tree.dropped_ab[link], u_tree.copies_ab[link], replays_after - replays_before);
  env.check(u_tree.dropped_ab[link] > 0, "no flit carried the acknowledgment");
  env.check(u_tree.drop_missed[link] == 0, "a flit to drop had partly left the PHY model");
  env.check(u_tree.copies_ab[link] >= 2, "the receiver never saw the duplicate sequence number");
  env.check(replays_after > replays_before, "the leaf did not replay its ARRIVE");
  env.check(env.model.grp[0][g].releases == 4, $sformatf("root released %0d episodes, expected 4",
                                                         env.model.grp[0][g].releases));

  // the duplicate changed nothing: the group runs on
  env.wait_cycles(200);
  for (int h = 0; h < hub_count; h++) if (tree_hubs[g][h]) env.check_group(h, g);

  // the other way: hub 4's acknowledgment of the next RELEASE is lost, so hub 4 sees the RELEASE twice
  seq = (u_tree.last_seq_ab[link] + 1) % 16;
  env.reg_read(mid, env.link_reg(LINK_PARENT_PORT[link], REG_LINK_REPLAYS), replays_before);
  u_tree.drop_ack_ba[link] = seq;
  spawn_group(g, 1, 10);
  wait_workers();
  env.wait_cycles(400);
  u_tree.drop_ack_ba[link] = -1;
  env.reg_read(mid, env.link_reg(LINK_PARENT_PORT[link], REG_LINK_REPLAYS), replays_after);
  $display("lost ack %0d: %0d flits dropped, RELEASE delivered %0d times, mid hub replays %0d", seq,
           u_tree.dropped_ba[link], u_tree.copies_ba[link], replays_after - replays_before);
  env.check(u_tree.dropped_ba[link] > 0, "no flit carried the acknowledgment of the RELEASE");
  env.check(u_tree.copies_ba[link] >= 2, "hub 4 never saw the duplicate RELEASE");
  env.check(replays_after > replays_before, "hub 1 did not replay its RELEASE");
  for (int h = 0; h < hub_count; h++) if (tree_hubs[g][h]) env.check_group(h, g);

  spawn_group(g, 3, 10);
  wait_workers();
  check_tree();
  for (int h = 0; h < hub_count; h++) env.reg_expect(h, REG_STALE_COUNT, 0);
  env.reg_expect(mid, REG_FAULT, 32'h0);
  env.reg_expect(leaf, REG_FAULT, 32'h0);
endtask
