// common steps

// the command registers of hub h set up in advance, so that the command write itself lands in a known cycle
task automatic stage_hub_command(int h, gcfg_t cfg);
  logic [63:0] mask = 64'(cfg.member_mask);
  env.reg_write(h, REG_GCFG_MASK_LO, mask[31:0]);
  env.reg_write(h, REG_GCFG_MASK_HI, mask[63:32]);
  env.reg_write(h, REG_GCFG, ddb_env::pack_cfg(cfg));
endtask

function automatic gcfg_t hub_cfg(int h, int g, op_e op);
  gcfg_t cfg = '0;
  cfg.member_mask = tree_members[g][h];
  cfg.child_mask = child_mask_of(h, tree_hubs[g]);
  cfg.root = (h == 0);
  cfg.op = op;
  cfg.tenant = env.model.grp[h][g].tenant;
  cfg.epoch = env.model.grp[h][g].epoch;
  cfg.sense = env.model.grp[h][g].sense;
  return cfg;
endfunction

task automatic write_op(int h, int g, op_e op);
  bit ok;
  env.group_command(h, g, CMD_WRITE, hub_cfg(h, g, op), ok);
  env.check(ok, $sformatf("hub %0d group %0d: WRITE of %s refused by the model", h, g, op.name()));
endtask

