// episode counts in variables, so that the episode loops are not unrolled
int worst_episodes = 8;
bit null_load = 0;

// figures of the last measured episode
int     worst_leaf;
int     worst_ties;
longint worst_spread;
int     worst_gap;
int     worst_nulls;
string  worst_path;

// last accepted arrival of each leaf, for the lockstep spread
longint leaf_last[NUM_HUBS];

// cycles from the start of an episode to the last arrival of its burst
longint episode_start;
int     burst_span = 100;

// cycles to wait for the burst hubs to accept all but their last write
localparam int HOLD_WAIT_MAX = 2000;

// cycle in which the last beat of the latest sequenced flit of each link direction was sent
longint seq_down_end[NUM_LINKS];
longint seq_up_end[NUM_LINKS];

task automatic watch_sequenced();
  int down_seen[NUM_LINKS];
  int up_seen[NUM_LINKS];
  for (int l = 0; l < NUM_LINKS; l++) begin
    down_seen[l] = u_tree.last_seq_ab[l];
    up_seen[l] = u_tree.last_seq_ba[l];
    seq_down_end[l] = -1;
    seq_up_end[l] = -1;
  end
  fork
    forever begin
      @(negedge clk);
      for (int l = 0; l < NUM_LINKS; l++) begin
        if (u_tree.last_seq_ab[l] != down_seen[l]) seq_down_end[l] = env.cycle;
        if (u_tree.last_seq_ba[l] != up_seen[l]) seq_up_end[l] = env.cycle;
        down_seen[l] = u_tree.last_seq_ab[l];
        up_seen[l] = u_tree.last_seq_ba[l];
      end
    end
  join_none
  #0;
endtask

// the path of the last leaf as the cycles, after its last arrival, in which the ARRIVE left the leaf and its
// mid hub and the RELEASE left the root and the mid hub
function automatic string path_times(int leaf, longint last_accept);
  int leaf_link = leaf - 1;
  int mid_link = LINK_PARENT[leaf_link] - 1;
  if (leaf < FIRST_LEAF) return "path not known";
  // the PHY models are not reset and can start with the number of the first flit, which then goes unseen
  if (seq_up_end[leaf_link] < episode_start || seq_up_end[mid_link] < episode_start ||
      seq_down_end[mid_link] < episode_start || seq_down_end[leaf_link] < episode_start)
    return "path flits not seen";
  return $sformatf("ARRIVE from leaf +%0d and mid hub +%0d, RELEASE from root +%0d and mid hub +%0d",
                   seq_up_end[leaf_link] - last_accept, seq_up_end[mid_link] - last_accept,
                   seq_down_end[mid_link] - last_accept, seq_down_end[leaf_link] - last_accept);
endfunction

