// A quiesce of a hub whose group an ABORT from the root has left ABORTED takes it out of service with no
// further abort, so no epoch moves at any hub and the FADD episodes after the re-enable are exact.
task automatic test_quiesce_aborted_tree();
  tree_fadd_config entry;
  int g;
  int counted[$];
  logic [31:0] stale_before[NUM_HUBS];
  logic [1:0] resp;
  boot_tree();
  load_tree_fadd("hub5");
  entry = find_tree_fadd("mid_abort");
  g = pick_group();
  tree_fadd_group(g, entry, 4'h7);
  run_tree_fadd(g, entry.episodes[0], 10, "episode before the abort");

  // part of hub 1 and of hub 4 counted, then a quiesce at the root aborts both
  tolerate_aborts(g, 1'b1);
  for (int m = 0; m < member_count; m += 3) begin
    env.arrive(1, m, g, {$urandom, entry.episodes[1].operand[1][m]}, 1'(m % 2), resp, 4'h7);
    counted.push_back(m);
  end
  env.arrive(4, 1, g, {$urandom, entry.episodes[1].operand[4][1]}, 1'b1, resp, 4'h7);
  env.wait_cycles(20);
  quiesce_now(0, g, resp);
  env.wait_cycles(600);
  tolerate_aborts(g, 1'b0);
  foreach (counted[i]) env.await_outcome(1, counted[i], 1'(counted[i] % 2));
  env.await_outcome(4, 1, 1'b1);
  env.check(env.model.grp[1][g].state == GS_ABORTED && env.model.grp[4][g].state == GS_ABORTED,
            "the root's quiesce did not abort hubs 1 and 4 in the model");
  for (int h = 0; h < hub_count; h++) begin
    if (tree_hubs[g][h]) env.check_group(h, g);
    env.reg_read(h, REG_STALE_COUNT, stale_before[h]);
  end

  // the quiesce of the aborted mid hub sends nothing, which the epochs and stale counts show
  env.group_cmd(1, g, CMD_QUIESCE);
  env.check(env.model.grp[1][g].state == GS_QUIESCED, "the model did not quiesce the aborted mid hub");
  env.wait_cycles(600);
  for (int h = 0; h < hub_count; h++) begin
    if (tree_hubs[g][h]) env.check_group(h, g);
    env.reg_expect(h, REG_STALE_COUNT, stale_before[h]);
  end
  foreach (counted[i]) begin
    member_status_t status;
    env.read_status(1, counted[i], status);
    env.check(status.outcome == OUT_ABORT_REMOTE, $sformatf("hub 1 member %0d outcome %s after the quiesce",
                                                            counted[i], status.outcome.name()));
  end

  // quiesced: an arrival and a re-arm are refused
  env.arrive(1, 2, g, 64'h3f80_0000, 1'b0, resp, 4'h7);
  env.check(resp == AXI_SLVERR, "arrival to the quiesced mid hub accepted");
  env.group_cmd(1, g, CMD_REARM);

  // one epoch, hub 4 re-armed, the two quiesced hubs re-enabled last, then exact episodes
  realign(g);
  env.group_cmd(1, g, CMD_REENABLE);
  env.group_cmd(0, g, CMD_REENABLE);
  for (int e = 1; e < 4; e++) run_tree_fadd(g, entry.episodes[e], 10, $sformatf("episode %0d after the quiesce", e));
  check_tree();
endtask
