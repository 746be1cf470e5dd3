function automatic logic [NUM_MEMBERS-1:0] half_mask(logic [NUM_MEMBERS-1:0] allowed);
  logic [NUM_MEMBERS-1:0] mask;
  case ($urandom % 4)
    0: mask = allowed;
    1: mask = allowed & {$urandom, $urandom} & {$urandom, $urandom};
    default: mask = allowed & {$urandom, $urandom};
  endcase
  if (mask == '0) mask = allowed & -allowed;
  return mask;
endfunction

// common steps

// every member of the case arrives once with its operand, in random order with random waiting, then every
// member must read the case's expected value
task automatic run_half_episode(int g, half_case entry, int gap_max, string what);
  int members[$];
  int remaining;
  if (ddb_model::fold_format(env.model.grp[0][g].op) != FOLD_NONE)
    env.model.fadd_expected[0][g] = {16'h0, entry.expected};
  for (int m = 0; m < member_count; m++) if (entry.mask[m]) members.push_back(m);
  members.shuffle();
  remaining = members.size();
  foreach (members[k])
    fork
      automatic int member = members[k];
      begin
        logic [1:0] resp;
        bit waiting = 1'($urandom);
        repeat ($urandom_range(gap_max, 0)) @(posedge clk);
        env.arrive(0, member, g, half_operand(entry.operand[member]), waiting, resp, env.model.grp[0][g].tenant);
        env.check(resp == AXI_OKAY, $sformatf("%s: arrival of member %0d answered %0d", what, member, resp));
        if (resp == AXI_OKAY) env.await_outcome(0, member, waiting, 50000);
        remaining--;
      end
    join_none
  while (remaining > 0) @(posedge clk);
  foreach (members[k]) expect_result(members[k], {48'h0, entry.expected}, what);
endtask

// one episode of a maximum group with random operands, checked against the model's maximum; with open_read
// the group is read back before its last member arrives
task automatic run_max_episode(int g, int gap_max, string what, bit open_read = 0);
  int members[$];
  int remaining;
  logic [15:0] top;
  fold_fmt_e fmt = half_fmt(env.model.grp[0][g].op);
  logic [15:0] value[64];
  for (int m = 0; m < member_count; m++)
    if (env.model.grp[0][g].member_mask[m]) begin
      members.push_back(m);
      value[m] = half_random(fmt);
      top = (members.size() == 1) ? value[m] : ddb_model::half_max(top, value[m], fmt);
    end
  if (open_read) begin
    run_open_episode(g, value, top, what);
    env.check(env.model.row_value(0, members[0]) == {48'h0, top}, $sformatf("%s: the model's maximum %h, expected %h",
              what, env.model.row_value(0, members[0]), top));
    return;
  end
  members.shuffle();
  remaining = members.size();
  foreach (members[k])
    fork
      automatic int member = members[k];
      begin
        logic [1:0] resp;
        bit waiting = 1'($urandom);
        repeat ($urandom_range(gap_max, 0)) @(posedge clk);
        env.arrive(0, member, g, half_operand(value[member]), waiting, resp, env.model.grp[0][g].tenant);
        env.check(resp == AXI_OKAY, $sformatf("%s: arrival of member %0d answered %0d", what, member, resp));
        if (resp == AXI_OKAY) env.await_outcome(0, member, waiting, 50000);
        remaining--;
      end
    join_none
  while (remaining > 0) @(posedge clk);
  env.check(env.model.row_value(0, members[0]) == {48'h0, top}, $sformatf("%s: the model's maximum %h, expected %h", what,
            env.model.row_value(0, members[0]), top));
  foreach (members[k]) expect_result(members[k], {48'h0, top}, what);
endtask

// The members arrive one after another, and the group is read back before the last of them. A maximum's acc
// then holds the maximum so far with every bit above the format at 0, and a sum's acc holds -0, because a
// hub without children parks nothing in it.
task automatic run_open_episode(int g, logic [15:0] value[64], logic [15:0] expected, string what);
  int members[$];
  bit waiting[NUM_MEMBERS];
  if (ddb_model::fold_format(env.model.grp[0][g].op) != FOLD_NONE) env.model.fadd_expected[0][g] = {16'h0, expected};
  for (int m = 0; m < member_count; m++) if (env.model.grp[0][g].member_mask[m]) members.push_back(m);
  members.shuffle();
  foreach (members[k]) begin
    logic [1:0] resp;
    waiting[members[k]] = 1'($urandom);
    if (k == members.size() - 1) env.check_group(0, g);
    env.arrive(0, members[k], g, half_operand(value[members[k]]), waiting[members[k]], resp,
               env.model.grp[0][g].tenant);
    env.check(resp == AXI_OKAY, $sformatf("%s: arrival of member %0d answered %0d", what, members[k], resp));
  end
  foreach (members[k]) env.await_outcome(0, members[k], waiting[members[k]], 50000);
  foreach (members[k]) expect_result(members[k], {48'h0, expected}, what);
endtask

// tests

// Sums of random masks against the generated cases, the first episode of each mask read back while open, and
// the generated edge cases. Then maxima of random operands on random masks, again the first episode read back
// while open, then BADD, HADD, BMAX, HMAX and FADD groups on disjoint members running episodes side by side.
task automatic test_half_ops(int sum_masks, int max_episodes, int mixed_episodes);
  int g = 0;
  int sum_group[2];
  int threads = 0;
  boot();
  load_half_cases();
  load_fadd_cases();

  // sums, three episodes of each mask, the two formats in turn
  for (int k = 0; k < 3 * sum_masks; k++)
    foreach (HALF_FORMATS[f]) begin
      half_case entry = find_half_case("random", HALF_FORMATS[f], k);
      if (k % 3 == 0) begin
        sum_group[f] = ++g;
        env.configure(0, g, root_cfg(entry.mask, half_sum_op(HALF_FORMATS[f]), TENANT_W'(g)));
      end
      env.check(env.model.grp[0][sum_group[f]].member_mask == entry.mask, "a case changes the mask of its group");
      if (k % 3 == 0) run_open_episode(sum_group[f], entry.operand, entry.expected, $sformatf("%s case %0d",
                                       HALF_FORMATS[f].name(), k));
      else run_half_episode(sum_group[f], entry, 20, $sformatf("%s case %0d", HALF_FORMATS[f].name(), k));
    end

  // overflow, ties and subnormal results, each decided by one add, on groups 120 and up
  foreach (HALF_FORMATS[f])
    for (int k = 0; k < count_half_cases("edge", HALF_FORMATS[f]); k++) begin
      half_case entry = find_half_case("edge", HALF_FORMATS[f], k);
      int edge_group = 120 + f * 40 + k;
      env.configure(0, edge_group, root_cfg(entry.mask, half_sum_op(HALF_FORMATS[f]), 4'h7));
      run_half_episode(edge_group, entry, 6, $sformatf("%s edge %0d", HALF_FORMATS[f].name(), k));
    end

  // maxima
  foreach (HALF_FORMATS[f])
    for (int i = 0; i < 3; i++) begin
      op_e op = half_max_op(HALF_FORMATS[f]);
      g++;
      env.configure(0, g, root_cfg(half_mask('1), op, TENANT_W'(g)));
      for (int e = 0; e < max_episodes; e++)
        run_max_episode(g, 20, $sformatf("%s group %0d episode %0d", op.name(), g, e), e == 0);
      env.check_group(0, g);
    end

  // every operator beside the others: BADD on members 0 to 15, HADD on 16 to 31, BMAX on 32 to 39, HMAX on
  // 40 to 47 and FADD on 48 to 63
  env.configure(0, 100, root_cfg(64'hffff, OP_BADD, 4'h1));
  env.configure(0, 101, root_cfg(64'hffff << 16, OP_HADD, 4'h1));
  env.configure(0, 102, root_cfg(64'hff << 32, OP_BMAX, 4'h1));
  env.configure(0, 103, root_cfg(64'hff << 40, OP_HMAX, 4'h1));
  for (int t = 0; t < 2; t++) env.configure(0, 104 + t, fadd_cfg(find_fadd_case($sformatf("traffic%0d", 2 + t), 0).mask, 4'h1));
  for (int t = 0; t < 6; t++)
    fork
      automatic int thread = t;
      begin
        threads++;
        for (int e = 0; e < mixed_episodes; e++) begin
          string what = $sformatf("group %0d episode %0d beside the others", 100 + thread, e);
          // one call for each thread, because Verilator keeps the locals of a task call that no fork
          // captures in one place for every thread that makes that call
          case (thread)
            0: run_half_episode(100, find_half_case("mixed", FOLD_BF16, e % 8), 3, what);
            1: run_half_episode(101, find_half_case("mixed", FOLD_F16, e % 8), 3, what);
            2: run_max_episode(102, 3, what);
            3: run_max_episode(103, 3, what);
            4: run_fadd_episode(104, find_fadd_case("traffic2", e % 16), 3, what);
            default: run_fadd_episode(105, find_fadd_case("traffic3", e % 16), 3, what);
          endcase
        end
        threads--;
      end
    join_none
  #0;
  while (threads > 0) @(posedge clk);
  check_all_groups();
endtask

// +inf with -inf, +0 with -0 and -0 with -0 in one episode, summed and maximized in both formats
task automatic test_half_inf_zero();
  int g = 0;
  boot();
  load_half_cases();
  foreach (HALF_FORMATS[f]) begin
    fold_fmt_e fmt = HALF_FORMATS[f];
    env.check(count_half_cases("inf_zero", fmt) == count_half_cases("max_inf_zero", fmt), "sum and maximum cases differ");
    for (int k = 0; k < count_half_cases("inf_zero", fmt); k++) begin
      half_case sum_case = find_half_case("inf_zero", fmt, k);
      half_case max_case = find_half_case("max_inf_zero", fmt, k);
      env.configure(0, 10 + g, root_cfg(sum_case.mask, half_sum_op(fmt), 4'h6));
      run_half_episode(10 + g, sum_case, 6, $sformatf("%s inf_zero sum %0d", fmt.name(), k));
      env.configure(0, 11 + g, root_cfg(max_case.mask, half_max_op(fmt), 4'h6));
      run_half_episode(11 + g, max_case, 6, $sformatf("%s inf_zero maximum %0d", fmt.name(), k));
      g += 2;
    end
  end
  $display("half_inf_zero: %0d episodes", g);
  check_all_groups();
endtask

// one member with a NaN that is not canonical, passed on without an add, in every operator
task automatic test_half_nan();
  int g = 0;
  boot();
  load_half_cases();
  foreach (HALF_FORMATS[f]) begin
    fold_fmt_e fmt = HALF_FORMATS[f];
    for (int k = 0; k < count_half_cases("nan", fmt); k++) begin
      half_case sum_case = find_half_case("nan", fmt, k);
      half_case max_case = find_half_case("max_nan", fmt, k);
      env.check(sum_case.expected == ddb_model::half_qnan(fmt) && max_case.expected == ddb_model::half_qnan(fmt),
                "a lone NaN case does not expect the canonical NaN");
      env.configure(0, 20 + g, root_cfg(sum_case.mask, half_sum_op(fmt), 4'h2));
      run_half_episode(20 + g, sum_case, 0, $sformatf("%s lone NaN sum %0d", fmt.name(), k));
      env.configure(0, 21 + g, root_cfg(max_case.mask, half_max_op(fmt), 4'h2));
      run_half_episode(21 + g, max_case, 0, $sformatf("%s lone NaN maximum %0d", fmt.name(), k));
      g += 2;
    end
  end
  check_all_groups();
endtask

// A quiesce aborts a BADD burst of 63 members while its fold work is queued, the aborted members enter
// another BADD group at once, and the re-enabled group then sums a whole episode exactly. The fold's reads
// and writes of the result and fold table are watched, and in at least one trial the fold must still use the
// table after the quiesce was written, so that the abort meets work of the burst.
task automatic test_badd_abort_fold(int trials);
  int g = 200;
  int g_next = 201;
  int met_fold = 0;
  longint fold_last = -1;
  boot();
  load_half_cases();
  fork
    forever begin
      @(negedge clk);
      if (u_hub0.u_hub.fold_rd_valid || u_hub0.u_hub.fold_wr_valid) fold_last = env.cycle;
    end
  join_none
  for (int trial = 0; trial < trials; trial++) begin
    half_case burst = find_half_case("fold_burst", FOLD_BF16, trial % 8);
    half_case next = find_half_case("fold_next", FOLD_BF16, trial % 8);
    int late = $urandom_range(member_count - 1, 0);
    int delay = (trial < 8) ? 2 * trial : $urandom_range(20, 0);
    ddb_axi_req writes[$];
    ddb_axi_req movers[$];
    logic [1:0] resp;
    gcfg_t cfg = root_cfg(burst.mask, OP_BADD, 4'h9);
    bit ok;
    int moved = 0;
    longint written = -1;
    longint woken = -1;
    longint fold_at_wake = -1;

    env.axi[0].quiet_timing();
    if (trial == 0) begin
      env.configure(0, g, cfg);
      env.configure(0, g_next, root_cfg(next.mask, OP_BADD, 4'h9));
    end
    env.model.fadd_expected[0][g_next] = {16'h0, next.expected};

    // the burst, every member but one, waiting
    for (int m = 0; m < member_count; m++) begin
      ddb_axi_req req;
      if (m == late) continue;
      submit_arrival(m, g, half_operand(burst.operand[m]), 1'b1, 4'h9, req);
      writes.push_back(req);
    end
    wait_requests(writes);
    foreach (writes[i]) env.check(writes[i].bresp == AXI_OKAY, $sformatf("trial %0d: burst arrival refused", trial));

    // each member moves to the next group as soon as its wake shows the abort
    for (int m = 0; m < member_count; m++) begin
      if (m == late) continue;
      fork
        automatic int member = m;
        begin
          ddb_axi_req req;
          while (env.axi_vif[0].wake[member] !== 1'b1) @(negedge clk);
          // every member is woken in one cycle, before any of them moves
          if (woken < 0) begin
            woken = env.cycle;
            fold_at_wake = fold_last;
          end
          submit_arrival(member, g_next, half_operand(next.operand[member]), 1'b0, 4'h9, req);
          movers.push_back(req);
          moved++;
        end
      join_none
    end

    // the abort, a few cycles after the last B response
    env.wait_cycles(delay);
    written = env.cycle;
    fork
      env.lite[0].write(REG_GCMD, {20'h0, 4'(CMD_QUIESCE), 8'(g)}, resp);
      ok = env.model.command(0, g, CMD_QUIESCE, cfg, env.cycle);
    join
    env.check(ok && resp == AXI_OKAY, $sformatf("trial %0d: quiesce answered %0d", trial, resp));
    env.wait_drain(0);
    env.check_group(0, g);
    while (moved < member_count - 1) @(posedge clk);
    if (fold_at_wake >= written) met_fold++;
    $display("trial %0d: quiesce written at %0d, %0d cycles after the last B response, %s", trial, written, delay,
             $sformatf("wake at %0d, last fold access before it at %0d", woken, fold_at_wake));
    wait_requests(movers);
    foreach (movers[i])
      env.check(movers[i].bresp == AXI_OKAY, $sformatf("trial %0d: member %0d refused by the next group", trial,
                                                       movers[i].member));

    // the late member completes the next group, then the aborted group runs a whole episode
    env.arrive(0, late, g_next, half_operand(next.operand[late]), 1'b0, resp, 4'h9);
    for (int m = 0; m < member_count; m++) env.await_outcome(0, m, 1'b0);
    for (int m = 0; m < member_count; m++)
      expect_result(m, {48'h0, next.expected}, $sformatf("trial %0d next group", trial));
    env.group_cmd(0, g, CMD_REENABLE);
    env.axi[0].random_timing();
    run_half_episode(g, burst, 4, $sformatf("trial %0d after the abort", trial));
    env.check_group(0, g);
  end
  $display("badd_abort_fold: the fold used the table after the quiesce was written in %0d of %0d trials", met_fold,
           trials);
  env.check(met_fold > 0, "the fold was idle when every quiesce was written");
  check_all_groups();
endtask

// CMD_WRITE of each floating-point operator: accepted with FP32_EN, refused without it, the group unchanged
task automatic test_fp_op_refusal();
  op_e ops[6] = '{OP_FADD, OP_FMAX, OP_BADD, OP_BMAX, OP_HADD, OP_HMAX};
  boot();
  foreach (ops[i]) begin
    int g = 30 + i;
    bit ok;
    gcfg_t previous = root_cfg(64'h3 << (2 * i), OP_ADD, 4'h3);
    gcfg_t cfg = root_cfg(64'hf0 << (4 * i), ops[i], 4'h5);
    env.group_command(0, g, CMD_WRITE, previous, ok);
    env.check(ok, $sformatf("group %0d: WRITE of ADD refused by the model", g));
    env.group_command(0, g, CMD_WRITE, cfg, ok);
    env.check(ok == FP32_EN, $sformatf("group %0d: the model %s WRITE of %s with FP32_EN %0b", g,
                                       ok ? "accepts" : "refuses", ops[i].name(), FP32_EN));
    env.check_group(0, g);
    env.check(env.model.grp[0][g].op == (FP32_EN ? ops[i] : OP_ADD), $sformatf("group %0d: operator %s after the WRITE",
                                                                              g, env.model.grp[0][g].op.name()));

    // the group runs with what it holds
    env.group_cmd(0, g, CMD_ENABLE);
    if (FP32_EN) begin
      logic [NUM_MEMBERS-1:0] mask = env.model.grp[0][g].member_mask;
      // +0 in every format, summed or maximized, with random bits above the format
      for (int m = 0; m < member_count; m++)
        if (mask[m])
          env.spawn_arrival(0, m, g, (ops[i] inside {OP_FADD, OP_FMAX}) ? {$urandom, 32'h0} : half_operand(16'h0), 4,
                            1'($urandom));
      if (ddb_model::fold_format(ops[i]) != FOLD_NONE) env.model.fadd_expected[0][g] = '0;
      wait_workers();
      for (int m = 0; m < member_count; m++) if (mask[m]) expect_result(m, 64'h0, ops[i].name());
    end else begin
      for (int m = 2 * i; m < 2 * i + 2; m++) env.spawn_member(0, m, g, 2, 0, 6, 2);
      wait_workers();
    end
  end
  check_all_groups();
endtask

task automatic run_half_test(string name, output bit found);
  found = 1;
  case (name)
    "half_ops": test_half_ops(2, 3, 4);
    "half_ops_long": test_half_ops(8, 8, 24);
    "half_inf_zero": test_half_inf_zero();
    "half_nan": test_half_nan();
    "badd_abort_fold": test_badd_abort_fold(8);
    "badd_abort_fold_long": test_badd_abort_fold(24);
    "fp_op_refusal": test_fp_op_refusal();
    default: found = 0;
  endcase
endtask