// every member of g at hub h arrives and waits, with the given operands
task automatic arrive_operands(int g, int h, logic [15:0] value[64]);
  logic [1:0] resp;
  for (int m = 0; m < member_count; m++)
    if (tree_members[g][h][m]) begin
      env.arrive(h, m, g, half_operand(value[m]), 1'b1, resp, env.model.grp[h][g].tenant);
      env.check(resp == AXI_OKAY, $sformatf("hub %0d member %0d: arrival to group %0d refused", h, m, g));
    end
endtask

task automatic expect_counters(string what);
  for (int h = 0; h < hub_count; h++) begin
    env.reg_expect(h, REG_PROTO_COUNT, env.model.proto_count[h]);
    env.reg_expect(h, REG_STALE_COUNT, env.model.stale_count[h]);
    env.reg_expect(h, REG_FAULT, 32'(env.model.fault[h][FAULT_PROTOCOL]) << FAULT_PROTOCOL, 32'(1) << FAULT_PROTOCOL);
  end
endtask

// tests

// A lone NaN at a leaf, passed up without an add by hubs without members, in every operator
task automatic test_half_nan_tree();
  string names[2] = '{"nan_leaf", "nan_chain"};
  boot_tree();
  load_half_tree("hub5");
  foreach (HALF_FORMATS[f])
    foreach (names[i]) begin
      half_tree_config entry = find_half_tree(names[i], HALF_FORMATS[f]);
      logic [15:0] qnan = ddb_model::half_qnan(entry.fmt);
      int g_sum = pick_group();
      int g_max = pick_group();
      half_tree_group(g_sum, entry, half_sum_op(entry.fmt), 4'h5);
      half_tree_group(g_max, entry, half_max_op(entry.fmt), 4'h5);
      foreach (entry.episodes[e]) begin
        string what = $sformatf("%s %s episode %0d", names[i], entry.fmt.name(), e);
        for (int h = 0; h < hub_count; h++)
          env.check(!entry.hubs[h] || entry.episodes[e].value[h] == qnan, $sformatf(
                    "%s: hub %0d does not expect the canonical NaN", what, h));
        run_half_tree(g_sum, entry.episodes[e], qnan, 5, {what, " sum"});
        run_half_tree(g_max, entry.episodes[e], qnan, 5, {what, " maximum"});
      end
    end
  check_tree();
endtask

// A group over the root, hub 1 and hub 4, with hub 4 on another operator than hubs 0 and 1. Hub 1 and the
// root each have one member counted when hub 4 completes. An FADD, a BADD or an HMAX ARRIVE to an HADD
// group aborts it at every hub with cause REMOTE, and hub 1 counts a protocol error. An HMAX ARRIVE to an
// ADD group matches, because neither has a fold format, and is added. After each abort hub 4 takes the
// operator of the others and the tree completes HADD episodes.
task automatic test_half_op_mismatch();
  op_e child_ops[4] = '{OP_FADD, OP_BADD, OP_HMAX, OP_HMAX};
  op_e parent_ops[4] = '{OP_HADD, OP_HADD, OP_HADD, OP_ADD};
  half_tree_config entry;
  boot_tree();
  enable_irqs();
  load_half_tree("hub5");
  entry = find_half_tree("mismatch", FOLD_F16);
  foreach (child_ops[i]) begin
    int g = pick_group();
    bit abort = ddb_model::fold_format(child_ops[i]) != ddb_model::fold_format(parent_ops[i]);
    int root_member;
    int proto_before[NUM_HUBS];
    logic [EPOCH_W-1:0] epoch_before[NUM_HUBS];
    logic [15:0] leaf_value[64];
    string what = $sformatf("%s under %s", child_ops[i].name(), parent_ops[i].name());
    half_tree_group(g, entry, parent_ops[i], 4'h6, 4, child_ops[i]);
    for (int h = 0; h < hub_count; h++) begin
      proto_before[h] = env.model.proto_count[h];
      epoch_before[h] = env.model.grp[h][g].epoch;
    end
    root_member = last_member(g, 0);

    // one member counted at the root and at hub 1, then every member of hub 4
    begin
      logic [1:0] resp;
      env.arrive(0, root_member, g, half_operand(entry.episodes[0].operand[0][root_member]), 1'b1, resp, 4'h6);
      env.arrive(1, last_member(g, 1), g, half_operand(entry.episodes[0].operand[1][last_member(g, 1)]), 1'b1,
                 resp, 4'h6);
    end
    for (int m = 0; m < member_count; m++)
      case (child_ops[i])
        OP_FADD: leaf_value[m] = 16'(m + 1);
        OP_BADD: leaf_value[m] = entry.episodes[0].operand[4][m] & 16'h3fff;
        default: leaf_value[m] = half_random(FOLD_F16);
      endcase
    if (child_ops[i] == OP_FADD) begin
      logic [1:0] resp;
      int unsigned sum = 0;
      for (int m = 0; m < member_count; m++)
        if (tree_members[g][4][m]) begin
          env.arrive(4, m, g, {$urandom, ddb_model::fp32_whole(m + 1)}, 1'b1, resp, 4'h6);
          sum += m + 1;
        end
      env.model.fadd_expected[4][g] = ddb_model::fp32_whole(sum);
    end else begin
      // the leaf's BADD sum is not checked, because the episode is aborted
      env.model.fadd_expected[4][g] = 32'h3f80;
      arrive_operands(g, 4, leaf_value);
    end
    env.wait_cycles(400);

    if (abort) begin
      for (int h = 0; h < hub_count; h++)
        if (tree_hubs[g][h])
          env.check(env.model.grp[h][g].state == GS_ABORTED && env.model.grp[h][g].cause == CAUSE_REMOTE &&
                    env.model.grp[h][g].epoch == 3'(epoch_before[h] + 1), $sformatf(
                    "%s: the model did not abort hub %0d with cause REMOTE", what, h));
      for (int h = 0; h < hub_count; h++)
        env.check(env.model.proto_count[h] == proto_before[h] + (h == 1), $sformatf(
                  "%s: the model counts %0d protocol errors at hub %0d", what, env.model.proto_count[h] - proto_before[h],
                  h));
      for (int h = 0; h < hub_count; h++)
        for (int m = 0; m < member_count; m++)
          if (tree_members[g][h][m] && env.model.mem[h][m].group == g && env.model.mem[h][m].wake)
            env.check(env.model.mem[h][m].outcome == OUT_ABORT_REMOTE, $sformatf("%s: hub %0d member %0d outcome %s",
                                                                                 what, h, m,
                                                                                 env.model.mem[h][m].outcome.name()));
    end
    await_group(g);
    check_groups(g);
    expect_counters(what);

    if (abort) begin
      // hub 4 takes the tree's operator, and the tree runs from the root down
      write_op(4, g, parent_ops[i]);
      for (int h = 0; h < hub_count; h++) if (tree_hubs[g][h]) env.group_cmd(h, g, CMD_REARM);
      for (int e = 0; e < 2; e++)
        run_half_tree(g, entry.episodes[1 + e], entry.episodes[1 + e].value[0], 10, $sformatf("%s, episode %0d after the abort", what, e));
    end else begin
      // the last members release the episode with the sum of the root, hub 1 and the maximum of hub 4
      logic [1:0] resp;
      int late[$];
      for (int h = 0; h < 2; h++)
        for (int m = 0; m < member_count; m++)
          if (tree_members[g][h][m] && !env.model.mem[h][m].pending) late.push_back(h * NUM_MEMBERS + m);
      foreach (late[k]) begin
        int h = late[k] / NUM_MEMBERS;
        int m = late[k] % NUM_MEMBERS;
        env.arrive(h, m, g, half_operand(entry.episodes[0].operand[h][m]), 1'b1, resp, 4'h6);
        env.check(resp == AXI_OKAY, $sformatf("%s: hub %0d member %0d refused", what, h, m));
      end
      await_group(g);
      env.check(env.model.grp[0][g].releases == 1, $sformatf("%s: the model did not release", what));
      for (int h = 0; h < hub_count; h++)
        for (int m = 0; m < member_count; m++)
          if (tree_members[g][h][m]) tree_expect_result(h, m, env.model.row_value(h, m), what);
    end
    check_groups(g);
    expect_counters(what);
  end
  check_tree();
endtask

// An FADD group over the root and hub 1, with all 64 members at hub 1. Sixty-three of them arrive back to
// back, and a quiesce at the root, written while the last 0 to 24 B responses are still to come, sends ABORT
// to hub 1 while its fold holds their operands. The arrivals are decided by the test: a member whose wake
// line rises with the abort was counted, and every other one must be refused. As soon as the abort wakes a
// member, hub 1 is rewritten to HADD, then re-armed once the burst is decided, and its members arrive
// for the first HADD episode. The root follows once drained, and the episode must give the generated HADD
// sums. The group then goes back to FADD for the next trial. In at least one trial hub 1's fold must still
// read or write the result and fold table after the root has answered the quiesce, so that the abort meets
// FADD fold work of the burst.
task automatic test_half_rewrite_after_abort(int trials);
  half_tree_config entry;
  int g;
  int cut_short = 0;
  int met_fold = 0;
  longint fold_last = -1;
  boot_tree();
  fork
    forever begin
      @(negedge clk);
      if (u_tree.g_hub[1].u_hub.u_hub.fold_rd_valid || u_tree.g_hub[1].u_hub.u_hub.fold_wr_valid)
        fold_last = env.cycle;
    end
  join_none
  load_half_tree("hub5");
  entry = find_half_tree("rewrite", FOLD_F16);
  g = pick_group();
  half_tree_group(g, entry, OP_FADD, 4'h9);
  for (int h = 0; h < hub_count; h++) env.axi[h].quiet_timing();

  for (int trial = 0; trial < trials; trial++) begin
    half_tree_episode episode = entry.episodes[trial % entry.episodes.size()];
    int late = $urandom_range(member_count - 1, 0);
    int lead = (trial < 5) ? 5 * trial : $urandom_range(24, 0);
    ddb_axi_req burst[NUM_MEMBERS];
    ddb_axi_req writes[$];
    gcfg_t hub1_cfg = hub_cfg(1, g, OP_HADD);
    logic [NUM_MEMBERS-1:0] woke;
    bit decided = 0;
    int counted = 0;
    longint last_b = -1;
    longint woken = -1;
    longint written = -1;
    longint answered = -1;
    longint fold_at_wake = -1;

    // the FADD burst at hub 1, every member but one, decided by the test
    stage_hub_command(1, hub1_cfg);
    env.defer[1][g] = 1'b1;
    for (int m = 0; m < member_count; m++) begin
      if (m == late) continue;
      burst[m] = env.make_write(m, ADDR_WAIT + 16'(8 * g), {$urandom, ddb_model::fp32_whole($urandom_range(1000, 1))},
                                4'h9);
      env.axi[1].submit(burst[m]);
    end
    begin
      int done;
      do begin
        @(posedge clk);
        done = 0;
        for (int m = 0; m < member_count; m++) if (m != late) done += burst[m].done;
      end while (done < member_count - 1 - lead);
    end

    fork
      // the quiesce at the root, and its drain once the model has it
      begin
        logic [1:0] resp;
        env.lite[0].write(REG_GCMD, {20'h0, 4'(CMD_QUIESCE), 8'(g)}, resp);
        answered = env.cycle;
        env.check(resp == AXI_OKAY, $sformatf("trial %0d: quiesce at the root answered %0d", trial, resp));
        while (!decided) @(posedge clk);
        env.wait_drain(0);
      end
      // the members that the abort woke were counted, then the rewrite of hub 1
      begin
        logic [1:0] resp;
        bit ok;
        while (env.axi_vif[1].wake == '0) @(negedge clk);
        woken = env.cycle;
        fold_at_wake = fold_last;
        woke = env.axi_vif[1].wake;
        for (int m = 0; m < member_count; m++)
          if (m != late && woke[m]) begin
            outcome_e reason;
            env.check(env.model.decide(1, m, env.cycle, reason) == ddb_model::ARR_COUNTED, $sformatf(
                      "trial %0d: the model refuses member %0d, which the hub counted", trial, m));
            counted++;
          end
        ok = env.model.command(0, g, CMD_QUIESCE, hub_cfg(0, g, OP_FADD), env.cycle);
        env.check(ok && env.model.grp[1][g].state == GS_ABORTED, $sformatf("trial %0d: the model did not abort hub 1",
                                                                           trial));
        decided = 1;
        fork
          env.lite[1].write(REG_GCMD, {20'h0, 4'(CMD_WRITE), 8'(g)}, resp);
          ok = env.model.command(1, g, CMD_WRITE, hub1_cfg, env.cycle);
        join
        written = env.cycle;
        env.check(ok && resp == AXI_OKAY, $sformatf("trial %0d: WRITE of HADD at hub 1 answered %0d", trial, resp));

        // every other arrival of the burst is refused, and the group re-armed after the last of them
        for (int m = 0; m < member_count; m++) begin
          member_status_t status;
          int polls = 0;
          if (m == late || woke[m]) continue;
          do env.peek_status(1, m, status); while (status.pending && ++polls < 200);
          env.check(status.outcome inside {OUT_REF_ABORTED, OUT_REF_MARKED}, $sformatf(
                    "trial %0d: member %0d, not woken by the abort, has outcome %s", trial, m, status.outcome.name()));
          env.model.refuse(1, m, status.outcome, env.cycle);
        end
        for (int m = 0; m < member_count; m++) if (m != late) while (!burst[m].done) @(posedge clk);
        env.defer[1][g] = 1'b0;
        env.deferred.delete();
        env.group_cmd(1, g, CMD_REARM);
        env.model.fadd_expected[1][g] = {16'h0, episode.value[1]};
        for (int m = 0; m < member_count; m++) begin
          ddb_axi_req req;
          if (m == late) continue;
          req = env.make_write(m, ADDR_WAIT + 16'(8 * g), half_operand(episode.operand[1][m]), 4'h9);
          env.axi[1].submit(req);
          writes.push_back(req);
        end
      end
    join
    for (int m = 0; m < member_count; m++) begin
      if (m == late) continue;
      if (burst[m].done_cycle > last_b) last_b = burst[m].done_cycle;
      env.check(burst[m].bresp == (woke[m] ? AXI_OKAY : AXI_SLVERR), $sformatf(
                "trial %0d: member %0d of the burst answered %0d", trial, m, burst[m].bresp));
    end
    foreach (writes[i]) while (!writes[i].done) @(posedge clk);
    foreach (writes[i]) env.check(writes[i].bresp == AXI_OKAY, $sformatf("trial %0d: HADD arrival refused", trial));
    if (counted < member_count - 1) cut_short++;
    if (fold_at_wake >= answered) met_fold++;
    $display("trial %0d: quiesce with %0d B responses to come, %0d arrivals counted, last B at %0d, %s", trial, lead,
             counted, last_b, $sformatf("hub 1 woken at %0d, WRITE answered at %0d", woken, written));
    $display("trial %0d: quiesce answered at the root at %0d, hub 1's fold last used the table at %0d", trial,
             answered, fold_at_wake);

    // the root on HADD, then the rest of the episode
    write_op(0, g, OP_HADD);
    env.group_cmd(0, g, CMD_REENABLE);
    env.model.fadd_expected[0][g] = {16'h0, episode.value[0]};
    for (int m = 0; m < member_count; m++)
      if (tree_members[g][0][m]) env.spawn_arrival(0, m, g, half_operand(episode.operand[0][m]), 6, 1'($urandom));
    env.spawn_arrival(1, late, g, half_operand(episode.operand[1][late]), 6, 1'b1);
    wait_workers();
    for (int m = 0; m < member_count; m++) if (m != late) env.await_outcome(1, m, 1'b1);
    for (int h = 0; h < 2; h++)
      for (int m = 0; m < member_count; m++)
        if (tree_members[g][h][m]) tree_expect_result(h, m, {48'h0, episode.value[0]}, $sformatf("trial %0d", trial));
    check_groups(g);

    // back to FADD: an abort of the idle group from the root, then both hubs rewritten
    begin
      logic [1:0] resp;
      quiesce_now(0, g, resp);
    end
    env.wait_cycles(200);
    write_op(1, g, OP_FADD);
    write_op(0, g, OP_FADD);
    env.group_cmd(0, g, CMD_REENABLE);
    env.group_cmd(1, g, CMD_REARM);
    check_groups(g);
  end
  $display("half_rewrite_after_abort: the abort came before the last arrival was counted in %0d of %0d trials",
           cut_short, trials);
  $display("half_rewrite_after_abort: hub 1's fold used the table after the root answered the quiesce in %0d of %0d %s",
           met_fold, trials, "trials");
  env.check(cut_short > 0, "no abort came before the last arrival of its burst was counted");
  env.check(met_fold > 0, "hub 1's fold was idle in every trial once the root had answered the quiesce");
  check_tree();
endtask

task automatic run_half_test(string name, output bit found);
  found = 1;
  case (name)
    "half_nan_tree": test_half_nan_tree();
    "half_op_mismatch": test_half_op_mismatch();
    "half_rewrite_after_abort": test_half_rewrite_after_abort(5);
    "half_rewrite_after_abort_long": test_half_rewrite_after_abort(24);
    default: run_tree_half_test(name, found);
  endcase
endtask
