localparam logic [NUM_HUBS-1:0] ALL_HUBS = '1;
localparam logic [NUM_HUBS-1:0] LEAF_HUBS = ALL_HUBS << FIRST_LEAF;

localparam int SAVED_EPISODES = 200;

int latencies[$];
int delay[NUM_HUBS][NUM_MEMBERS];
int saved_delay[SAVED_EPISODES][NUM_HUBS][NUM_MEMBERS];

// episode counts in variables, so that the loops calling timed_episode are not unrolled
int random_episodes = 12;
int burst_episodes = 4;
int saved_episodes = SAVED_EPISODES;

// one episode: every member of g arrives and waits after its own delay; returns the latency
task automatic timed_episode(int g, output int latency);
  longint last_accept = 0;
  longint last_wake = 0;
  int todo[$];
  for (int h = 0; h < hub_count; h++)
    for (int m = 0; m < member_count; m++) if (tree_members[g][h][m]) todo.push_back(h * NUM_MEMBERS + m);
  foreach (todo[i]) begin
    int h = todo[i] / NUM_MEMBERS;
    int m = todo[i] % NUM_MEMBERS;
    env.spawn_member(h, m, g, 1, delay[h][m], delay[h][m], 1);
  end
  wait_workers();
  for (int h = FIRST_LEAF; h < hub_count; h++)
    for (int m = 0; m < member_count; m++)
      if (tree_members[g][h][m] && env.accept_cycle[h][m] > last_accept) last_accept = env.accept_cycle[h][m];
  for (int h = 0; h < hub_count; h++)
    for (int m = 0; m < member_count; m++)
      if (tree_members[g][h][m] && env.rise_cycle[h][m] > last_wake) last_wake = env.rise_cycle[h][m];
  latency = int'(last_wake - last_accept);
endtask

function automatic void random_delays(int g, int spread);
  for (int h = 0; h < hub_count; h++)
    for (int m = 0; m < member_count; m++) delay[h][m] = tree_members[g][h][m] ? $urandom_range(spread, 0) : 0;
endfunction

function automatic void report(string what, ref int values[$]);
  int worst = 0;
  real mean = 0.0;
  foreach (values[i]) begin
    if (values[i] > worst) worst = values[i];
    mean += real'(values[i]);
  end
  if (values.size() > 0) mean /= real'(values.size());
  $display("latency %s: %0d episodes, mean %0.1f, worst %0d cycles (bound %0d)", what, values.size(), mean, worst,
           LATENCY_MAX);
endfunction

function automatic real mean_of(ref int values[$]);
  real sum = 0.0;
  foreach (values[i]) sum += real'(values[i]);
  return (values.size() > 0) ? sum / real'(values.size()) : 0.0;
endfunction

task automatic check_latency(string what, int latency);
  latencies.push_back(latency);
  env.check(latency <= LATENCY_MAX, $sformatf("%s: %0d cycles from the last leaf arrival to the last wake", what,
                                              latency));
endtask

// leaf members only, at most four a leaf, and one leaf with sixteen for the burst
task automatic latency_groups(output int g_none, output int g_add, output int burst_leaf);
  burst_leaf = FIRST_LEAF + $urandom_range(15, 0);
  g_none = pick_group();
  tree_group(g_none, OP_NONE, 4'h1, ALL_HUBS, 4, 0, LEAF_HUBS);
  g_add = pick_group();
  tree_group(g_add, OP_ADD, 4'h1, ALL_HUBS, 4, 0, LEAF_HUBS);
  begin
    logic [NUM_MEMBERS-1:0] extra = take_members(burst_leaf, 16 - $countones(tree_members[g_add][burst_leaf]));
    bit ok;
    gcfg_t cfg = '0;
    tree_members[g_add][burst_leaf] |= extra;
    cfg.member_mask = tree_members[g_add][burst_leaf];
    cfg.op = OP_ADD;
    cfg.tenant = 4'h1;
    env.group_command(burst_leaf, g_add, CMD_DISABLE, cfg, ok);
    env.group_command(burst_leaf, g_add, CMD_WRITE, cfg, ok);
    env.group_command(burst_leaf, g_add, CMD_ENABLE, cfg, ok);
  end
endtask

task automatic test_latency();
  int g_none, g_add, g_single, burst_leaf, latency;
  boot_tree();
  for (int h = 0; h < hub_count; h++) env.axi[h].quiet_timing();
  latency_groups(g_none, g_add, burst_leaf);
  g_single = pick_group();
  tree_group(g_single, OP_ADD, 4'h2, ALL_HUBS, 1, 0, LEAF_HUBS);

  // random arrivals
  foreach (tree_groups[i]) begin
    int g = tree_groups[i];
    for (int e = 0; e < random_episodes; e++) begin
      random_delays(g, 60);
      timed_episode(g, latency);
      check_latency($sformatf("group %0d episode %0d", g, e), latency);
    end
  end
  report("random arrivals", latencies);

  // a burst of sixteen members of one leaf arriving last
  latencies.delete();
  for (int e = 0; e < burst_episodes; e++) begin
    random_delays(g_add, 30);
    for (int m = 0; m < member_count; m++) if (tree_members[g_add][burst_leaf][m]) delay[burst_leaf][m] = 200;
    timed_episode(g_add, latency);
    check_latency("burst", latency);
  end
  report("leaf burst", latencies);

  // every leaf completes in the same cycle
  latencies.delete();
  for (int e = 0; e < burst_episodes; e++) begin
    for (int h = 0; h < hub_count; h++) for (int m = 0; m < member_count; m++) delay[h][m] = 20;
    timed_episode(g_single, latency);
    check_latency("simultaneous leaves", latency);
  end
  report("simultaneous leaves", latencies);
  check_tree();
endtask

// mean latency with one flit in 1000 corrupted against the same arrivals without corruption
task automatic test_latency_corrupt();
  int clean[$];
  int noisy[$];
  int g, latency;
  real clean_mean, noisy_mean;
  boot_tree();
  for (int h = 0; h < hub_count; h++) env.axi[h].quiet_timing();
  g = pick_group();
  tree_group(g, OP_ADD, 4'h3, ALL_HUBS, 4, 0, LEAF_HUBS);
  for (int e = 0; e < saved_episodes; e++) begin
    random_delays(g, 60);
    saved_delay[e] = delay;
  end

  for (int e = 0; e < saved_episodes; e++) begin
    delay = saved_delay[e];
    timed_episode(g, latency);
    clean.push_back(latency);
  end
  set_corruption(1000);
  for (int e = 0; e < saved_episodes; e++) begin
    delay = saved_delay[e];
    timed_episode(g, latency);
    noisy.push_back(latency);
  end
  set_corruption(0);
  report("without corruption", clean);
  report("corruption 1 in 1000", noisy);
  report_links();
  clean_mean = mean_of(clean);
  noisy_mean = mean_of(noisy);
  $display("mean latency rise %0.1f %% (limit 15 %%)", 100.0 * (noisy_mean - clean_mean) / clean_mean);
  env.check(noisy_mean <= 1.15 * clean_mean, $sformatf("mean latency %0.1f with corruption against %0.1f without",
                                                        noisy_mean, clean_mean));
  env.wait_cycles(500);
  check_tree();
endtask

task automatic run_test(string name);
  case (name)
    "latency": test_latency();
    "latency_corrupt": test_latency_corrupt();
    "tree_fp32": test_tree_fp32("hub21");
    "link_fault_during_release": test_link_fault_during_release();
    "timeout_positions": test_timeout_positions();
    default: $fatal(1, "FAIL %s: no such test in tb_hub21", name);
  endcase
endtask
