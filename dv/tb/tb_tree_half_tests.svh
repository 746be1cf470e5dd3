class half_tree_episode;
  logic [15:0] value[NUM_HUBS];
  logic [15:0] operand[NUM_HUBS][64];
endclass

class half_tree_config;
  string                   name;
  fold_fmt_e               fmt;
  logic [NUM_HUBS-1:0]     hubs;
  logic [63:0]             member_mask[NUM_HUBS];
  logic [NUM_CHILDREN-1:0] child_mask[NUM_HUBS];
  half_tree_episode        episodes[$];
endclass

half_tree_config half_tree_configs[$];

// generated sums

task automatic load_half_tree(string bench);
  string path = "dv/tests/cases/half_tree_cases.txt";
  half_tree_config entry;
  half_tree_episode episode;
  bit mine = 0;
  int fd;
  if (half_tree_configs.size() > 0) return;
  env.check(NUM_MEMBERS == 64, "the generated sums are for 64 member slots");
  fd = $fopen(path, "r");
  if (fd == 0) $fatal(1, "FAIL %s: cannot open %s", test_name, path);
  while (!$feof(fd)) begin
    string line;
    string word;
    void'($fgets(line, fd));
    if (line.len() < 5 || line[0] == "#") continue;
    void'($sscanf(line, "%s", word));
    if (word == "config") begin
      string name_bench;
      string fmt;
      void'($sscanf(line, "%s %s", word, name_bench));
      mine = (name_bench == bench);
      if (!mine) continue;
      entry = new();
      void'($sscanf(line, "%s %s %s %s", word, name_bench, entry.name, fmt));
      entry.fmt = (fmt == "bf16") ? FOLD_BF16 : FOLD_F16;
      entry.hubs = '0;
      half_tree_configs.push_back(entry);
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
      logic [15:0] value;
      int offset;
      string prefix;
      void'($sscanf(line, "%s %d %h", word, h, value));
      episode.value[h] = value;
      prefix = $sformatf("value %0d %04h ", h, value);
      offset = prefix.len();
      for (int i = 0; i < 64; i++) begin
        void'($sscanf(line.substr(offset, offset + 3), "%h", episode.operand[h][i]));
        offset += 5;
      end
    end
  end
  $fclose(fd);
  env.check(half_tree_configs.size() > 0, $sformatf("no bfloat16 or binary16 cases for %s", bench));
endtask

function automatic half_tree_config find_half_tree(string name, fold_fmt_e fmt);
  foreach (half_tree_configs[i])
    if (half_tree_configs[i].name == name && half_tree_configs[i].fmt == fmt) return half_tree_configs[i];
  $fatal(1, "FAIL %s: no case %s %s", test_name, name, fmt.name());
  return null;
endfunction

// the group on every hub of the case with the given operator, or odd_op at odd_hub, with the bookkeeping of
// tree_group
task automatic half_tree_group(int g, half_tree_config entry, op_e op, logic [TENANT_W-1:0] tenant,
                               int odd_hub = -1, op_e odd_op = OP_NONE);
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
    cfg.op = (h == odd_hub) ? odd_op : op;
    cfg.tenant = tenant;
    env.configure(h, g, cfg);
  end
endtask