// member threads for writes already submitted: each waits for its B response, then for its wake
task automatic spawn_outcome(int h, int m, ddb_axi_req req);
  env.active_workers++;
  fork
    begin
      env.workers.push_back(process::self());
      while (!req.done) @(posedge clk);
      env.check(req.bresp == AXI_OKAY, $sformatf("hub %0d member %0d: arrival answered %0d", h, m, req.bresp));
      if (req.bresp == AXI_OKAY) env.await_outcome(h, m, 1'b1, 50000);
      env.active_workers--;
    end
  join_none
  #0;
endtask

function automatic logic [DATA_W-1:0] worst_operand(int g, int h, int m);
  if (env.model.grp[h][g].op == OP_FADD) return {32'h0, fadd_operand[h][m]};
  return env.random_operand(env.model.grp[h][g].op);
endfunction

// the fold's worst burst: the last eight arrivals are slots 7, 15, ..., 63, one closing each block of eight
function automatic void burst_order(logic [NUM_MEMBERS-1:0] members, ref int order[$], ref int closing[$]);
  bit closes[NUM_MEMBERS];
  for (int m = 0; m < member_count; m++) closes[m] = 0;
  foreach (closing[i]) closes[closing[i]] = 1;
  order.delete();
  for (int m = 0; m < member_count; m++) if (members[m] && !closes[m]) order.push_back(m);
  order.shuffle();
  foreach (closing[i]) if (members[closing[i]]) order.push_back(closing[i]);
endfunction

function automatic string op_label(op_e op);
  string name = op.name();
  return name.substr(3, name.len() - 1);
endfunction

function automatic int unsigned link_nulls();
  int unsigned total = 0;
  for (int l = 0; l < NUM_LINKS; l++) total += u_tree.nulls_ab[l] + u_tree.nulls_ba[l];
  return total;
endfunction

// every member of g at the hubs of burst_hubs arrives with its writes issued back to back in burst order,
// and every other member of g after its own delay; all writes are issued at one cycle at every hub
// With hold_last the last write of every burst hub is issued only once every burst hub has accepted the rest
// of its burst, and then at every such hub in one cycle. The hub can hold W while arrivals wait for the
// engine, so the same stimulus alone does not make the last acceptances coincide.
task automatic worst_episode(int g, logic [NUM_HUBS-1:0] burst_hubs, output int latency, input bit hold_last = 0);
  int closing[$];
  ddb_axi_req reqs[$];
  int owners[$];
  ddb_axi_req issued[$];
  ddb_axi_req held[$];
  int held_hubs[$];
  longint last_accept = 0;
  longint last_wake = 0;
  int unsigned nulls_before;
  longint first_last = -1;
  longint last_burst = -1;

  for (int k = 0; k < NUM_MEMBERS / 8; k++) closing.push_back(8 * k + 7);
  closing.shuffle();
  nulls_before = link_nulls();
  episode_start = env.cycle;

  for (int h = 0; h < hub_count; h++) begin
    int order[$];
    if (tree_members[g][h] == '0) continue;
    if (!burst_hubs[h]) begin
      for (int m = 0; m < member_count; m++)
        if (tree_members[g][h][m]) spawn_timed_arrival(h, m, g, worst_operand(g, h, m), delay[h][m]);
      continue;
    end
    burst_order(tree_members[g][h], order, closing);
    foreach (order[i]) begin
      ddb_axi_req req = env.make_write(order[i], ADDR_WAIT + 16'(8 * g), worst_operand(g, h, order[i]),
                                       env.model.grp[h][g].tenant);
      if (hold_last && i == order.size() - 1) begin
        held.push_back(req);
        held_hubs.push_back(h);
      end else begin
        env.axi[h].submit(req);
        issued.push_back(req);
      end
      reqs.push_back(req);
      owners.push_back(h * NUM_MEMBERS + order[i]);
    end
  end

  // last write of every burst hub in one cycle
  if (held.size() > 0) begin
    int waited = 0;
    bit all_accepted = 0;
    while (!all_accepted && waited < HOLD_WAIT_MAX) begin
      @(posedge clk);
      waited++;
      all_accepted = 1;
      foreach (issued[i]) if (issued[i].accept_cycle == 0) all_accepted = 0;
    end
    env.check(all_accepted, $sformatf("burst hubs still hold writes %0d cycles after the start of the episode",
                                      waited));
    foreach (held[i]) env.axi[held_hubs[i]].submit(held[i]);
  end
  foreach (reqs[i]) spawn_outcome(owners[i] / NUM_MEMBERS, owners[i] % NUM_MEMBERS, reqs[i]);
  wait_workers();

  // released with the model's result, read by every member in await_outcome
  for (int h = 0; h < hub_count; h++)
    for (int m = 0; m < member_count; m++)
      if (tree_members[g][h][m])
        env.check(env.model.mem[h][m].outcome == OUT_RELEASED, $sformatf(
                  "hub %0d member %0d: episode of group %0d not released", h, m, g));

  // last arrival and wake, the leaf spread and the gaps of the closing arrivals
  worst_leaf = -1;
  worst_gap = 0;
  for (int h = FIRST_LEAF; h < hub_count; h++) begin
    leaf_last[h] = -1;
    for (int m = 0; m < member_count; m++)
      if (tree_members[g][h][m] && env.accept_cycle[h][m] > leaf_last[h]) leaf_last[h] = env.accept_cycle[h][m];
    if (leaf_last[h] > last_accept) begin
      last_accept = leaf_last[h];
      worst_leaf = h;
    end
    if (burst_hubs[h] && tree_members[g][h] == '1)
      for (int k = 1; k < closing.size(); k++) begin
        longint gap = env.accept_cycle[h][closing[k]] - env.accept_cycle[h][closing[k-1]];
        if (gap > worst_gap) worst_gap = int'(gap);
      end
  end
  for (int h = FIRST_LEAF; h < hub_count; h++)
    if (burst_hubs[h] && leaf_last[h] >= 0) begin
      if (first_last < 0 || leaf_last[h] < first_last) first_last = leaf_last[h];
      if (leaf_last[h] > last_burst) last_burst = leaf_last[h];
    end
  worst_spread = last_burst - first_last;
  if (last_burst >= 0) burst_span = int'(last_burst - episode_start);
  for (int h = 0; h < hub_count; h++)
    for (int m = 0; m < member_count; m++)
      if (tree_members[g][h][m] && env.rise_cycle[h][m] > last_wake) last_wake = env.rise_cycle[h][m];
  latency = int'(last_wake - last_accept);
  worst_ties = 0;
  for (int h = FIRST_LEAF; h < hub_count; h++) worst_ties += (leaf_last[h] == last_accept);
  worst_nulls = int'(link_nulls() - nulls_before);
  worst_path = path_times(worst_leaf, last_accept);

  // each closing arrival of a burst hub was accepted after the rest of its hub
  for (int h = 0; h < hub_count; h++) begin
    longint last_early = 0;
    if (!burst_hubs[h] || tree_members[g][h] != '1) continue;
    for (int m = 0; m < member_count; m++)
      if (tree_members[g][h][m] && m % 8 != 7 && env.accept_cycle[h][m] > last_early)
        last_early = env.accept_cycle[h][m];
    foreach (closing[k])
      env.check(env.accept_cycle[h][closing[k]] > last_early, $sformatf(
                "hub %0d: closing arrival of member %0d accepted at %0d, before the rest of the burst (%0d)", h,
                closing[k], env.accept_cycle[h][closing[k]], last_early));
  end
endtask

task automatic check_worst(string what, int e, int latency);
  latencies.push_back(latency);
  $display("%s episode %0d: %0d cycles, last arrival at hub %0d (%0d leaves in that cycle), %s", what, e, latency,
           worst_leaf, worst_ties, $sformatf("leaf spread %0d, closing gap %0d, %0d NULL flits", worst_spread,
                                             worst_gap, worst_nulls));
  $display("  %s, last wake +%0d (last beats sent)", worst_path, latency);
  env.check(latency <= LATENCY_MAX, $sformatf(
            "%s episode %0d: %0d cycles from the last leaf arrival (hub %0d) to the last wake", what, e, latency,
            worst_leaf));
endtask

// the keep-alive of every hub at a few cycles, so that every idle port sends NULL flits back to back
task automatic set_null_load(bit on);
  int interval = on ? $urandom_range(4, 1) : int'(KEEPALIVE_RESET);
  for (int h = 0; h < hub_count; h++) env.reg_write(h, REG_KEEPALIVE, 32'(interval));
endtask

function automatic string load_label();
  return null_load ? ", NULL load" : "";
endfunction

// a group over the whole tree with the member masks of a generated FADD group
task automatic worst_group(int g, op_e op, fadd_kind_e kind, logic [TENANT_W-1:0] tenant);
  mask_group(g, op, tenant, fadd_mask[kind]);
endtask

// every 64-member leaf runs the fold's worst burst in the same cycles
task automatic burst_lockstep_cases(op_e op);
  int g = pick_group();
  int latency;
  string what = $sformatf("%s bursts at every leaf in lockstep%s", op_label(op), load_label());
  worst_group(g, op, FADD_FULL, 4'h5);
  latencies.delete();
  for (int e = 0; e < worst_episodes; e++) begin
    if (op == OP_FADD) fadd_episode(g, FADD_FULL, e % fadd_count[FADD_FULL]);
    if (null_load) set_null_load(1'b1);
    env.wait_cycles($urandom_range(40, 1));
    worst_episode(g, LEAF_HUBS, latency, 1'b1);
    check_worst(what, e, latency);
    env.check(worst_spread == 0, $sformatf("%s episode %0d: the leaves closed their bursts %0d cycles apart", what, e,
                                           worst_spread));
  end
  if (null_load) set_null_load(1'b0);
  report(what, latencies);
endtask

// every one-member leaf arrives in the same cycle
task automatic leaves_lockstep_cases(op_e op);
  int g = pick_group();
  int latency;
  string what = $sformatf("%s one-member leaves in lockstep%s", op_label(op), load_label());
  worst_group(g, op, FADD_SINGLE, 4'h6);
  latencies.delete();
  for (int e = 0; e < worst_episodes; e++) begin
    if (op == OP_FADD) fadd_episode(g, FADD_SINGLE, e % fadd_count[FADD_SINGLE]);
    if (null_load) set_null_load(1'b1);
    env.wait_cycles($urandom_range(40, 1));
    worst_episode(g, LEAF_HUBS, latency);
    check_worst(what, e, latency);
    env.check(worst_spread == 0, $sformatf("%s episode %0d: the leaves arrived %0d cycles apart", what, e,
                                           worst_spread));
  end
  if (null_load) set_null_load(1'b0);
  report(what, latencies);
endtask

// One 64-member leaf bursts last. The members of the other leaves arrive in the 40 cycles that end 6 to 60
// cycles before the burst of the previous episode ended (100 cycles in the first), so that every other leaf
// completes just before it.
task automatic burst_last_cases(op_e op);
  int g = pick_group();
  int latency;
  int burst_leaf = -1;
  string what = $sformatf("%s burst leaf last", op_label(op));
  worst_group(g, op, FADD_BURST, 4'h7);
  for (int h = FIRST_LEAF; h < hub_count; h++) if (fadd_mask[FADD_BURST][h] == '1) burst_leaf = h;
  env.check(burst_leaf >= 0, "no leaf with every member in the burst group");
  burst_span = 100;
  latencies.delete();
  for (int e = 0; e < worst_episodes && burst_leaf >= 0; e++) begin
    logic [NUM_HUBS-1:0] burst_hubs = '0;
    int lead = $urandom_range(60, 6);
    burst_hubs[burst_leaf] = 1'b1;
    if (op == OP_FADD) fadd_episode(g, FADD_BURST, e % fadd_count[FADD_BURST]);
    for (int h = 0; h < hub_count; h++)
      for (int m = 0; m < member_count; m++)
        delay[h][m] = tree_members[g][h][m] ? $urandom_range(burst_span - lead, burst_span - lead - 40) : 0;
    env.wait_cycles($urandom_range(40, 1));
    worst_episode(g, burst_hubs, latency);
    check_worst(what, e, latency);
    env.check(worst_leaf == burst_leaf, $sformatf("%s episode %0d: last arrival at hub %0d, not at the burst leaf",
                                                  what, e, worst_leaf));
  end
  report(what, latencies);
endtask

task automatic test_latency_worst(string which);
  op_e ops[2] = '{OP_FADD, OP_ADD};
  // every episode over the bound is reported, and the run goes on to the other operator
  env.max_errors = 100;
  load_fadd_cases();
  boot_tree();
  for (int h = 0; h < hub_count; h++) env.axi[h].quiet_timing();
  watch_sequenced();
  foreach (ops[i])
    case (which)
      "burst": burst_lockstep_cases(ops[i]);
      "leaves": leaves_lockstep_cases(ops[i]);
      default: burst_last_cases(ops[i]);
    endcase
  report_worst();
  check_tree();
endtask

// latency_<case> and latency_<case>_short, which runs fewer episodes of each operator
task automatic run_worst_test(string name, output bit found);
  string cases[5] = '{"burst_lockstep", "leaves_lockstep", "burst_null", "leaves_null", "burst_last"};
  string kinds[5] = '{"burst", "leaves", "burst", "leaves", "last"};
  string which;
  found = 0;
  foreach (cases[i]) begin
    string full = {"latency_", cases[i]};
    if (name != full && name != {full, "_short"}) continue;
    found = 1;
    which = kinds[i];
    null_load = (i == 2 || i == 3);
    if (name != full) worst_episodes = (which == "leaves") ? 3 : 2;
  end
  if (found) test_latency_worst(which);
endtask
