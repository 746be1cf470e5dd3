localparam logic [NUM_HUBS-1:0] ALL_HUBS = '1;
localparam logic [NUM_HUBS-1:0] LEAF_HUBS = ALL_HUBS << FIRST_LEAF;

localparam int SAVED_EPISODES = 3000;

int latencies[$];
int delay[NUM_HUBS][NUM_MEMBERS];
int saved_delay[SAVED_EPISODES][NUM_HUBS][NUM_MEMBERS];

// episode counts in variables, so that the loops calling timed_episode are not unrolled
int random_episodes = 12;
int fadd_random_episodes = 40;
int burst_episodes = 4;
// the short run leaves the FADD cases to latency_fadd_short
bit with_fadd = 1;
int corrupt_target = 200;
int corrupt_episodes_max = SAVED_EPISODES;

// worst figures, printed at the end of a latency test
string worst_names[$];
int    worst_values[$];

// one episode: every member of g arrives and waits after its own delay; returns the latency
task automatic timed_episode(int g, output int latency, input bit fixed_operands = 0);
  longint last_accept = 0;
  longint last_wake = 0;
  int todo[$];
  for (int h = 0; h < hub_count; h++)
    for (int m = 0; m < member_count; m++) if (tree_members[g][h][m]) todo.push_back(h * NUM_MEMBERS + m);
  foreach (todo[i]) begin
    int h = todo[i] / NUM_MEMBERS;
    int m = todo[i] % NUM_MEMBERS;
    if (fixed_operands) spawn_timed_arrival(h, m, g, worst_operand(g, h, m), delay[h][m]);
    else env.spawn_member(h, m, g, 1, delay[h][m], delay[h][m], 1);
  end
  wait_workers();
  foreach (todo[i])
    env.check(env.model.mem[todo[i] / NUM_MEMBERS][todo[i] % NUM_MEMBERS].outcome == OUT_RELEASED, $sformatf(
              "hub %0d member %0d: episode of group %0d not released", todo[i] / NUM_MEMBERS, todo[i] % NUM_MEMBERS, g));
  for (int h = FIRST_LEAF; h < hub_count; h++)
    for (int m = 0; m < member_count; m++)
      if (tree_members[g][h][m] && env.accept_cycle[h][m] > last_accept) last_accept = env.accept_cycle[h][m];
  for (int h = 0; h < hub_count; h++)
    for (int m = 0; m < member_count; m++)
      if (tree_members[g][h][m] && env.rise_cycle[h][m] > last_wake) last_wake = env.rise_cycle[h][m];
  latency = int'(last_wake - last_accept);
endtask

