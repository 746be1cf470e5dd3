// FADD groups of eight members each that start their next episode as soon as the last one ends. The
// operands are whole numbers, so the sums are exact in any order.
int fadd_load_threads;
bit fadd_load_stop;
int fadd_load_episodes;

int load_remaining[NUM_GROUPS];

// each member and each group thread is started from a task call of its own, so that every thread keeps
// its own arguments
task automatic load_member(int g, int m, logic [31:0] operand, logic [TENANT_W-1:0] tenant);
  fork
    begin
      logic [1:0] resp;
      bit waiting = 1'($urandom);
      repeat ($urandom_range(2, 0)) @(posedge clk);
      env.arrive(0, m, g, {$urandom, operand}, waiting, resp, tenant);
      if (resp == AXI_OKAY) env.await_outcome(0, m, waiting, 50000);
      load_remaining[g]--;
    end
  join_none
endtask

// one episode of one load group, every member arriving within a few cycles
task automatic fadd_load_episode(int g, int base, logic [TENANT_W-1:0] tenant);
  int unsigned whole[8];
  int unsigned sum = 0;
  foreach (whole[i]) begin
    whole[i] = $urandom_range(1000, 1);
    sum += whole[i];
  end
  env.model.fadd_expected[0][g] = ddb_model::fp32_whole(sum);
  load_remaining[g] = 8;
  for (int i = 0; i < 8; i++) load_member(g, base + i, ddb_model::fp32_whole(whole[i]), tenant);
  while (load_remaining[g] > 0) @(posedge clk);
  for (int i = 0; i < 8; i++)
    expect_result(base + i, {32'h0, ddb_model::fp32_whole(sum)}, $sformatf("FADD load group %0d", g));
endtask

task automatic load_group(int g, int base, logic [TENANT_W-1:0] tenant);
  fork
    begin
      fadd_load_threads++;
      while (!fadd_load_stop) begin
        fadd_load_episode(g, base, tenant);
        fadd_load_episodes++;
      end
      fadd_load_threads--;
    end
  join_none
endtask

task automatic start_fadd_load(int first_group, int groups, int first_member, logic [TENANT_W-1:0] tenant);
  fadd_load_stop = 0;
  fadd_load_episodes = 0;
  fadd_load_threads = 0;
  for (int k = 0; k < groups; k++)
    env.configure(0, first_group + k, root_cfg(64'hff << (first_member + 8 * k), OP_FADD, tenant));
  for (int k = 0; k < groups; k++) load_group(first_group + k, first_member + 8 * k, tenant);
  #0;
endtask

task automatic stop_fadd_load();
  int waited = 0;
  fadd_load_stop = 1;
  while (fadd_load_threads > 0 && waited < 200000) begin
    @(posedge clk);
    waited++;
  end
  env.check(fadd_load_threads == 0, "FADD load did not end");
endtask

// Status reads of a waiting and a plain member stream across their release (DR-33). Reads are sampled
// one at a time in order and the release changes both members in one cycle, so once any read shows a
// member settled every later read must show its member settled, released, with its own waiting bit.
task automatic test_release_status_early();
  int straddled = 0;
  boot();
  env.axi[0].quiet_timing();
  for (int trial = 0; trial < 16; trial++) begin
    int g = 40 + trial;
    op_e op = (trial % 2) ? OP_FADD : OP_ADD;
    int members[$];
    int waiter, plain, first, last;
    int unsigned whole[2];
    ddb_axi_req reads[$];
    ddb_axi_req last_req;
    logic [1:0] resp;
    bit settled_seen = 0;
    int settled_reads[2] = '{0, 0};
    int pending_reads = 0;
    longint release_epoch;
    shuffle_members(members);
    waiter = members[0];
    plain = members[1];
    first = ((trial / 2) % 2) ? waiter : plain;
    last = (first == waiter) ? plain : waiter;
    env.configure(0, g, root_cfg((64'(1) << waiter) | (64'(1) << plain), op, 4'h6));
    foreach (whole[i]) whole[i] = $urandom_range(1000, 1);
    env.model.fadd_expected[0][g] = ddb_model::fp32_whole(whole[0] + whole[1]);
    env.arrive(0, first, g, {$urandom, ddb_model::fp32_whole(whole[0])}, first == waiter, resp, 4'h6);
    env.check(resp == AXI_OKAY, $sformatf("trial %0d: first arrival refused", trial));
    env.wait_cycles(20);

    // status reads of both members, with the last arrival submitted behind the first few
    for (int i = 0; i < 48; i++) begin
      ddb_axi_req req = env.make_read((i % 2) ? waiter : plain, ADDR_STATUS);
      req.check_data = 0;
      reads.push_back(req);
      env.axi[0].submit(req);
      if (i == 6) begin
        last_req = env.make_write(last, ((last == waiter) ? ADDR_WAIT : ADDR_ARRIVE) + 16'(8 * g),
                                  {$urandom, ddb_model::fp32_whole(whole[1])}, 4'h6);
        env.axi[0].submit(last_req);
      end
    end
    foreach (reads[i]) while (!reads[i].done) @(posedge clk);
    while (!last_req.done) @(posedge clk);
    env.check(last_req.bresp == AXI_OKAY, $sformatf("trial %0d: last arrival refused", trial));

    foreach (reads[i]) begin
      member_status_t seen = reads[i].rdata[0];
      int m = reads[i].member;
      string who = $sformatf("trial %0d %s read %0d of member %0d", trial, op.name(), i, m);
      if (reads[i].accept_cycle <= last_req.accept_cycle) continue;
      if (seen.pending) begin
        pending_reads++;
        env.check(!settled_seen, $sformatf("%s: pending again after a settled read", who));
        env.check(seen.outcome == OUT_NONE && !seen.wake, $sformatf("%s: pending with outcome %s wake %0b", who,
                                                                     seen.outcome.name(), seen.wake));
        continue;
      end
      settled_seen = 1;
      settled_reads[m == waiter]++;
      env.check(seen.outcome == OUT_RELEASED && !seen.counted && seen.group == FLIT_GROUP_W'(g),
                $sformatf("%s: outcome %s counted %0b group %0d", who, seen.outcome.name(), seen.counted, seen.group));
      env.check(seen.waiting == (m == waiter), $sformatf("%s: waiting %0b", who, seen.waiting));
      env.check(seen.wake == ((m == waiter) && settled_reads[1] == 1), $sformatf(
                "%s: wake bit %0b on settled read %0d", who, seen.wake, settled_reads[m == waiter]));
    end
    foreach (reads[i])
      if (reads[i].accept_cycle > env.rise_cycle[0][waiter] && env.rise_cycle[0][waiter] > last_req.accept_cycle) begin
        member_status_t seen = reads[i].rdata[0];
        env.check(!seen.pending, $sformatf("trial %0d: read %0d of member %0d accepted after the wake rose shows pending",
                                           trial, i, reads[i].member));
      end
    if (pending_reads > 0 && settled_reads[0] > 0 && settled_reads[1] > 0) straddled++;
    $display("trial %0d %s: %0d pending reads, %0d and %0d settled reads of the plain and the waiting member", trial,
             op.name(), pending_reads, settled_reads[0], settled_reads[1]);

    forget_wake(waiter);
    env.await_outcome(0, waiter, 1'b0);
    env.await_outcome(0, plain, 1'b0);
  end
  env.check(straddled > 0, "no read stream straddled a release");
  check_all_groups();
endtask

// An integer group runs episodes while seven FADD groups keep the fold busy. The completing integer
// arrival must wake its member within 25 cycles of its W beat: 8 for the leaf budget, 13 for an FADD
// arrival ahead of it in the queue and 4 for fold writes ahead of the release write.
localparam int INTEGER_WAKE_BOUND = 25;

task automatic test_integer_under_fadd_load();
  int g = 7;
  int worst = 0;
  int over = 0;
  int episodes_before;
  boot();
  env.lag_window = 200;
  env.configure(0, g, root_cfg(64'h3, OP_ADD, 4'h1));
  start_fadd_load(100, 7, 8, 4'h2);
  env.wait_cycles(300);
  episodes_before = fadd_load_episodes;
  for (int e = 0; e < 120; e++) begin
    logic [1:0] resp;
    int latency;
    env.arrive(0, 0, g, {$urandom, $urandom}, 1'b0, resp, 4'h1);
    env.check(resp == AXI_OKAY, "integer arrival refused");
    repeat ($urandom_range(6, 0)) @(posedge clk);
    env.arrive(0, 1, g, {$urandom, $urandom}, 1'b1, resp, 4'h1);
    env.check(resp == AXI_OKAY, "integer arrival refused");
    env.wait_wake(0, 1, 2000);
    latency = int'(env.rise_cycle[0][1] - env.accept_cycle[0][1]);
    if (latency > worst) worst = latency;
    if (latency > INTEGER_WAKE_BOUND) begin
      over++;
      env.fail($sformatf("episode %0d: wake %0d cycles after the completing W beat, bound %0d", e, latency,
                         INTEGER_WAKE_BOUND));
    end
    env.await_outcome(0, 1, 1'b1);
    env.await_outcome(0, 0, 1'b0);
  end
  $display("integer_under_fadd_load: 120 integer episodes, worst %0d cycles from the completing W beat to the wake (bound %0d), %0d FADD episodes meanwhile",
           worst, INTEGER_WAKE_BOUND, fadd_load_episodes - episodes_before);
  env.check(fadd_load_episodes - episodes_before >= 100, "too few FADD episodes ran alongside");
  stop_fadd_load();
  check_all_groups();
endtask

// A group is written to FADD and enabled, and later written back to ADD and enabled, while an arrival to
// it waits at the head of the arrival queue behind FADD groups that fill the fold (DR-31). The arrival is
// refused or counted depending on the grant order, and the episode must complete either way.
task automatic test_fadd_op_change_race();
  int g = 20;
  int counted = 0;
  int refused = 0;
  boot();
  env.lag_window = 200;
  start_fadd_load(100, 6, 16, 4'h2);
  env.wait_cycles(300);
  for (int trial = 0; trial < 24; trial++) begin
    op_e op = (trial % 2) ? OP_ADD : OP_FADD;
    int delay = 14 + 2 * ((trial / 2) % 12);
    int unsigned whole[4];
    int unsigned sum = 0;
    logic [DATA_W-1:0] operand[4];
    logic [DATA_W-1:0] int_sum = '0;
    ddb_axi_req racer;
    member_status_t seen;
    logic [1:0] resp;
    gcfg_t cfg = root_cfg(64'hf, op, 4'h5);
    logic [TENANT_W-1:0] old_tenant;
    bit ok;
    foreach (whole[i]) begin
      whole[i] = $urandom_range(1000, 1);
      sum += whole[i];
      operand[i] = (op == OP_FADD) ? {$urandom, ddb_model::fp32_whole(whole[i])} : {$urandom, $urandom};
    end
    env.model.fadd_expected[0][g] = ddb_model::fp32_whole(sum);

    // out of service, then rewritten and enabled while member 0 arrives
    if (env.model.grp[0][g].state == GS_ACTIVE) begin
      env.group_cmd(0, g, CMD_QUIESCE);
      env.group_cmd(0, g, CMD_DISABLE);
    end
    // before the WRITE lands, the group still has its old tenant, which is 0 after reset
    old_tenant = env.model.grp[0][g].tenant;
    env.defer[0][g] = 1;
    racer = env.make_write(0, ADDR_ARRIVE + 16'(8 * g), operand[0], 4'h5);
    fork
      begin
        env.group_command(0, g, CMD_WRITE, cfg, ok);
        env.check(ok, "WRITE refused by the model");
        env.group_command(0, g, CMD_ENABLE, cfg, ok);
        env.check(ok, "ENABLE refused by the model");
      end
      begin
        env.wait_cycles(delay);
        env.axi[0].submit(racer);
      end
    join
    while (!racer.done) @(posedge clk);
    do begin
      env.peek_status(0, 0, seen);
      if (seen.pending && !seen.counted) env.wait_cycles(4);
    end while (seen.pending && !seen.counted);
    env.defer[0][g] = 0;
    env.deferred.delete();
    if (seen.pending) begin
      outcome_e reason;
      counted++;
      env.check(env.model.grp[0][g].state == GS_ACTIVE, "counted arrival to a group the model has not enabled");
      void'(env.model.decide(0, 0, env.cycle, reason));
      env.check(racer.bresp == AXI_OKAY, $sformatf("trial %0d: counted arrival answered %0d", trial, racer.bresp));
    end else begin
      refused++;
      env.check(seen.outcome == OUT_REF_DISABLED || (seen.outcome == OUT_REF_TENANT && old_tenant != 4'h5), $sformatf(
                "trial %0d: racing arrival refused with %s", trial, seen.outcome.name()));
      env.model.refuse(0, 0, seen.outcome, env.cycle);
      env.check(racer.bresp == AXI_SLVERR, $sformatf("trial %0d: refused arrival answered %0d", trial, racer.bresp));
    end
    $display("trial %0d %s: arrival %0d cycles into the commands, %s", trial, op.name(), delay,
             seen.pending ? "counted" : seen.outcome.name());

    // the rest of the episode, and member 0 again if it was refused
    if (!seen.pending) begin
      env.arrive(0, 0, g, operand[0], 1'b0, resp, 4'h5);
      env.check(resp == AXI_OKAY, "member 0 refused after the enable");
    end
    for (int m = 1; m < 4; m++) env.spawn_arrival(0, m, g, operand[m], 6, 1'($urandom));
    env.await_outcome(0, 0, 1'b0);
    wait_workers();
    foreach (operand[i]) int_sum += operand[i];
    for (int m = 0; m < 4; m++)
      expect_result(m, (op == OP_FADD) ? {32'h0, ddb_model::fp32_whole(sum)} : int_sum, $sformatf("trial %0d", trial));
  end
  $display("fadd_op_change_race: racing arrival counted in %0d trials and refused in %0d, %0d FADD episodes alongside",
           counted, refused, fadd_load_episodes);
  stop_fadd_load();
  check_all_groups();
endtask
