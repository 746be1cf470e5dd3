// groups opened at once in each wave of fadd_every_group, one counted opener each
localparam int AUDIT_WAVE_GROUPS = 56;
localparam int AUDIT_COMPLETERS = 8;

// Every group runs one FADD episode. A member has one pending arrival at a time, so one hub can hold at most
// 63 completable groups open. Waves of 56 groups are opened by members 0 to 55 and completed by members 56
// to 63.
task automatic test_fadd_every_group();
  int done_threads = 0;
  boot();
  load_fadd_cases();
  env.check(NUM_GROUPS == 4 * NUM_MEMBERS && member_count == AUDIT_WAVE_GROUPS + AUDIT_COMPLETERS,
            "the generated cases assume 256 groups and 64 members");
  for (int g = 0; g < NUM_GROUPS; g++) begin
    fadd_case entry = find_fadd_case("all256", g);
    env.configure(0, g, fadd_cfg(entry.mask, 4'(g)));
    env.model.fadd_expected[0][g] = entry.expected;
  end

  for (int first = 0; first < NUM_GROUPS; first += AUDIT_WAVE_GROUPS) begin
    int last = (first + AUDIT_WAVE_GROUPS < NUM_GROUPS) ? first + AUDIT_WAVE_GROUPS : NUM_GROUPS;
    ddb_axi_req writes[$];

    // the openers, back to back
    env.axi[0].quiet_timing();
    for (int g = first; g < last; g++) begin
      fadd_case entry = find_fadd_case("all256", g);
      int m = g % AUDIT_WAVE_GROUPS;
      ddb_axi_req req;
      submit_arrival(m, g, {$urandom, entry.operand[m]}, 1'b1, 4'(g), req);
      writes.push_back(req);
    end
    wait_requests(writes);
    foreach (writes[i])
      env.check(writes[i].bresp == AXI_OKAY, $sformatf("opener %0d refused with %0d groups open", writes[i].member, i));
    for (int g = first; g < last; g += 7) check_group_state(g);

    // the completers, each through its groups of the wave
    env.axi[0].random_timing();
    done_threads = 0;
    for (int c = 0; c < AUDIT_COMPLETERS; c++)
      fork
        automatic int member = AUDIT_WAVE_GROUPS + c;
        automatic int lane = c;
        begin
          for (int g = first; g < last; g++) begin
            fadd_case entry;
            logic [1:0] resp;
            if (g % AUDIT_WAVE_GROUPS % AUDIT_COMPLETERS != lane) continue;
            entry = find_fadd_case("all256", g);
            env.arrive(0, member, g, {$urandom, entry.operand[member]}, 1'b0, resp, 4'(g));
            env.check(resp == AXI_OKAY, $sformatf("completer %0d refused by group %0d", member, g));
            env.await_outcome(0, member, 1'b0);
            expect_result(member, {32'h0, entry.expected}, $sformatf("group %0d completer", g));
          end
          done_threads++;
        end
      join_none
    while (done_threads < AUDIT_COMPLETERS) @(posedge clk);

    for (int g = first; g < last; g++) begin
      fadd_case entry = find_fadd_case("all256", g);
      int m = g % AUDIT_WAVE_GROUPS;
      env.await_outcome(0, m, 1'b1);
      expect_result(m, {32'h0, entry.expected}, $sformatf("group %0d opener", g));
    end
  end
  check_all_groups();
endtask

// Busy arrivals are queued right behind a member's own arrival, while it still waits for its grant with its
// operand in the grant queue, and again once it is counted (DR-11).
task automatic test_fadd_busy_queued();
  int g_other = 120;
  logic [DATA_W-1:0] busy_operand[3] = '{64'h7f80_0000, 64'h7fc0_0001, 64'h4b00_0000};
  boot();
  load_fadd_cases();
  env.configure(0, g_other, fadd_cfg(64'h3, 4'h5));
  for (int k = 0; k < 8; k++) begin
    fadd_case entry = find_fadd_case("busy_queued", k);
    int g = 100 + k;
    int members[$];
    int busy[$];
    int last_member;
    ddb_axi_req writes[$];
    ddb_axi_req duplicates[$];
    logic [1:0] resp;
    if (k % 2) env.axi[0].random_timing();
    else env.axi[0].quiet_timing();
    env.configure(0, g, fadd_cfg(entry.mask, 4'h5));
    env.model.fadd_expected[0][g] = entry.expected;
    for (int m = 0; m < member_count; m++) if (entry.mask[m]) members.push_back(m);
    members.shuffle();
    last_member = members.pop_back();
    for (int i = 0; i < members.size() && i < 4; i++) busy.push_back(members[i]);

    // every member but the last, the first few followed at once by their busy arrivals
    foreach (members[i]) begin
      ddb_axi_req req;
      submit_arrival(members[i], g, {$urandom, entry.operand[members[i]]}, 1'(i % 2), 4'h5, req);
      writes.push_back(req);
      if (i < busy.size()) begin
        submit_arrival(members[i], g, busy_operand[i%3], 1'(i % 2 == 0), 4'h5, req);
        duplicates.push_back(req);
        submit_arrival(members[i], g_other, busy_operand[(i+1)%3], 1'b1, 4'h5, req);
        duplicates.push_back(req);
      end
    end
    wait_requests(writes);
    wait_requests(duplicates);
    foreach (writes[i]) env.check(writes[i].bresp == AXI_OKAY, $sformatf("case %0d: arrival refused", k));
    foreach (duplicates[i])
      env.check(duplicates[i].bresp == AXI_SLVERR, $sformatf("case %0d: busy arrival of member %0d answered %0d", k,
                                                             duplicates[i].member, duplicates[i].bresp));

    // once counted, more busy arrivals, then every status against the model
    foreach (busy[i]) env.arrive(0, busy[i], g, busy_operand[i%3], 1'b1, resp, 4'h5);
    foreach (busy[i]) begin
      member_status_t status;
      env.read_status(0, busy[i], status);
      env.check(status.pending && status.counted && status.group == FLIT_GROUP_W'(g), $sformatf(
                "case %0d: member %0d status %h after busy arrivals", k, busy[i], status));
      expect_result(busy[i], 64'h0, $sformatf("case %0d while counted", k));
    end
    env.check_group(0, g_other);

    env.arrive(0, last_member, g, {$urandom, entry.operand[last_member]}, 1'b0, resp, 4'h5);
    env.check(resp == AXI_OKAY, $sformatf("case %0d: last arrival refused", k));
    env.await_outcome(0, last_member, 1'b0);
    foreach (members[i]) env.await_outcome(0, members[i], 1'(i % 2));
    foreach (members[i]) expect_result(members[i], {32'h0, entry.expected}, $sformatf("case %0d", k));
    expect_result(last_member, {32'h0, entry.expected}, $sformatf("case %0d", k));
  end
  check_all_groups();
endtask

// the DR-24 orders with the eight arrivals accepted in consecutive cycles
task automatic test_fadd_level_bursts();
  int orders[2][8] = '{'{1, 0, 6, 7, 5, 4, 2, 3}, '{1, 0, 4, 5, 6, 7, 2, 3}};
  int g = 31;
  longint span_worst = 0;
  boot();
  load_fadd_cases();
  env.axi[0].quiet_timing();
  env.configure(0, g, fadd_cfg(64'hff, 4'h8));
  for (int k = 0; k < 8; k++) begin
    fadd_case entry = find_fadd_case("levels_burst", k);
    for (int order = 0; order < 2; order++) begin
      ddb_axi_req writes[$];
      longint span;
      env.model.fadd_expected[0][g] = entry.expected;
      for (int i = 0; i < 8; i++) begin
        ddb_axi_req req;
        int m = orders[order][i];
        submit_arrival(m, g, {$urandom, entry.operand[m]}, 1'b0, 4'h8, req);
        writes.push_back(req);
      end
      wait_requests(writes);
      foreach (writes[i])
        env.check(writes[i].bresp == AXI_OKAY, $sformatf("case %0d: arrival of member %0d refused", k,
                                                        writes[i].member));
      span = writes[7].accept_cycle - writes[0].accept_cycle;
      if (span > span_worst) span_worst = span;
      for (int m = 0; m < 8; m++) env.await_outcome(0, m, 1'b0);
      for (int m = 0; m < 8; m++) expect_result(m, {32'h0, entry.expected}, $sformatf("case %0d order %0d", k, order));
    end
  end

  // the folds of the first arrivals must still be running when the last ones come
  $display("fadd_level_bursts: eight arrivals accepted within %0d cycles at worst", span_worst);
  env.check(span_worst <= 24, "the arrivals of a burst were spread too far apart to overlap their folds");
  check_all_groups();
endtask

// A quiesce of an ABORTED group takes it out of service with no further abort, and the next episode at the
// aborted episode's epoch must not take up its partials.
task automatic test_quiesce_aborted();
  int g = 70;
  int g_idle = 71;
  logic [1:0] resp;
  boot();
  load_fadd_cases();
  env.reg_write(0, REG_PRESCALE, PRESCALE_MIN);
  env.reg_write(0, REG_TIMEOUT0, 3);
  env.configure(0, g_idle, root_cfg(64'h3 << 40, OP_ADD, 4'h6));
  for (int k = 0; k < 2; k++) begin
    fadd_case entry = find_fadd_case("after_quiesce", k);
    gcfg_t cfg = fadd_cfg(entry.mask, 4'h6);
    logic [EPOCH_W-1:0] aborted_epoch;
    int members[$];
    bit ok;
    member_status_t status;
    for (int m = 0; m < member_count; m++) if (entry.mask[m]) members.push_back(m);
    cfg.timeout_sel = 2'd1;
    if (k == 0) env.configure(0, g, cfg);
    else begin
      env.group_command(0, g, CMD_WRITE, cfg, ok);
      env.check(ok, "rewrite of the quiesced group refused");
      env.group_cmd(0, g, CMD_REENABLE);
    end

    // the lowest members leave partials of two levels, then the deadline aborts the episode
    aborted_epoch = env.model.grp[0][g].epoch;
    env.model.abort_tolerated[0][g] = 1'b1;
    for (int i = 0; i < 6; i++) env.arrive(0, members[i], g, 64'h4f00_0000 + 64'(i), 1'(i % 2), resp, 4'h6);
    repeat (4 * NUM_GROUPS + 8 * PRESCALE_MIN) @(posedge clk);
    env.model.abort_group(0, g, CAUSE_TIMEOUT, -1, env.cycle);
    env.model.abort_tolerated[0][g] = 1'b0;
    for (int i = 0; i < 6; i++) env.await_outcome(0, members[i], 1'(i % 2));
    env.check_group(0, g);
    env.reg_expect(0, REG_TIMEOUT_COUNT, k + 1);

    // the quiesce is taken at once, and the state, cause and epoch stay as the abort left them
    env.group_cmd(0, g, CMD_QUIESCE);
    env.check(env.model.grp[0][g].state == GS_QUIESCED, "the model did not quiesce the aborted group");
    env.check_group(0, g);
    env.reg_expect(0, REG_TIMEOUT_COUNT, k + 1);
    for (int i = 0; i < 6; i++) begin
      env.read_status(0, members[i], status);
      env.check(status.outcome == OUT_ABORT_TIMEOUT, $sformatf("member %0d outcome %s after the quiesce", members[i],
                                                               status.outcome.name()));
    end

    // quiesced: refusals, then the idle group still runs
    env.arrive(0, members[6], g, 64'h1, 1'b0, resp, 4'h6);
    env.read_status(0, members[6], status);
    env.check(resp == AXI_SLVERR && status.outcome == OUT_REF_QUIESCED, $sformatf(
              "arrival to the quiesced group answered %0d with outcome %s", resp, status.outcome.name()));
    env.group_cmd(0, g, CMD_QUIESCE);
    env.group_cmd(0, g, CMD_REARM);
    env.spawn_member(0, 40, g_idle, 2, 0, 4, 2);
    env.spawn_member(0, 41, g_idle, 2, 0, 4, 2);
    wait_workers();

    // back to the aborted episode's epoch and sense, then an episode from the highest member down
    cfg.timeout_sel = 2'd0;
    cfg.epoch = aborted_epoch;
    cfg.sense = 1'b0;
    env.group_command(0, g, CMD_WRITE, cfg, ok);
    env.group_command(0, g, CMD_SET_EPOCH, cfg, ok);
    env.check(ok, "SET_EPOCH of the quiesced group refused");
    env.group_cmd(0, g, CMD_REENABLE);
    env.model.fadd_expected[0][g] = entry.expected;
    for (int i = members.size() - 1; i >= 0; i--) begin
      env.arrive(0, members[i], g, {$urandom, entry.operand[members[i]]}, 1'b0, resp, 4'h6);
      env.check(resp == AXI_OKAY, $sformatf("arrival of member %0d refused after the re-enable", members[i]));
    end
    foreach (members[i]) env.await_outcome(0, members[i], 1'b0);
    foreach (members[i]) expect_result(members[i], {32'h0, entry.expected}, $sformatf("mask %h", entry.mask));
    env.group_cmd(0, g, CMD_QUIESCE);
  end
  check_all_groups();
endtask
