// FADD operands are whole numbers, so that every sum is exact in any order and the expected value of each
// hub follows from the operands alone
int unsigned whole_of[NUM_HUBS][NUM_MEMBERS];

function automatic int unsigned subtree_sum(int g, int h);
  int unsigned sum = 0;
  for (int m = 0; m < member_count; m++) if (tree_members[g][h][m]) sum += whole_of[h][m];
  for (int l = 0; l < NUM_LINKS; l++)
    if (primary_link(l) && LINK_PARENT[l] == h && tree_hubs[g][LINK_CHILD[l]]) sum += subtree_sum(g, LINK_CHILD[l]);
  return sum;
endfunction

function automatic void pick_wholes(int g);
  for (int h = 0; h < hub_count; h++)
    for (int m = 0; m < member_count; m++) whole_of[h][m] = $urandom_range(1000, 1);
  for (int h = 0; h < hub_count; h++)
    if (tree_hubs[g][h]) env.model.fadd_expected[h][g] = ddb_model::fp32_whole(subtree_sum(g, h));
endfunction

function automatic logic [DATA_W-1:0] whole_operand(int h, int m);
  return {$urandom, ddb_model::fp32_whole(whole_of[h][m])};
endfunction

// every member of g at hub h but one arrives and waits, with its whole-number operand
task automatic arrive_hub(int g, int h, int skip_member = -1);
  logic [1:0] resp;
  for (int m = 0; m < member_count; m++)
    if (tree_members[g][h][m] && m != skip_member) begin
      env.arrive(h, m, g, whole_operand(h, m), 1'b1, resp, env.model.grp[h][g].tenant);
      env.check(resp == AXI_OKAY, $sformatf("hub %0d member %0d: arrival to group %0d refused", h, m, g));
    end
endtask

// every member of g runs one episode with whole-number operands
task automatic run_whole_episode(int g);
  pick_wholes(g);
  for (int h = 0; h < hub_count; h++)
    for (int m = 0; m < member_count; m++)
      if (tree_members[g][h][m]) env.spawn_arrival(h, m, g, whole_operand(h, m), 10, 1'($urandom));
  wait_workers();
endtask

// the outcome of every counted or woken member of g, read the way software does
task automatic settle_group(int g);
  for (int h = 0; h < hub_count; h++)
    for (int m = 0; m < member_count; m++)
      if (tree_members[g][h][m] && env.model.mem[h][m].group == g &&
          (env.model.mem[h][m].wake || (!env.model.mem[h][m].pending && !env.model.mem[h][m].waiting)))
        env.await_outcome(h, m, env.model.mem[h][m].wake);
endtask

task automatic rewrite_op(int h, int g, op_e op);
  bit ok;
  gcfg_t cfg = '0;
  cfg.member_mask = env.model.grp[h][g].member_mask;
  cfg.child_mask = env.model.grp[h][g].child_mask;
  cfg.root = env.model.grp[h][g].root;
  cfg.op = op;
  cfg.tenant = env.model.grp[h][g].tenant;
  cfg.timeout_sel = env.model.grp[h][g].timeout_sel;
  env.group_command(h, g, CMD_WRITE, cfg, ok);
  env.check(ok, $sformatf("hub %0d group %0d: rewrite to %s refused", h, g, op.name()));
endtask

// a quiesce whose B response does not wait for the drain
task automatic quiesce_accepted(int h, int g);
  logic [1:0] resp;
  bit ok;
  gcfg_t cfg = '0;
  env.lite[h].write(REG_GCMD, {20'h0, 4'(CMD_QUIESCE), 8'(g)}, resp);
  ok = env.model.command(h, g, CMD_QUIESCE, cfg, env.cycle);
  env.check(ok && resp == AXI_OKAY, $sformatf("hub %0d group %0d: quiesce answered %0d, model %s", h, g, resp,
                                              ok ? "accepts" : "refuses"));
endtask

// A quiesce at the mid hub while its subtree is complete waits for the end of the episode. The episode
// ends with the release from above, and then with an abort from above.
task automatic test_quiesce_complete_subtree();
  int g;
  logic [31:0] status;
  boot_tree();
  enable_irqs();
  g = pick_group();
  tree_group_exact(g, OP_ADD, 4'h2, 5'b10011, 2);
  spawn_group(g, 1, 10);
  wait_workers();

  for (int ending = 0; ending < 2; ending++) begin
    int root_member = last_member(g, 0);
    int mid_member = last_member(g, 1);
    member_status_t seen;
    logic [1:0] resp;
    bit ok;
    gcfg_t cfg = '0;
    open_episode(g, 0, root_member);
    env.wait_cycles(300);
    env.check(env.model.grp[1][g].complete, "the mid hub's subtree is not complete in the model");

    quiesce_accepted(1, g);
    env.check(env.model.grp[1][g].state == GS_ACTIVE, "the model did not keep the waiting episode");
    env.wait_cycles(200);
    env.reg_read(1, REG_STATUS, status);
    env.check(status[3], "REG_STATUS bit 3 clear while a quiesce waits for its release");
    env.check_group(1, g);
    env.read_status(1, mid_member, seen);
    env.check(seen.pending && seen.counted, $sformatf("mid hub member %0d settled before the release: %h",
                                                       mid_member, seen));

    if (ending == 0) begin
      env.arrive(0, root_member, g, 64'h99, 1'b1, resp, 4'h2);
      env.check(resp == AXI_OKAY, "the root's last arrival was refused");
    end else begin
      env.group_command(0, g, CMD_QUIESCE, cfg, ok);
      env.check(ok, "quiesce at the root refused");
    end
    env.wait_drain(1, 4000);
    await_group(g);
    env.check(env.model.grp[1][g].state == GS_QUIESCED, "the model did not quiesce the mid hub");
    env.check(env.model.grp[1][g].cause == ((ending == 0) ? CAUSE_RECONFIG : CAUSE_REMOTE),
              "cause of the mid hub in the model");
    check_groups(g);
    env.reg_expect(1, REG_STATUS, 32'h0, 32'h8);

    realign_tree(g);
    spawn_group(g, 2, 10);
    wait_workers();
  end
  check_tree();
endtask

// A quiesce at the mid hub right after its RELEASE went down to hub 4, whose acknowledgments are all
// corrupted, so the drain waits on port 0 until the link is dropped
task automatic test_quiesce_port_lost();
  int g;
  int link = LINK_HUB1_HUB4;
  boot_tree();
  enable_irqs();
  for (int h = 0; h < hub_count; h++) begin
    env.reg_write(h, REG_RETRY_LIMIT, 255);
    env.reg_write(h, REG_IDLE_DOWN, 60000);
  end
  g = pick_group();
  tree_group_exact(g, OP_ADD, 4'hc, 5'b10011, 2);
  spawn_group(g, 1, 10);
  wait_workers();

  for (int trial = 0; trial < 3; trial++) begin
    int root_member = last_member(g, 0);
    int mid_member = last_member(g, 1);
    int hold = 40 + 90 * trial;
    logic [31:0] status;
    link_state_e state;
    logic [1:0] resp;
    open_episode(g, 0, root_member);
    env.wait_cycles(300);

    u_tree.corrupt_ba[link] = 1;
    env.arrive(0, root_member, g, 64'h31, 1'b1, resp, 4'hc);
    env.wait_wake(1, mid_member);
    quiesce_accepted(1, g);
    env.wait_cycles(hold);
    env.reg_read(1, REG_STATUS, status);
    env.check(status[3], $sformatf("trial %0d: drain over after %0d cycles although hub 4 acknowledged nothing",
                                   trial, hold));
    env.link_state(1, 0, state);
    env.check(state == LINK_ACTIVE, $sformatf("trial %0d: port 0 of hub 1 is %s before it is dropped", trial,
                                              state.name()));

    u_tree.link_en[link] = 1'b0;
    env.model.link_down(1, 0, env.cycle);
    env.wait_drain(1);
    env.wait_link_lost(4, PORT_PARENT);
    u_tree.corrupt_ba[link] = 0;
    await_group(g);
    check_groups(g);
    expect_fault(1, 32'h1, 32'h1);
    expect_fault(4, 32'h10, 32'h10);

    u_tree.link_en[link] = 1'b1;
    wait_link_active(link, 20000);
    wait_sweep_done(1);
    wait_sweep_done(4);
    clear_faults(1);
    clear_faults(4);
    realign_tree(g);
    spawn_group(g, 2, 10);
    wait_workers();
  end
  check_tree();
endtask

// The quiesce of test_quiesce_port_lost, held in its drain by hub 4's corrupted acknowledgments. While it
// drains the group reads back QUIESCING, a second quiesce of it is accepted and changes nothing, and the
// commands that need QUIESCED or refuse QUIESCING are refused. Once the link is dropped the drain ends and
// the group is QUIESCED.
task automatic test_quiesce_while_draining();
  int g;
  int link = LINK_HUB1_HUB4;
  int root_member;
  int mid_member;
  logic [31:0] status;
  logic [1:0] resp;
  bit ok;
  gcfg_t cfg = '0;
  cmd_e refused[4] = '{CMD_REENABLE, CMD_WRITE, CMD_SET_EPOCH, CMD_DISABLE};
  boot_tree();
  enable_irqs();
  for (int h = 0; h < hub_count; h++) begin
    env.reg_write(h, REG_RETRY_LIMIT, 255);
    env.reg_write(h, REG_IDLE_DOWN, 60000);
  end
  g = pick_group();
  tree_group_exact(g, OP_ADD, 4'hd, 5'b10011, 2);
  spawn_group(g, 1, 10);
  wait_workers();

  root_member = last_member(g, 0);
  mid_member = last_member(g, 1);
  open_episode(g, 0, root_member);
  env.wait_cycles(300);
  u_tree.corrupt_ba[link] = 1;
  env.arrive(0, root_member, g, 64'h41, 1'b1, resp, 4'hd);
  env.wait_wake(1, mid_member);
  quiesce_accepted(1, g);
  env.wait_cycles(100);
  env.reg_read(1, REG_STATUS, status);
  env.check(status[3], "drain over although hub 4 acknowledged nothing");
  env.check(env.model.grp[1][g].state == GS_QUIESCING, "the model did not hold the group QUIESCING");
  env.check_group(1, g);

  quiesce_accepted(1, g);
  cfg.member_mask = env.model.grp[1][g].member_mask;
  cfg.child_mask = env.model.grp[1][g].child_mask;
  cfg.op = env.model.grp[1][g].op;
  cfg.tenant = env.model.grp[1][g].tenant;
  cfg.epoch = env.model.grp[1][g].epoch;
  foreach (refused[i]) begin
    env.group_command(1, g, refused[i], cfg, ok);
    env.check(!ok, $sformatf("the model accepts %s on a QUIESCING group", refused[i].name()));
  end
  env.arrive(1, mid_member, g, 64'h42, 1'b0, resp, 4'hd);
  env.check(resp == AXI_SLVERR, "arrival to a QUIESCING group accepted");
  env.await_outcome(1, mid_member, 1'b0);
  env.reg_read(1, REG_STATUS, status);
  env.check(status[3], "drain over before the link was dropped");
  env.check_group(1, g);

  // the port counts as drained once it is down
  u_tree.link_en[link] = 1'b0;
  env.model.link_down(1, 0, env.cycle);
  env.wait_drain(1);
  env.check(env.model.grp[1][g].state == GS_QUIESCED, "the model did not quiesce the group after the drain");
  env.wait_link_lost(4, PORT_PARENT);
  u_tree.corrupt_ba[link] = 0;
  await_group(g);
  check_groups(g);

  u_tree.link_en[link] = 1'b1;
  wait_link_active(link, 20000);
  wait_sweep_done(1);
  wait_sweep_done(4);
  clear_faults(1);
  clear_faults(4);
  realign_tree(g);
  spawn_group(g, 2, 10);
  wait_workers();
  check_tree();
endtask

// Hub 4 turns FADD and is re-enabled ahead of its parent, whose group is ADD. Its ARRIVE reaches the
// parent first while the parent is still ABORTED and then while it is ACTIVE. Every hub of the tree is
// then made FADD and runs episodes.
task automatic test_op_mismatch_rearm();
  int g;
  logic [1:0] resp;
  boot_tree();
  enable_irqs();
  g = pick_group();
  tree_group_exact(g, OP_ADD, 4'h3, 5'b10011, 2);
  spawn_group(g, 1, 10);
  wait_workers();

  // the leaf leaves the tree and comes back as FADD while hub 1 is still ABORTED
  env.group_cmd(4, g, CMD_QUIESCE);
  env.wait_cycles(300);
  check_groups(g);
  rewrite_op(4, g, OP_FADD);
  env.group_cmd(4, g, CMD_REENABLE);
  pick_wholes(g);
  arrive_hub(g, 4);
  env.wait_cycles(400);
  // the state is checked before the operator, so this abort counts no protocol error
  env.check(env.model.proto_count[1] == 0 && env.model.grp[4][g].state == GS_ABORTED,
            "the model did not abort the ARRIVE at an ABORTED parent by its state");
  settle_group(g);
  check_groups(g);
  for (int h = 0; h < hub_count; h++) env.reg_expect(h, REG_PROTO_COUNT, env.model.proto_count[h]);

  // the parent is ACTIVE with ADD, with one of its members and the root's counted
  realign_tree(g);
  env.arrive(1, last_member(g, 1), g, 64'h5, 1'b1, resp, 4'h3);
  for (int m = 0; m < member_count; m++)
    if (tree_members[g][0][m]) env.arrive(0, m, g, 64'(m), 1'b1, resp, 4'h3);
  pick_wholes(g);
  arrive_hub(g, 4);
  env.wait_cycles(400);
  env.check(env.model.proto_count[1] == 1 && env.model.grp[1][g].state == GS_ABORTED,
            "the model did not abort the mismatched ARRIVE at an ACTIVE parent");
  settle_group(g);
  check_groups(g);
  for (int h = 0; h < hub_count; h++) env.reg_expect(h, REG_PROTO_COUNT, env.model.proto_count[h]);

  // one operator again, and nothing is left waiting
  rewrite_op(0, g, OP_FADD);
  rewrite_op(1, g, OP_FADD);
  realign_tree(g);
  for (int e = 0; e < 3; e++) run_whole_episode(g);
  check_tree();
endtask

// REG_GRD_ACC of an open FADD episode holds the partials of child ports 0 and 1 and never the sum
task automatic test_grd_acc_open_fadd();
  int g;
  int order[3] = '{2, 4, 3};
  boot_tree();
  g = pick_group();
  tree_group_exact(g, OP_FADD, 4'h4, 5'b11111, 2);
  for (int e = 0; e < 3; e++) begin
    int root_member = last_member(g, 0);
    logic [1:0] resp;
    pick_wholes(g);
    check_groups(g);
    order.shuffle();
    foreach (order[i]) begin
      arrive_hub(g, order[i]);
      env.wait_cycles(300);
      env.check_group(0, g);
      env.check_group(1, g);
    end
    arrive_hub(g, 1);
    env.wait_cycles(300);
    env.check(env.model.grp[1][g].complete && env.model.grp[1][g].acc[31:0] != env.model.fadd_expected[1][g],
              "the mid hub's partial equals its sum, so the read-back cannot tell them apart");
    env.check(env.model.grp[0][g].acc == {env.model.fadd_expected[2][g], env.model.fadd_expected[1][g]},
              "the model's root acc does not hold the partials of ports 0 and 1");
    check_groups(g);
    arrive_hub(g, 0, root_member);
    env.wait_cycles(100);
    check_groups(g);
    env.arrive(0, root_member, g, whole_operand(0, root_member), 1'b1, resp, 4'h4);
    await_group(g);
    check_groups(g);
  end
  check_tree();
endtask

// The root of an FADD group completes on its last local arrival while an ABORT comes up from hub 1,
// whose link to hub 4 is dropped. The time between the two is swept, and the root's members tell
// which came first: the release (then hub 1's ABORT aborts the next episode) or the abort.
task automatic test_fadd_abort_race_child();
  int g = 0;
  int link = LINK_HUB1_HUB4;
  int lead = 0;
  int released = 0;
  int aborted = 0;
  int in_fold = 0;
  int released_at[int];
  bit edge_found = 0;
  boot_tree();
  env.axi[0].quiet_timing();
  used_groups[g] = 1'b1;
  tree_group_exact(g, OP_FADD, 4'h8, 5'b10111, 2);
  run_whole_episode(g);

  for (int trial = 0; trial < 26; trial++) begin
    int root_member = last_member(g, 0);
    int probe = -1;
    int offset = (trial == 0) ? 0 : lead - 9 + trial;
    int seq_before;
    logic [EPOCH_W-1:0] epoch = env.model.grp[0][g].epoch;
    member_status_t last_seen, probe_seen;
    ddb_axi_req last_req;
    longint dropped;
    for (int m = 0; m < member_count; m++) if (tree_members[g][0][m] && m != root_member) probe = m;

    pick_wholes(g);
    for (int h = 1; h < hub_count; h++) if (tree_hubs[g][h]) arrive_hub(g, h);
    begin
      logic [1:0] resp;
      env.arrive(0, probe, g, whole_operand(0, probe), 1'b0, resp, 4'h8);
    end
    env.wait_cycles(300);

    // the model keeps hub 1's ABORT away from the root until the hub shows the order
    tolerate_aborts(g, 1'b1);
    env.defer[0][g] = 1;
    env.model.cut[0][0] = 1'b1;
    last_req = env.make_write(root_member, ADDR_ARRIVE + 16'(8 * g), whole_operand(0, root_member), 4'h8);
    seq_before = u_tree.last_seq_ba[LINK_ROOT_HUB1];
    if (trial == 0) begin
      u_tree.link_en[link] = 1'b0;
      dropped = env.cycle;
      env.model.link_down(1, 0, env.cycle);
      while (u_tree.last_seq_ba[LINK_ROOT_HUB1] == seq_before && env.cycle - dropped < 2000) @(posedge clk);
      lead = int'(env.cycle - dropped);
      offset = lead;
      $display("hub 1 sent its ABORT %0d cycles after the drop", lead);
      env.axi[0].submit(last_req);
    end else
      fork
        begin
          if (offset < 0) env.wait_cycles(-offset);
          u_tree.link_en[link] = 1'b0;
          env.model.link_down(1, 0, env.cycle);
        end
        begin
          if (offset > 0) env.wait_cycles(offset);
          env.axi[0].submit(last_req);
        end
      join
    env.wait_cycles(600);
    wait_sweep_done(1);
    wait_sweep_done(4);
    env.peek_status(0, probe, probe_seen);
    env.peek_status(0, root_member, last_seen);
    env.check(!probe_seen.pending && !last_seen.pending, $sformatf("trial %0d: root members still pending: %h %h",
                                                                   trial, probe_seen, last_seen));

    // the root's order, applied to the model
    env.defer[0][g] = 0;
    env.deferred.delete();
    if (probe_seen.outcome == OUT_RELEASED) begin
      outcome_e reason;
      released++;
      void'(env.model.decide(0, root_member, env.cycle, reason));
      env.model.cut[0][0] = 1'b0;
      env.model.remote_abort(0, g, epoch, 0, env.cycle);
    end else begin
      outcome_e reason;
      aborted++;
      env.model.cut[0][0] = 1'b0;
      if (last_seen.outcome == OUT_ABORT_REMOTE) begin
        // counted, and aborted before the fold finished: one source is held back so that the count
        // does not complete the episode in the model
        in_fold++;
        env.model.grp[0][g].counter++;
        void'(env.model.decide(0, root_member, env.cycle, reason));
        env.model.remote_abort(0, g, epoch, 0, env.cycle);
      end else begin
        env.model.remote_abort(0, g, epoch, 0, env.cycle);
        if (last_seen.outcome == OUT_REF_MARKED) env.model.refuse(0, root_member, OUT_REF_MARKED, env.cycle);
        else void'(env.model.decide(0, root_member, env.cycle, reason));
      end
    end
    if (trial > 0) released_at[offset] = (probe_seen.outcome == OUT_RELEASED);
    $display("trial %0d: last root arrival %0d cycles after the drop, root %s, last member %s", trial, offset,
             probe_seen.outcome.name(), last_seen.outcome.name());
    tolerate_aborts(g, 1'b0);
    env.await_outcome(0, probe, 1'b0);
    env.await_outcome(0, root_member, 1'b0);
    settle_group(g);
    check_groups(g);

    u_tree.link_en[link] = 1'b1;
    wait_link_active(link, 20000);
    realign_tree(g);
    run_whole_episode(g);
  end
  $display("fadd_abort_race_child: root released first in %0d trials and aborted first in %0d, %0d of them after counting its last member",
           released, aborted, in_fold);
  env.check(released > 0 && aborted > 0, "the sweep did not bracket the race at the root");
  // the ABORT granted in the slot after the completing event is the release-first trial next to an
  // abort-first one
  foreach (released_at[offset])
    if (released_at[offset] && released_at.exists(offset + 1) && !released_at[offset+1]) edge_found = 1;
  env.check(edge_found, "no release-first trial was one cycle from an abort-first one");
  check_tree();
endtask

// The same race at the root with a local arrival as the abort. Any event on the group after the root has
// seen its link to hub 3 go down aborts the group with cause LINK. The first two trials drop the link
// before the root's last member arrives. The others drop it 3 to 6 cycles after, and a member outside the
// group arrives 1 or more cycles after the last one, one cycle later every four trials. Hub 3's members
// arrive without waiting, so that their outcome can be read before the model is set. A trial lands in the
// window when the root releases first and still sends ABORT to hub 1 at once, which only the outsider's
// event can cause, with the outsider at most 3 cycles behind the last member.
task automatic test_fadd_abort_race_down_port(int trials, bit need_landing);
  int g = NUM_GROUPS - 1;
  int link = LINK_ROOT_HUB3;
  int port = LINK_PARENT_PORT[LINK_ROOT_HUB3];
  int outsider;
  int released = 0;
  int aborted = 0;
  int in_fold = 0;
  int landed = 0;
  boot_tree();
  start_snoop();
  env.axi[0].quiet_timing();
  used_groups[g] = 1'b1;
  tree_group_exact(g, OP_FADD, 4'hb, 5'b01111, 2);
  outsider = $clog2(64'(take_members(0, 1)));
  run_whole_episode(g);

  for (int trial = 0; trial < trials; trial++) begin
    int root_member = last_member(g, 0);
    int leaf_member = last_member(g, 3);
    int probe = -1;
    int drop = (trial < 2) ? 2 : 3 + trial % 4;
    int gap = (trial < 2) ? 3 : 1 + (trial - 2) / 4;
    longint drop_cycle;
    int aborts_before;
    bit early_abort;
    member_status_t last_seen, probe_seen, outsider_seen, leaf_seen;
    ddb_axi_req last_req, outsider_req;
    for (int m = 0; m < member_count; m++) if (tree_members[g][0][m] && m != root_member) probe = m;

    pick_wholes(g);
    arrive_hub(g, 1);
    arrive_hub(g, 2);
    for (int m = 0; m < member_count; m++)
      if (tree_members[g][3][m]) begin
        logic [1:0] resp;
        env.arrive(3, m, g, whole_operand(3, m), 1'b0, resp, 4'hb);
      end
    begin
      logic [1:0] resp;
      env.arrive(0, probe, g, whole_operand(0, probe), 1'b0, resp, 4'hb);
    end
    env.wait_cycles(300);

    tolerate_aborts(g, 1'b1);
    env.defer[0][g] = 1;
    last_req = env.make_write(root_member, ADDR_ARRIVE + 16'(8 * g), whole_operand(0, root_member), 4'hb);
    outsider_req = env.make_write(outsider, ADDR_ARRIVE + 16'(8 * g), 64'h1, 4'hb);
    aborts_before = snoop_aborts[2];
    env.axi[0].submit(last_req);
    fork
      begin
        env.wait_cycles(drop);
        u_tree.link_en[link] = 1'b0;
        drop_cycle = env.cycle;
      end
      begin
        env.wait_cycles(gap);
        env.axi[0].submit(outsider_req);
      end
    join
    env.wait_cycles(100);
    // an ABORT to hub 1 this soon was made by an event on the group, since the sweep reaches the last group
    // hundreds of cycles later
    early_abort = snoop_aborts[2] > aborts_before && snoop_abort_cycle[2] - drop_cycle < 60;
    wait_sweep_done(0);
    wait_sweep_done(3);
    env.peek_status(0, probe, probe_seen);
    env.peek_status(0, root_member, last_seen);
    env.peek_status(0, outsider, outsider_seen);
    env.peek_status(3, leaf_member, leaf_seen);
    env.check(!probe_seen.pending && !last_seen.pending && !outsider_seen.pending && !leaf_seen.pending, $sformatf(
              "trial %0d: members still pending: %h %h %h %h", trial, probe_seen, last_seen, outsider_seen,
              leaf_seen));

    // the root's order, applied to the model; the RELEASE reaches hub 3 only if it left before the drop
    env.defer[0][g] = 0;
    env.deferred.delete();
    env.model.cut[0][port] = (leaf_seen.outcome != OUT_RELEASED);
    if (probe_seen.outcome == OUT_RELEASED) begin
      outcome_e reason;
      released++;
      void'(env.model.decide(0, root_member, env.cycle, reason));
      env.model.cut[0][port] = 1'b1;
      env.model.link_down(0, port, env.cycle);
    end else begin
      outcome_e reason;
      aborted++;
      env.model.cut[0][port] = 1'b1;
      if (last_seen.outcome == OUT_ABORT_LINK) begin
        // counted, and aborted before the fold finished: one source is held back so that the count
        // does not complete the episode in the model
        in_fold++;
        env.model.grp[0][g].counter++;
        void'(env.model.decide(0, root_member, env.cycle, reason));
        env.model.link_down(0, port, env.cycle);
      end else begin
        env.model.link_down(0, port, env.cycle);
        if (last_seen.outcome == OUT_REF_MARKED) env.model.refuse(0, root_member, OUT_REF_MARKED, env.cycle);
        else void'(env.model.decide(0, root_member, env.cycle, reason));
      end
    end
    // an abort written while the outsider was queued marks it
    if (outsider_seen.outcome == OUT_REF_MARKED) env.model.refuse(0, outsider, OUT_REF_MARKED, env.cycle);
    else begin
      outcome_e reason;
      void'(env.model.decide(0, outsider, env.cycle, reason));
    end
    if (probe_seen.outcome == OUT_RELEASED && early_abort && gap <= 3) landed++;
    $display("trial %0d: drop %0d and outsider %0d cycles after the last member: root %s, last member %s, outsider %s, hub 3 %s, %s",
             trial, drop, gap, probe_seen.outcome.name(), last_seen.outcome.name(), outsider_seen.outcome.name(),
             leaf_seen.outcome.name(), early_abort ? "ABORT to hub 1 at once" : "ABORT to hub 1 from the sweep");
    tolerate_aborts(g, 1'b0);
    env.await_outcome(0, probe, 1'b0);
    env.await_outcome(0, root_member, 1'b0);
    env.await_outcome(0, outsider, 1'b0);
    for (int m = 0; m < member_count; m++) if (tree_members[g][3][m]) env.await_outcome(3, m, 1'b0);
    settle_group(g);
    check_groups(g);

    env.model.cut[0][port] = 1'b0;
    u_tree.link_en[link] = 1'b1;
    wait_link_active(link, 20000);
    realign_tree(g);
    run_whole_episode(g);
  end
  $display("fadd_abort_race_down_port: root released first in %0d trials and aborted first in %0d, %0d of them after counting its last member",
           released, aborted, in_fold);
  $display("fadd_abort_race_down_port: %0d trials released first with the outsider, at most 3 cycles behind, aborting at once",
           landed);
  env.check(released > 0 && aborted > 0, "the sweep did not bracket the race at the root");
  if (need_landing)
    env.check(landed > 0, "no trial had the outsider's event abort the group right behind the completing event");
  check_tree();
endtask

// An event on a group that uses a lost port, before the link-fault sweep reaches the group, aborts the group
// at once with cause LINK. The root's link to hub 3 is dropped, and 40 cycles later a member of the group or
// a member outside it arrives at the root. The sweep visits the last group hundreds of cycles after the
// drop, so the root's ABORT to hub 1 must follow the arrival's W beat within 40 cycles.
task automatic test_link_loss_event_abort();
  int g = NUM_GROUPS - 1;
  int link = LINK_ROOT_HUB3;
  int port = LINK_PARENT_PORT[LINK_ROOT_HUB3];
  int outsider;
  int late[2] = '{0, 0};
  boot_tree();
  start_snoop();
  env.axi[0].quiet_timing();
  used_groups[g] = 1'b1;
  tree_group_exact(g, OP_ADD, 4'hb, 5'b01111, 2);
  outsider = $clog2(64'(take_members(0, 1)));
  spawn_group(g, 1, 10);
  wait_workers();

  for (int trial = 0; trial < 4; trial++) begin
    bit member = trial % 2;
    int m = member ? last_member(g, 0) : outsider;
    int aborts_before = snoop_aborts[2];
    ddb_axi_req req;
    int delay;
    u_tree.link_en[link] = 1'b0;
    env.model.link_down(0, port, env.cycle);
    env.wait_cycles(40);
    req = env.make_write(m, ADDR_ARRIVE + 16'(8 * g), 64'h5, 4'hb);
    env.transfer(0, req);
    env.wait_cycles(100);
    delay = (snoop_aborts[2] > aborts_before) ? int'(snoop_abort_cycle[2] - req.accept_cycle) : -1;
    $display("trial %0d: %s arrival 40 cycles after the drop, root's ABORT to hub 1 %0d cycles after its W beat",
             trial, member ? "member" : "non-member", delay);
    if (delay < 0 || delay > 40) late[member]++;
    env.check(delay >= 0 && delay <= 40, $sformatf(
              "trial %0d: the %s arrival did not abort the group at once (ABORT to hub 1 %0d cycles after its W beat)",
              trial, member ? "member's" : "non-member's", delay));
    wait_sweep_done(0);
    wait_sweep_done(3);
    env.await_outcome(0, m, 1'b0);
    settle_group(g);
    check_groups(g);
    u_tree.link_en[link] = 1'b1;
    wait_link_active(link, 20000);
    wait_sweep_done(0);
    wait_sweep_done(3);
    realign_tree(g);
    spawn_group(g, 1, 10);
    wait_workers();
  end
  $display("link_loss_event_abort: late aborts after %0d non-member and %0d member arrivals", late[0], late[1]);
  check_tree();
endtask

// A child's ARRIVE to a group that uses a lost port, before the link-fault sweep reaches the group, aborts the
// group at once with cause LINK. The root's link to hub 3 is dropped, and 40 cycles later every member of the
// group at hub 1 arrives, so that hub 1 sends its ARRIVE up. The root still waits for its own members, so the
// model, which counts the ARRIVE before it applies the loss, ends in the same state. The root's ABORT to hub 1
// must follow the W beat of hub 1's last member within 80 cycles, long before the sweep reaches the last group.
task automatic test_link_loss_child_arrive();
  int g = NUM_GROUPS - 1;
  int link = LINK_ROOT_HUB3;
  int port = LINK_PARENT_PORT[LINK_ROOT_HUB3];
  int mid_member;
  boot_tree();
  start_snoop();
  env.axi[1].quiet_timing();
  used_groups[g] = 1'b1;
  tree_group_exact(g, OP_ADD, 4'hb, 5'b01111, 2);
  mid_member = last_member(g, 1);
  spawn_group(g, 1, 10);
  wait_workers();

  for (int trial = 0; trial < 2; trial++) begin
    int aborts_before = snoop_aborts[2];
    int delay;
    logic [1:0] resp;
    ddb_axi_req req;
    u_tree.link_en[link] = 1'b0;
    env.wait_cycles(40);
    for (int m = 0; m < mid_member; m++)
      if (tree_members[g][1][m]) begin
        env.arrive(1, m, g, 64'(m + 1), 1'b1, resp, 4'hb);
        env.check(resp == AXI_OKAY, $sformatf("hub 1 member %0d: arrival refused", m));
      end
    req = env.make_write(mid_member, ADDR_ARRIVE + 16'(8 * g), 64'h7, 4'hb);
    env.transfer(1, req);
    env.model.link_down(0, port, env.cycle);
    env.wait_cycles(150);
    delay = (snoop_aborts[2] > aborts_before) ? int'(snoop_abort_cycle[2] - req.accept_cycle) : -1;
    $display("trial %0d: root's ABORT to hub 1 %0d cycles after the W beat of hub 1's last member", trial, delay);
    env.check(delay >= 0 && delay <= 80, $sformatf(
              "trial %0d: hub 1's ARRIVE did not abort the group at once (ABORT to hub 1 %0d cycles after the W beat)",
              trial, delay));
    wait_sweep_done(0);
    wait_sweep_done(3);
    env.await_outcome(1, mid_member, 1'b0);
    settle_group(g);
    check_groups(g);
    u_tree.link_en[link] = 1'b1;
    wait_link_active(link, 20000);
    wait_sweep_done(0);
    wait_sweep_done(3);
    realign_tree(g);
    spawn_group(g, 1, 10);
    wait_workers();
  end
  check_tree();
endtask

// A second quiesce of a group whose first quiesce waits for the release is answered OKAY and changes nothing.
// The release then ends the episode, and the group is drained and QUIESCED once.
task automatic test_quiesce_repeated();
  int g;
  int root_member;
  int mid_member;
  logic [31:0] status;
  logic [1:0] resp;
  member_status_t seen;
  boot_tree();
  enable_irqs();
  g = pick_group();
  tree_group_exact(g, OP_ADD, 4'h2, 5'b10011, 2);
  spawn_group(g, 1, 10);
  wait_workers();

  root_member = last_member(g, 0);
  mid_member = last_member(g, 1);
  open_episode(g, 0, root_member);
  env.wait_cycles(300);
  env.check(env.model.grp[1][g].complete, "the mid hub's subtree is not complete in the model");
  quiesce_accepted(1, g);
  env.wait_cycles(100);
  quiesce_accepted(1, g);
  env.check(env.model.grp[1][g].state == GS_ACTIVE, "the model did not keep the waiting episode");
  env.reg_read(1, REG_STATUS, status);
  env.check(status[3], "REG_STATUS bit 3 clear while a quiesce waits for its release");
  env.check_group(1, g);
  env.read_status(1, mid_member, seen);
  env.check(seen.pending && seen.counted, $sformatf("mid hub member %0d settled before the release: %h", mid_member,
                                                     seen));

  env.arrive(0, root_member, g, 64'h99, 1'b1, resp, 4'h2);
  env.check(resp == AXI_OKAY, "the root's last arrival was refused");
  env.wait_drain(1, 4000);
  await_group(g);
  env.check(env.model.grp[1][g].state == GS_QUIESCED && env.model.grp[1][g].cause == CAUSE_RECONFIG,
            "the model did not quiesce the mid hub after the release");
  check_groups(g);
  env.reg_expect(1, REG_STATUS, 32'h0, 32'h8);

  realign_tree(g);
  spawn_group(g, 2, 10);
  wait_workers();
  check_tree();
endtask
