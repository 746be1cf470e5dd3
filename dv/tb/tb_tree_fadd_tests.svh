class tree_fadd_episode;
  logic [31:0] value[NUM_HUBS];
  logic [31:0] operand[NUM_HUBS][64];
endclass

class tree_fadd_config;
  string                  name;
  logic [NUM_HUBS-1:0]    hubs;
  logic [63:0]            member_mask[NUM_HUBS];
  logic [NUM_CHILDREN-1:0] child_mask[NUM_HUBS];
  tree_fadd_episode       episodes[$];
endclass

tree_fadd_config tree_fadd_configs[$];

// threads that program hubs or run root members side by side
int active_threads;

// generated sums

task automatic read_tree_fadd(string bench, string path);
  tree_fadd_config entry;
  tree_fadd_episode episode;
  bit mine = 0;
  int fd = $fopen(path, "r");
  if (fd == 0) $fatal(1, "FAIL %s: cannot open %s", test_name, path);
  while (!$feof(fd)) begin
    string line;
    string word;
    void'($fgets(line, fd));
    if (line.len() < 5 || line[0] == "#") continue;
    void'($sscanf(line, "%s", word));
    if (word == "config") begin
      string name_bench;
      int hubs;
      int count;
      void'($sscanf(line, "%s %s", word, name_bench));
      mine = (name_bench == bench);
      if (!mine) continue;
      entry = new();
      void'($sscanf(line, "%s %s %s %d %d", word, name_bench, entry.name, hubs, count));
      entry.hubs = '0;
      tree_fadd_configs.push_back(entry);
    end else if (!mine) continue;
    else if (word == "hub") begin
      int h;
      logic [63:0] mask;
      logic [3:0] children;
      void'($sscanf(line, "%s %d %h %h", word, h, mask, children));
      entry.hubs[h] = 1'b1;
      entry.member_mask[h] = mask;
      entry.child_mask[h] = children;
    end else if (word == "episode") begin
      episode = new();
      entry.episodes.push_back(episode);
    end else if (word == "value") begin
      int h;
      logic [31:0] value;
      int offset;
      string prefix;
      void'($sscanf(line, "%s %d %h", word, h, value));
      episode.value[h] = value;
      prefix = $sformatf("value %0d %08h ", h, value);
      offset = prefix.len();
      for (int i = 0; i < 64; i++) begin
        void'($sscanf(line.substr(offset, offset + 7), "%h", episode.operand[h][i]));
        offset += 9;
      end
    end
  end
  $fclose(fd);
endtask

task automatic load_tree_fadd(string bench);
  if (tree_fadd_configs.size() > 0) return;
  env.check(NUM_MEMBERS == 64, "the generated sums are for 64 member slots");
  read_tree_fadd(bench, "dv/tests/cases/fadd_tree_cases.txt");
  read_tree_fadd(bench, "dv/tests/cases/fadd_audit_tree.txt");
  env.check(tree_fadd_configs.size() > 0, $sformatf("no FADD cases for %s", bench));
endtask

function automatic tree_fadd_config find_tree_fadd(string name);
  foreach (tree_fadd_configs[i]) if (tree_fadd_configs[i].name == name) return tree_fadd_configs[i];
  $fatal(1, "FAIL %s: no FADD case %s", test_name, name);
  return null;
endfunction

// the group on every hub of the case, with the bookkeeping of tree_group
task automatic tree_fadd_group(int g, tree_fadd_config entry, logic [TENANT_W-1:0] tenant);
  used_groups[g] = 1'b1;
  tree_groups.push_back(g);
  tree_hubs[g] = entry.hubs;
  for (int h = 0; h < hub_count; h++) begin
    gcfg_t cfg = '0;
    tree_members[g][h] = '0;
    if (!entry.hubs[h]) continue;
    tree_members[g][h] = entry.member_mask[h];
    cfg.member_mask = entry.member_mask[h];
    cfg.child_mask = entry.child_mask[h];
    cfg.root = (h == 0);
    cfg.op = OP_FADD;
    cfg.tenant = tenant;
    env.configure(h, g, cfg);
  end
endtask

function automatic void expect_tree_sums(int g, tree_fadd_episode episode);
  for (int h = 0; h < hub_count; h++) if (tree_hubs[g][h]) env.model.fadd_expected[h][g] = episode.value[h];
endfunction

task automatic tree_expect_result(int h, int m, logic [DATA_W-1:0] value, string what);
  logic [DATA_W-1:0] result;
  env.read_result(h, m, result);
  env.check(result == value, $sformatf("%s: hub %0d member %0d result %h, expected %h", what, h, m, result, value));