// every member of g arrives with its operand of the episode, then every result is read against expected
task automatic run_half_tree(int g, half_tree_episode episode, logic [15:0] expected, int gap_max, string what);
  for (int h = 0; h < hub_count; h++)
    if (tree_hubs[g][h]) env.model.fadd_expected[h][g] = {16'h0, episode.value[h]};
  for (int h = 0; h < hub_count; h++)
    for (int m = 0; m < member_count; m++)
      if (tree_members[g][h][m])
        env.spawn_arrival(h, m, g, half_operand(episode.operand[h][m]), gap_max, 1'($urandom));
  wait_workers();
  for (int h = 0; h < hub_count; h++)
    for (int m = 0; m < member_count; m++)
      if (tree_members[g][h][m]) tree_expect_result(h, m, {48'h0, expected}, what);
endtask

// As run_half_tree, with one member of the root held back until the root has counted every other source.
// The root is then read back: for a sum its acc parks the operands [31:0] of the ARRIVEs of child ports 0 and
// 1, which another hub sends with every bit above the format at 0.
task automatic run_half_tree_open(int g, half_tree_episode episode, logic [15:0] expected, int gap_max,
                                  string what);
  int held = last_member(g, 0);
  int polls = 0;
  logic [31:0] state;
  for (int h = 0; h < hub_count; h++)
    if (tree_hubs[g][h]) env.model.fadd_expected[h][g] = {16'h0, episode.value[h]};
  for (int h = 0; h < hub_count; h++)
    for (int m = 0; m < member_count; m++)
      if (tree_members[g][h][m] && !(h == 0 && m == held))
        env.spawn_arrival(h, m, g, half_operand(episode.operand[h][m]), gap_max, 1'($urandom));
  while (env.model.grp[0][g].counter > 1) @(posedge clk);
  do begin
    logic [1:0] resp;
    env.lite[0].write(REG_GCMD, {20'h0, 4'(CMD_READ), 8'(g)}, resp);
    env.reg_read(0, REG_GRD_STATE, state);
  end while (state[12:6] != 7'd1 && ++polls < 200);
  env.check(state[12:6] == 7'd1, $sformatf("%s: the root counts %0d sources to come, expected 1", what, state[12:6]));
  env.check_group(0, g);
  env.spawn_arrival(0, held, g, half_operand(episode.operand[0][held]), gap_max, 1'($urandom));
  wait_workers();
  for (int h = 0; h < hub_count; h++)
    for (int m = 0; m < member_count; m++)
      if (tree_members[g][h][m]) tree_expect_result(h, m, {48'h0, expected}, what);
endtask

// every member of a maximum group runs its episodes with random operands
task automatic spawn_max_members(int g, int episodes, int gap_max);
  fold_fmt_e fmt = half_fmt(env.model.grp[0][g].op);
  for (int h = 0; h < hub_count; h++)
    for (int m = 0; m < member_count; m++)
      if (tree_members[g][h][m]) begin
        env.active_workers++;
        fork
          automatic int hub = h;
          automatic int member = m;
          begin
            env.workers.push_back(process::self());
            for (int e = 0; e < episodes; e++) begin
              logic [1:0] resp;
              bit waiting = 1'($urandom);
              repeat ($urandom_range(gap_max, 0)) @(posedge clk);
              env.arrive(hub, member, g, half_operand(half_random(fmt)), waiting, resp,
                         env.model.grp[hub][g].tenant);
              env.check(resp == AXI_OKAY, $sformatf("hub %0d member %0d: arrival to group %0d answered %0d", hub,
                                                    member, g, resp));
              if (resp == AXI_OKAY) env.await_outcome(hub, member, waiting, 50000);
            end
            env.active_workers--;
          end
        join_none
        #0;
      end
endtask

// tests

// BMAX and HMAX groups on random subtrees against the model, then the generated BADD and HADD cases, with
// the given number of episodes of each group. The first episode of a case whose root has members is read back
// at the root before its last member arrives.
task automatic test_half_tree_ops(string bench, int episodes);
  int max_groups[$];
  boot_tree();
  load_half_tree(bench);
  foreach (HALF_FORMATS[f])
    for (int i = 0; i < 2; i++) begin
      int g = pick_group();
      tree_group(g, half_max_op(HALF_FORMATS[f]), 4'($urandom), random_subtree(), 5);
      max_groups.push_back(g);
    end
  foreach (max_groups[i]) spawn_max_members(max_groups[i], episodes, 30);
  wait_workers();
  foreach (max_groups[i])
    for (int h = 0; h < hub_count; h++)
      for (int m = 0; m < member_count; m++)
        if (tree_members[max_groups[i]][h][m])
          tree_expect_result(h, m, env.model.row_value(h, m), env.model.grp[0][max_groups[i]].op.name());

  foreach (half_tree_configs[i]) begin
    half_tree_config entry = half_tree_configs[i];
    int g;
    if (entry.name.substr(0, 5) != "random") continue;
    g = pick_group();
    half_tree_group(g, entry, half_sum_op(entry.fmt), 4'($urandom));
    for (int e = 0; e < episodes && e < entry.episodes.size(); e++) begin
      string what = $sformatf("%s %s episode %0d", entry.name, entry.fmt.name(), e);
      if (e == 0 && entry.member_mask[0] != '0)
        run_half_tree_open(g, entry.episodes[e], entry.episodes[e].value[0], 30, what);
      else run_half_tree(g, entry.episodes[e], entry.episodes[e].value[0], 30, what);
    end
  end
  check_tree();
endtask

// The generated edges of the top tree in each format: overflow, ties and subnormal results of the add where
// the root's local sum meets child 0, where children 1 and 2 meet, in the root's join, and where hub 1's
// local sum meets hub 4. Every other member adds -0, so the add decides what every member reads.
task automatic test_half_tree_edges();
  if (NUM_HUBS != 5) $fatal(1, "FAIL %s: the edge cases are wired for the five-hub bench", test_name);
  boot_tree();
  load_half_tree("hub5");
  foreach (HALF_FORMATS[f]) begin
    half_tree_config entry = find_half_tree("edge", HALF_FORMATS[f]);
    int g = pick_group();
    half_tree_group(g, entry, half_sum_op(entry.fmt), 4'h4);
    foreach (entry.episodes[e]) begin
      string what = $sformatf("edge %s episode %0d", entry.fmt.name(), e);
      if (e % 5 == 0) run_half_tree_open(g, entry.episodes[e], entry.episodes[e].value[0], 4, what);
      else run_half_tree(g, entry.episodes[e], entry.episodes[e].value[0], 4, what);
    end
  end
  check_tree();
endtask

task automatic run_tree_half_test(string name, output bit found);
  found = 1;
  case (name)
    "half_tree_ops": test_half_tree_ops(NUM_HUBS == 5 ? "hub5" : "hub21", 2);
    "half_tree_ops_long": test_half_tree_ops(NUM_HUBS == 5 ? "hub5" : "hub21", 4);
    "half_tree_edges": test_half_tree_edges();
    default: found = 0;
  endcase
endtask