// one arrival and wait with a given operand after a fixed delay
task automatic spawn_timed_arrival(int h, int m, int g, logic [DATA_W-1:0] operand, int wait_cycles);
  env.active_workers++;
  fork
    begin
      logic [1:0] resp;
      env.workers.push_back(process::self());
      repeat (wait_cycles) @(posedge clk);
      env.arrive(h, m, g, operand, 1'b1, resp, env.model.grp[h][g].tenant);
      env.check(resp == AXI_OKAY, $sformatf("hub %0d member %0d: timed arrival refused", h, m));
      if (resp == AXI_OKAY) env.await_outcome(h, m, 1'b1, 50000);
      env.active_workers--;
    end
  join_none
  #0;
endtask

function automatic void random_delays(int g, int spread);
  for (int h = 0; h < hub_count; h++)
    for (int m = 0; m < member_count; m++) delay[h][m] = tree_members[g][h][m] ? $urandom_range(spread, 0) : 0;
endfunction

function automatic void same_delays(int g, int wait_cycles);
  for (int h = 0; h < hub_count; h++)
    for (int m = 0; m < member_count; m++) delay[h][m] = tree_members[g][h][m] ? wait_cycles : 0;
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
  worst_names.push_back(what);
  worst_values.push_back(worst);
endfunction

function automatic void report_worst();
  $display("worst latency, bound %0d cycles:", LATENCY_MAX);
  foreach (worst_names[i])
    $display("  %-46s %4d %s", worst_names[i], worst_values[i], (worst_values[i] > LATENCY_MAX) ? "MISS" : "");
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

// a group over the whole tree with one member at every leaf and none elsewhere
task automatic single_group(int g, op_e op, logic [TENANT_W-1:0] tenant);
  tree_group(g, op, tenant, ALL_HUBS, 1, 0, LEAF_HUBS);
endtask

// program a group over the whole tree with the given members
task automatic mask_group(int g, op_e op, logic [TENANT_W-1:0] tenant, logic [NUM_MEMBERS-1:0] masks[NUM_HUBS]);
  tree_groups.push_back(g);
  tree_hubs[g] = ALL_HUBS;
  for (int h = 0; h < hub_count; h++) begin
    gcfg_t cfg = '0;
    tree_members[g][h] = masks[h];
    cfg.member_mask = masks[h];
    cfg.child_mask = child_mask_of(h, ALL_HUBS);
    cfg.root = (h == 0);
    cfg.op = op;
    cfg.tenant = tenant;
    env.configure(h, g, cfg);
  end
endtask

// leaf members only, at most four a leaf, and one leaf with sixteen for the burst
task automatic latency_groups(output int g_none, output int g_add, output int burst_leaf);
  logic [NUM_MEMBERS-1:0] masks[NUM_HUBS];
  burst_leaf = FIRST_LEAF + $urandom_range(15, 0);
  g_none = pick_group();
  tree_group(g_none, OP_NONE, 4'h1, ALL_HUBS, 4, 0, LEAF_HUBS);
  g_add = pick_group();
  for (int h = 0; h < hub_count; h++)
    masks[h] = (h < FIRST_LEAF) ? '0 : take_members(h, (h == burst_leaf) ? 16 : $urandom_range(4, 1));
  mask_group(g_add, OP_ADD, 4'h1, masks);
endtask

task automatic random_episodes_of(string what, int g);
  int latency;
  latencies.delete();
  for (int e = 0; e < random_episodes; e++) begin
    random_delays(g, 60);
    timed_episode(g, latency);
    check_latency($sformatf("%s episode %0d", what, e), latency);
  end
  report(what, latencies);
endtask

task automatic simultaneous_episodes_of(string what, int g);
  int latency;
  latencies.delete();
  for (int e = 0; e < burst_episodes; e++) begin
    same_delays(g, 20);
    timed_episode(g, latency);
    check_latency(what, latency);
  end
  report(what, latencies);
endtask

task automatic test_latency();
  int g_none, g_add, g_none_single, g_add_single, burst_leaf, latency;
  if (with_fadd) load_fadd_cases();
  boot_tree();
  for (int h = 0; h < hub_count; h++) env.axi[h].quiet_timing();
  latency_groups(g_none, g_add, burst_leaf);
  g_none_single = pick_group();
  single_group(g_none_single, OP_NONE, 4'h2);
  g_add_single = pick_group();
  single_group(g_add_single, OP_ADD, 4'h2);

  random_episodes_of("NONE random arrivals", g_none);
  random_episodes_of("ADD random arrivals", g_add);

  // a burst of sixteen members of one leaf arriving last
  latencies.delete();
  for (int e = 0; e < burst_episodes; e++) begin
    random_delays(g_add, 30);
    for (int m = 0; m < member_count; m++) if (tree_members[g_add][burst_leaf][m]) delay[burst_leaf][m] = 200;
    timed_episode(g_add, latency);
    check_latency("ADD leaf burst", latency);
  end
  report("ADD leaf burst of 16", latencies);

  simultaneous_episodes_of("NONE every leaf together", g_none_single);
  simultaneous_episodes_of("ADD every leaf together", g_add_single);
  if (with_fadd) fadd_latency_cases();
  report_worst();
  check_tree();
endtask

// FP32 sum episodes of the 21-hub tree, from the generated file
typedef enum int {
  FADD_RANDOM,
  FADD_SINGLE,
  FADD_BURST,
  FADD_FULL,
  FADD_KINDS
} fadd_kind_e;

localparam int FADD_EPISODES_MAX = 40;

logic [NUM_MEMBERS-1:0] fadd_mask[FADD_KINDS][NUM_HUBS];
logic [FP_W-1:0]        fadd_value[FADD_KINDS][FADD_EPISODES_MAX][NUM_HUBS];
logic [FP_W-1:0]        fadd_operands[FADD_KINDS][FADD_EPISODES_MAX][NUM_HUBS][NUM_MEMBERS];
int                     fadd_count[FADD_KINDS];
logic [FP_W-1:0]        fadd_operand[NUM_HUBS][NUM_MEMBERS];

task automatic read_fadd_tree(string path);
  int fd = $fopen(path, "r");
  string line;
  int kind = -1;
  int episode = 0;
  int hub_line = 0;
  if (fd == 0) $fatal(1, "FAIL %s: cannot open %s", test_name, path);
  while ($fgets(line, fd)) begin
    string word;
    int count;
    int h;
    if (line.len() < 2 || line[0] == "#") continue;
    if ($sscanf(line, "group %s %d", word, count) == 2) begin
      kind++;
      fadd_count[kind] = count;
      episode = -1;
      hub_line = 0;
      continue;
    end
    if (episode < 0) begin
      logic [63:0] mask;
      void'($sscanf(line, "%d %h", h, mask));
      fadd_mask[kind][h] = mask;
      if (++hub_line == NUM_HUBS) begin
        episode = 0;
        hub_line = 0;
      end
      continue;
    end
    begin
      int offset;
      int members;
      logic [FP_W-1:0] value;
      string rest;
      void'($sscanf(line, "%d %h %d", h, value, members));
      fadd_value[kind][episode][h] = value;
      for (int m = 0; m < NUM_MEMBERS; m++) fadd_operands[kind][episode][h][m] = '0;
      rest = line;
      for (int k = 0; k < 3; k++) rest = after_word(rest);
      for (int k = 0; k < members; k++) begin
        int m;
        logic [FP_W-1:0] operand;
        void'($sscanf(rest, "%d %h", m, operand));
        fadd_operands[kind][episode][h][m] = operand;
        rest = after_word(after_word(rest));
      end
      if (++hub_line == NUM_HUBS) begin
        episode++;
        hub_line = 0;
      end
    end
  end
  $fclose(fd);
  if (kind != FADD_KINDS - 1) $fatal(1, "FAIL %s: %s holds %0d groups", test_name, path, kind + 1);
endtask

function automatic string after_word(string text);
  int i = 0;
  while (i < text.len() && text[i] == " ") i++;
  while (i < text.len() && text[i] != " ") i++;
  return text.substr(i, text.len() - 1);
endfunction

task automatic fadd_group(int g, fadd_kind_e kind, logic [TENANT_W-1:0] tenant, op_e op = OP_FADD);
  mask_group(g, op, tenant, fadd_mask[kind]);
endtask

function automatic void fadd_episode(int g, fadd_kind_e kind, int episode);
  for (int h = 0; h < hub_count; h++) begin
    env.model.fadd_expected[h][g] = fadd_value[kind][episode][h];
    for (int m = 0; m < member_count; m++) fadd_operand[h][m] = fadd_operands[kind][episode][h][m];
  end
endfunction

// the groups of a fold operator and their cases, every leaf together and the adder's worst burst included
task automatic fadd_latency_cases(op_e op = OP_FADD);
  int g_random, g_single, g_burst, latency;
  int burst_leaf = -1;
  string name = op_label(op);
  g_random = pick_group();
  fadd_group(g_random, FADD_RANDOM, 4'h3, op);
  g_single = pick_group();
  fadd_group(g_single, FADD_SINGLE, 4'h3, op);
  g_burst = pick_group();
  fadd_group(g_burst, FADD_BURST, 4'h3, op);
  for (int h = FIRST_LEAF; h < hub_count; h++) if (fadd_mask[FADD_BURST][h] == '1) burst_leaf = h;
  env.check(burst_leaf >= 0, "no leaf with every member in the FADD burst group");
  env.check(fadd_count[FADD_RANDOM] >= fadd_random_episodes && fadd_count[FADD_SINGLE] >= burst_episodes &&
            fadd_count[FADD_BURST] >= burst_episodes, "fewer FADD episodes in the case file than the test runs");

  latencies.delete();
  for (int e = 0; e < fadd_random_episodes && e < fadd_count[FADD_RANDOM]; e++) begin
    fadd_episode(g_random, FADD_RANDOM, e);
    random_delays(g_random, 60);
    timed_episode(g_random, latency, 1'b1);
    check_latency($sformatf("%s random arrivals episode %0d", name, e), latency);
  end
  report({name, " random arrivals"}, latencies);

  latencies.delete();
  for (int e = 0; e < burst_episodes && e < fadd_count[FADD_SINGLE]; e++) begin
    fadd_episode(g_single, FADD_SINGLE, e);
    same_delays(g_single, 20);
    timed_episode(g_single, latency, 1'b1);
    check_latency({name, " every leaf together"}, latency);
  end
  report({name, " every leaf together"}, latencies);

  // the adder's worst burst: the last eight arrivals at the full leaf each close a block of eight
  latencies.delete();
  for (int e = 0; e < burst_episodes && e < fadd_count[FADD_BURST] && burst_leaf >= 0; e++) begin
    int late[NUM_MEMBERS / 8];
    fadd_episode(g_burst, FADD_BURST, e);
    random_delays(g_burst, 60);
    for (int block = 0; block < NUM_MEMBERS / 8; block++) begin
      late[block] = 8 * block + $urandom_range(7, 0);
      delay[burst_leaf][late[block]] = 300;
    end
    timed_episode(g_burst, latency, 1'b1);
    check_latency({name, " burst at a full leaf"}, latency);
    check_burst_order(burst_leaf, late);
  end
  report({name, " burst of 8 at a 64-member leaf"}, latencies);
endtask

// each late member was accepted after every other member of the leaf
task automatic check_burst_order(int h, int late[NUM_MEMBERS / 8]);
  longint last_early = 0;
  bit is_late[NUM_MEMBERS];
  for (int m = 0; m < member_count; m++) is_late[m] = 0;
  foreach (late[block]) is_late[late[block]] = 1;
  for (int m = 0; m < member_count; m++)
    if (!is_late[m] && env.accept_cycle[h][m] > last_early) last_early = env.accept_cycle[h][m];
  foreach (late[block])
    env.check(env.accept_cycle[h][late[block]] > last_early, $sformatf(
              "FADD burst: member %0d of hub %0d accepted at %0d, not after the rest of the leaf (%0d)", late[block], h,
              env.accept_cycle[h][late[block]], last_early));
endtask

// the episodes of a fold operator, each from its own file in the layout of the FADD one
task automatic load_fadd_cases(op_e op = OP_FADD);
  string path;
  if (!FP32_EN) $fatal(1, "FAIL %s: the build has no FP32 operators", test_name);
  case (op)
    OP_BADD: path = "dv/tests/cases/badd_tree_episodes.txt";
    OP_HADD: path = "dv/tests/cases/hadd_tree_episodes.txt";
    default: if (!$value$plusargs("FADD_TREE=%s", path)) path = "dv/tests/cases/fadd_tree_episodes.txt";
  endcase
  read_fadd_tree(path);
endtask

task automatic test_latency_fadd();
  load_fadd_cases();
  boot_tree();
  for (int h = 0; h < hub_count; h++) env.axi[h].quiet_timing();
  fadd_latency_cases();
  report_worst();
  check_tree();
endtask

// the FADD cases of latency_fadd for BADD and then HADD
task automatic test_latency_half();
  op_e ops[2] = '{OP_BADD, OP_HADD};
  boot_tree();
  for (int h = 0; h < hub_count; h++) env.axi[h].quiet_timing();
  foreach (ops[i]) begin
    load_fadd_cases(ops[i]);
    fadd_latency_cases(ops[i]);
  end
  report_worst();
  check_tree();
endtask

// mean latency with one flit in 1000 corrupted against the same arrivals without corruption
task automatic test_latency_corrupt();
  int rate = 1000;
  int clean[$];
  int noisy[$];
  int g, latency, episodes;
  int unsigned flits_before[2][NUM_LINKS];
  int unsigned hits_before[2][NUM_LINKS];
  real clean_mean, noisy_mean;
  longint flits_total[2];
  longint hits_total[2];
  string direction[2] = '{"down", "up"};
  boot_tree();
  for (int h = 0; h < hub_count; h++) env.axi[h].quiet_timing();
  g = pick_group();
  tree_group(g, OP_ADD, 4'h3, ALL_HUBS, 4, 0, LEAF_HUBS);

  // corrupted episodes until enough flits are hit, each one's arrivals kept for the clean run
  for (int l = 0; l < NUM_LINKS; l++) begin
    flits_before[0][l] = u_tree.flits_ab[l];
    flits_before[1][l] = u_tree.flits_ba[l];
    hits_before[0][l] = u_tree.hits_ab[l];
    hits_before[1][l] = u_tree.hits_ba[l];
  end
  set_corruption(rate);
  episodes = 0;
  do begin
    int hits = 0;
    random_delays(g, 60);
    saved_delay[episodes] = delay;
    timed_episode(g, latency);
    noisy.push_back(latency);
    episodes++;
    for (int l = 0; l < NUM_LINKS; l++) hits += (u_tree.hits_ab[l] - hits_before[0][l]) + (u_tree.hits_ba[l] - hits_before[1][l]);
    if (hits >= corrupt_target) break;
  end while (episodes < corrupt_episodes_max);
  set_corruption(0);

  flits_total = '{0, 0};
  hits_total = '{0, 0};
  for (int l = 0; l < NUM_LINKS; l++) begin
    int unsigned flits[2];
    int unsigned hits[2];
    flits[0] = u_tree.flits_ab[l] - flits_before[0][l];
    flits[1] = u_tree.flits_ba[l] - flits_before[1][l];
    hits[0] = u_tree.hits_ab[l] - hits_before[0][l];
    hits[1] = u_tree.hits_ba[l] - hits_before[1][l];
    $display("link %0d (hub %0d port %0d to hub %0d): down %0d flits, %0d corrupted; up %0d flits, %0d corrupted", l,
             LINK_PARENT[l], LINK_PARENT_PORT[l], LINK_CHILD[l], flits[0], hits[0], flits[1], hits[1]);
    for (int d = 0; d < 2; d++) begin
      flits_total[d] += flits[d];
      hits_total[d] += hits[d];
    end
  end
  // the model corrupts each flit at random, so the count is held to four standard deviations
  for (int d = 0; d < 2; d++) begin
    real expected = real'(flits_total[d]) / rate;
    real spread = 4.0 * $sqrt(expected);
    $display("%s: %0d flits sent, %0d corrupted, 1 in %0.0f (expected %0.1f, within %0.1f)", direction[d],
             flits_total[d], hits_total[d], real'(flits_total[d]) / real'((hits_total[d] > 0) ? hits_total[d] : 1),
             expected, spread);
    env.check(flits_total[d] > 0, $sformatf("%s: no flit recognized", direction[d]));
    env.check(real'(hits_total[d]) >= expected - spread && real'(hits_total[d]) <= expected + spread,
              $sformatf("%s: %0d flits corrupted of %0d sent", direction[d], hits_total[d], flits_total[d]));
  end
  env.check(hits_total[0] + hits_total[1] >= corrupt_target,
            $sformatf("%0d flits corrupted in %0d episodes, fewer than %0d", hits_total[0] + hits_total[1], episodes,
                      corrupt_target));

  // the same arrivals again on clean links
  for (int e = 0; e < episodes; e++) begin
    delay = saved_delay[e];
    timed_episode(g, latency);
    clean.push_back(latency);
  end

  report("without corruption", clean);
  report("corruption 1 in 1000", noisy);
  report_links();
  clean_mean = mean_of(clean);
  noisy_mean = mean_of(noisy);
  $display("mean latency rise %0.1f %% (limit 15 %%)", 100.0 * (noisy_mean - clean_mean) / clean_mean);
  env.check(noisy_mean <= 1.15 * clean_mean, $sformatf("mean latency %0.1f with corruption against %0.1f without",
                                                        noisy_mean, clean_mean));

  // exactly once: every hub released every episode, and no link went down
  env.wait_cycles(500);
  for (int h = 0; h < hub_count; h++) begin
    env.check(env.model.grp[h][g].releases == 2 * episodes && env.model.grp[h][g].aborts == 0, $sformatf(
              "hub %0d: %0d releases and %0d aborts in %0d episodes", h, env.model.grp[h][g].releases,
              env.model.grp[h][g].aborts, 2 * episodes));
    env.reg_expect(h, REG_FAULT, 32'h0);
  end
  check_tree();
endtask

task automatic run_test(string name);
  case (name)
    "latency": begin
      burst_episodes = 8;
      test_latency();
    end
    "latency_short": begin
      random_episodes = 4;
      burst_episodes = 2;
      with_fadd = 0;
      test_latency();
    end
    "latency_fadd": begin
      burst_episodes = 8;
      test_latency_fadd();
    end
    "latency_fadd_short": begin
      fadd_random_episodes = 6;
      burst_episodes = 2;
      test_latency_fadd();
    end
    "latency_half": begin
      burst_episodes = 8;
      test_latency_half();
    end
    "latency_half_short": begin
      fadd_random_episodes = 3;
      burst_episodes = 2;
      test_latency_half();
    end
    "latency_corrupt": test_latency_corrupt();
    "tree_fp32": test_tree_fp32("hub21");
    "link_fault_during_release": test_link_fault_during_release();
    "timeout_positions": test_timeout_positions();
    "latency_corrupt_short": begin
      corrupt_target = 8;
      test_latency_corrupt();
    end
    "link_drop": test_link_drop();
    default: begin
      bit found;
      run_tree_half_test(name, found);
      if (!found) run_worst_test(name, found);
      if (!found) $fatal(1, "FAIL %s: no such test in tb_hub21", name);
    end
  endcase
endtask