endtask

// every member of g arrives with its operand of the episode, then every result is read
task automatic run_tree_fadd(int g, tree_fadd_episode episode, int gap_max, string what);
  expect_tree_sums(g, episode);
  for (int h = 0; h < hub_count; h++)
    for (int m = 0; m < member_count; m++)
      if (tree_members[g][h][m])
        env.spawn_arrival(h, m, g, {$urandom, episode.operand[h][m]}, gap_max, 1'($urandom));
  wait_workers();
  for (int h = 0; h < hub_count; h++)
    for (int m = 0; m < member_count; m++)
      if (tree_members[g][h][m]) tree_expect_result(h, m, {32'h0, episode.value[0]}, what);
endtask

function automatic logic [NUM_HUBS-1:0] random_subtree();
  logic [NUM_HUBS-1:0] hubs = 1;
  for (int l = 0; l < NUM_LINKS; l++)
    if (primary_link(l) && hubs[LINK_PARENT[l]] && $urandom_range(9, 0) < 7) hubs[LINK_CHILD[l]] = 1'b1;
  return hubs;
endfunction

// an abort written by a quiesce at hub h, with the model moved at the write
task automatic quiesce_now(int h, int g, output logic [1:0] resp);
  bit ok;
  gcfg_t cfg = '0;
  fork
    env.lite[h].write(REG_GCMD, {20'h0, 4'(CMD_QUIESCE), 8'(g)}, resp);
    ok = env.model.command(h, g, CMD_QUIESCE, cfg, env.cycle);
  join
  env.check(ok && resp == AXI_OKAY, $sformatf("hub %0d group %0d: quiesce answered %0d", h, g, resp));
  env.wait_drain(h);
endtask

// tests

// FMAX groups on random subtrees, then the generated FADD cases of the bench one after another
task automatic test_tree_fp32(string bench);
  int fmax_groups[$];
  boot_tree();
  load_tree_fadd(bench);
  for (int i = 0; i < 3; i++) begin
    int g = pick_group();
    tree_group(g, OP_FMAX, 4'($urandom), random_subtree(), 5);
    fmax_groups.push_back(g);
  end
  foreach (fmax_groups[i]) spawn_group(fmax_groups[i], 4, 30);
  wait_workers();
  foreach (fmax_groups[i])
    for (int h = 0; h < hub_count; h++)
      for (int m = 0; m < member_count; m++)
        if (tree_members[fmax_groups[i]][h][m])
          tree_expect_result(h, m, env.model.row_value(h, m), "FMAX");

  foreach (tree_fadd_configs[i]) begin
    int g;
    if (tree_fadd_configs[i].name.substr(0, 5) != "random") continue;
    g = pick_group();
    tree_fadd_group(g, tree_fadd_configs[i], 4'($urandom));
    foreach (tree_fadd_configs[i].episodes[e])
      run_tree_fadd(g, tree_fadd_configs[i].episodes[e], 30, $sformatf("%s episode %0d", tree_fadd_configs[i].name, e));
  end
  check_tree();
endtask

// infinities and zeros of both signs meeting as child partials, and child partials meeting a local sum, at
// the mid hub and at the root
task automatic test_tree_fadd_inf_zero();
  string names[2] = '{"inf_zero", "inf_zero_local"};
  boot_tree();
  load_tree_fadd("hub5");
  foreach (names[i]) begin
    tree_fadd_config entry = find_tree_fadd(names[i]);
    int g = pick_group();
    tree_fadd_group(g, entry, 4'h3);
    foreach (entry.episodes[e]) run_tree_fadd(g, entry.episodes[e], 20, $sformatf("%s episode %0d", names[i], e));
  end
  check_tree();
endtask

// every group open at the root at once, then completed by the root members one after another
task automatic test_fadd_all_groups();
  tree_fadd_config configs[NUM_GROUPS];
  boot_tree();
  load_tree_fadd("hub5");
  env.check(NUM_GROUPS == 4 * NUM_MEMBERS, "the cases assume four hubs of members for every group");
  for (int g = 0; g < NUM_GROUPS; g++) configs[g] = find_tree_fadd($sformatf("all%0d", g));

  // the hubs are programmed side by side
  for (int h = 0; h < hub_count; h++)
    fork
      automatic int hub = h;
      begin
        active_threads++;
        for (int g = 0; g < NUM_GROUPS; g++) begin
          gcfg_t cfg = '0;
          if (!configs[g].hubs[hub]) continue;
          cfg.member_mask = configs[g].member_mask[hub];
          cfg.child_mask = configs[g].child_mask[hub];
          cfg.root = (hub == 0);
          cfg.op = OP_FADD;
          cfg.tenant = 4'(g);
          env.configure(hub, g, cfg);
        end
        active_threads--;
      end
    join_none
  #0;
  while (active_threads > 0) @(posedge clk);
  for (int g = 0; g < NUM_GROUPS; g++) begin
    used_groups[g] = 1'b1;
    tree_groups.push_back(g);
    tree_hubs[g] = configs[g].hubs;
    for (int h = 0; h < hub_count; h++) tree_members[g][h] = configs[g].hubs[h] ? configs[g].member_mask[h] : '0;
    expect_tree_sums(g, configs[g].episodes[0]);
  end

  // every member below the root arrives once and waits
  for (int g = 0; g < NUM_GROUPS; g++)
    for (int h = 1; h < hub_count; h++)
      for (int m = 0; m < member_count; m++)
        if (tree_members[g][h][m]) begin
          ddb_axi_req req = env.make_write(m, ADDR_WAIT + 16'(8 * g), {$urandom, configs[g].episodes[0].operand[h][m]},
                                           4'(g));
          env.axi[h].submit(req);
        end
  for (int h = 1; h < hub_count; h++) while (env.axi[h].outstanding() > 0) @(posedge clk);
  env.wait_cycles(2000);
  for (int g = 0; g < NUM_GROUPS; g += 17) begin
    bit ok;
    gcfg_t cfg = '0;
    env.group_command(0, g, CMD_READ, cfg, ok);
    env.reg_expect(0, REG_GRD_STATE, env.model.grd_state(0, g), env.model.grd_state_mask(0, g));
  end

  // eight root members, each through its 32 groups
  for (int r = 0; r < 8; r++)
    fork
      automatic int member = r;
      begin
        active_threads++;
        for (int g = member; g < NUM_GROUPS; g += 8) begin
          logic [1:0] resp;
          env.arrive(0, member, g, {$urandom, configs[g].episodes[0].operand[0][member]}, 1'b0, resp, 4'(g));
          env.check(resp == AXI_OKAY, $sformatf("root member %0d refused by group %0d", member, g));
          env.await_outcome(0, member, 1'b0);
          tree_expect_result(0, member, {32'h0, configs[g].episodes[0].value[0]}, $sformatf("group %0d", g));
        end
        active_threads--;
      end
    join_none
  #0;
  while (active_threads > 0) @(posedge clk);

  for (int g = 0; g < NUM_GROUPS; g++)
    for (int h = 1; h < hub_count; h++)
      for (int m = 0; m < member_count; m++)
        if (tree_members[g][h][m]) begin
          env.await_outcome(h, m, 1'b1);
          tree_expect_result(h, m, {32'h0, configs[g].episodes[0].value[0]}, $sformatf("group %0d", g));
        end
  for (int h = 0; h < hub_count; h++) begin
    env.check_wakes(h);
    env.reg_expect(h, REG_PROTO_COUNT, env.model.proto_count[h]);
  end
endtask

// A quiesce at the root during a burst at the mid hub and during a burst at the root, a link loss during a
// burst at the mid hub, and a quiesce at the mid hub during its own burst. In the last, hub 4 stays out so
// that hub 1's episode is still incomplete when the quiesce lands, and hub 1's members enter another group.
task automatic test_fadd_abort_during_fold();
  tree_fadd_config entry;
  tree_fadd_config next;
  tree_fadd_config mid_next;
  int g;
  int g_next;
  int g_mid_next;
  boot_tree();
  load_tree_fadd("hub5");
  entry = find_tree_fadd("fold_abort");
  next = find_tree_fadd("fold_next");
  mid_next = find_tree_fadd("mid_next");
  g = pick_group();
  tree_fadd_group(g, entry, 4'h6);
  g_next = pick_group();
  tree_fadd_group(g_next, next, 4'h6);
  g_mid_next = pick_group();
  tree_fadd_group(g_mid_next, mid_next, 4'h6);
  for (int h = 0; h < hub_count; h++) env.axi[h].quiet_timing();

  for (int trial = 0; trial < 8; trial++) begin
    logic [1:0] resp;
    ddb_axi_req writes[$];
    int burst_hub = (trial == 2 || trial == 3) ? 0 : 1;
    bit link_fault = (trial == 4);
    int abort_hub = (trial >= 5) ? 1 : 0;
    int episode = trial % 4;
    int moved = 0;

    // the burst
    tolerate_aborts(g, 1'b1);
    for (int h = 0; h < hub_count; h++) begin
      if (!tree_hubs[g][h] || (burst_hub == 1 && h == 0) || (burst_hub == 0 && h != 0)) continue;
      if (abort_hub == 1 && h != 1) continue;
      for (int m = 0; m < member_count; m++) begin
        ddb_axi_req req;
        if (!tree_members[g][h][m]) continue;
        req = env.make_write(m, ADDR_WAIT + 16'(8 * g), {$urandom, entry.episodes[episode].operand[h][m]}, 4'h6);
        env.axi[h].submit(req);
        writes.push_back(req);
      end
    end
    foreach (writes[i]) while (!writes[i].done) @(posedge clk);
    foreach (writes[i]) env.check(writes[i].bresp == AXI_OKAY, $sformatf("trial %0d: burst arrival refused", trial));

    // root members move to the root-only group as soon as the abort reaches them
    if (burst_hub == 0) begin
      env.model.fadd_expected[0][g_next] = next.episodes[trial].value[0];
      for (int m = 0; m < member_count; m++)
        fork
          automatic int member = m;
          begin
            logic [1:0] move_resp;
            while (env.axi_vif[0].wake[member] !== 1'b1) @(negedge clk);
            env.arrive(0, member, g_next, {$urandom, next.episodes[trial].operand[0][member]}, 1'b0, move_resp, 4'h6);
            env.check(move_resp == AXI_OKAY, $sformatf("trial %0d: member %0d refused by the next group", trial,
                                                       member));
            moved++;
          end
        join_none
    end

    // hub 1's members move to the next group as soon as the abort reaches them
    if (abort_hub == 1) begin
      tree_fadd_episode mid_episode = mid_next.episodes[trial-5];
      expect_tree_sums(g_mid_next, mid_episode);
      for (int m = 0; m < member_count; m++)
        fork
          automatic int member = m;
          begin
            logic [1:0] move_resp;
            while (env.axi_vif[1].wake[member] !== 1'b1) @(negedge clk);
            env.arrive(1, member, g_mid_next, {$urandom, mid_episode.operand[1][member]}, 1'b0, move_resp, 4'h6);
            env.check(move_resp == AXI_OKAY, $sformatf("trial %0d: hub 1 member %0d refused by the next group", trial,
                                                       member));
            moved++;
          end
        join_none
    end

    // a quiesce at the root or at hub 1, or the loss of the link between the root and hub 1
    env.wait_cycles(abort_hub == 1 ? 3 * (trial - 5) : (trial % 2 ? 6 : 0));
    if (link_fault) begin
      u_tree.link_en[0] = 1'b0;
      env.wait_link_lost(0, 0);
      env.wait_link_lost(1, PORT_PARENT);
      env.wait_cycles(4 * NUM_GROUPS + 200);
      env.model.link_down(0, 0, env.cycle);
      u_tree.link_en[0] = 1'b1;
      wait_link_active(0, 20000);
    end else begin
      quiesce_now(abort_hub, g, resp);
      env.wait_cycles(600);
    end
    tolerate_aborts(g, 1'b0);
    if (abort_hub == 1) begin
      while (moved < member_count) @(posedge clk);
      for (int m = 0; m < member_count; m++) begin
        env.await_outcome(1, m, 1'b0);
        tree_expect_result(1, m, {32'h0, mid_next.episodes[trial-5].value[0]}, $sformatf("trial %0d next group",
                                                                                        trial));
      end
    end
    if (burst_hub == 0) begin
      while (moved < member_count) @(posedge clk);
      for (int m = 0; m < member_count; m++) begin
        env.await_outcome(0, m, 1'b0);
        tree_expect_result(0, m, {32'h0, next.episodes[trial].value[0]}, $sformatf("trial %0d next group", trial));
      end
    end
    for (int h = 1; h < hub_count; h++)
      for (int m = 0; m < member_count; m++)
        if (tree_members[g][h][m] && burst_hub == 1 && abort_hub == 0) env.await_outcome(h, m, 1'b1);
    for (int h = 0; h < hub_count; h++) if (tree_hubs[g][h]) env.check_group(h, g);

    // one epoch for the tree, the quiesced hub re-enabled last, then an episode that must be exact
    realign(g);
    if (!link_fault) env.group_cmd(abort_hub, g, CMD_REENABLE);
    if (link_fault) realign(g_mid_next);
    run_tree_fadd(g, entry.episodes[episode], 10, $sformatf("trial %0d after the abort", trial));
  end
  check_tree();
endtask
