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

// cycles for which the last W beats were held after their hubs had room, least and most over the hubs
int     worst_hold_min;
int     worst_hold_max;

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

// Flits that the hubs start on the ports of every link, up (child to parent) and down, found as the PHY
// models find them, by the CRC of the last four beats sent. A message records whether a NULL started in the
// FLIT_BEATS cycles before its first beat, that is whether a NULL ran up to it. The port does not show when
// the message was ready to go, so this counts every NULL that can have held it back. Such a NULL is marked
// fresh when it started fewer than NULL_HOLD_MAX - 1 cycles after beat 2 of the flit before it, which took
// the ack and credit, so it was not overdue. The cycle of margin covers forming beat 2 before it is sent.
localparam int UP = 0;
localparam int DOWN = 1;
localparam int PATH_HOPS = 4;

typedef struct packed {
  longint                  start;
  flit_type_e              ftype;
  logic [FLIT_GROUP_W-1:0] group;
  logic                    null_ahead;
  logic                    null_fresh;
} sent_message_t;

sent_message_t    sent_messages[2][NUM_LINKS][$];
logic [PHY_W-1:0] sent_window[2][NUM_LINKS][FLIT_BEATS];
longint           sent_window_cycle[2][NUM_LINKS][FLIT_BEATS];
int               sent_since_flit[2][NUM_LINKS];
longint           sent_null_start[2][NUM_LINKS];
bit               sent_null_fresh[2][NUM_LINKS];
longint           sent_take_cycle[2][NUM_LINKS];

// set once a message on its way holds back every NULL on the latency path, so that a NULL ahead of a path
// message fails the NULL-load cases
bit null_ahead_fails = 0;

// NULLs ahead of the path messages of the last episode, and per case
string null_ahead_path;
int    null_ahead_hop[PATH_HOPS];
int    null_fresh_hop[PATH_HOPS];
int    null_ahead_episodes;
int    null_ahead_all;
int    null_ahead_messages;
string PATH_HOP_NAMES[PATH_HOPS] = '{"first leaf ARRIVE", "mid hub ARRIVE", "root RELEASE", "mid hub RELEASE"};

function automatic logic [31:0] sent_crc32(logic [31:0] beat0, logic [31:0] beat1, logic [31:0] beat2);
  logic [95:0] body = {beat2, beat1, beat0};
  logic [31:0] crc = '1;
  for (int i = 0; i < 96; i++) begin
    logic bit_in = body[i] ^ crc[0];
    crc = (crc >> 1) ^ (bit_in ? 32'hEDB8_8320 : 32'h0);
  end
  return ~crc;
endfunction

function automatic void sent_step(int dir, int l);
  int h = (dir == UP) ? LINK_CHILD[l] : LINK_PARENT[l];
  int p = (dir == UP) ? LINK_CHILD_PORT[l] : LINK_PARENT_PORT[l];
  flit_beat0_t header;
  longint start;
  if (!(u_tree.tx_valid[h][p] && u_tree.tx_ready[h][p])) return;
  for (int b = 0; b < FLIT_BEATS - 1; b++) begin
    sent_window[dir][l][b] = sent_window[dir][l][b+1];
    sent_window_cycle[dir][l][b] = sent_window_cycle[dir][l][b+1];
  end
  sent_window[dir][l][FLIT_CRC_BEAT] = u_tree.tx_data[h][p];
  sent_window_cycle[dir][l][FLIT_CRC_BEAT] = env.cycle;
  sent_since_flit[dir][l]++;

  // once aligned only every fourth beat is compared, and a miss falls back to every beat
  if (sent_since_flit[dir][l] < FLIT_BEATS) return;
  if (sent_window[dir][l][FLIT_CRC_BEAT] !=
      sent_crc32(sent_window[dir][l][0], sent_window[dir][l][1], sent_window[dir][l][2]))
    return;
  sent_since_flit[dir][l] = 0;
  header = sent_window[dir][l][FLIT_HEADER_BEAT];
  start = sent_window_cycle[dir][l][0];
  if (header.ftype == FLIT_NULL) begin
    sent_null_start[dir][l] = start;
    sent_null_fresh[dir][l] = start - sent_take_cycle[dir][l] < NULL_HOLD_MAX - 1;
  end
  if (header.ftype inside {FLIT_ARRIVE, FLIT_RELEASE})
    sent_messages[dir][l].push_back('{start: start, ftype: header.ftype, group: header.group,
                                      null_ahead: sent_null_start[dir][l] >= start - FLIT_BEATS,
                                      null_fresh: sent_null_fresh[dir][l]});
  sent_take_cycle[dir][l] = sent_window_cycle[dir][l][FLIT_TAIL_BEAT];
endfunction

task automatic watch_sent_flits();
  for (int dir = UP; dir <= DOWN; dir++)
    for (int l = 0; l < NUM_LINKS; l++) begin
      sent_since_flit[dir][l] = 0;
      sent_null_start[dir][l] = -1000;
      sent_null_fresh[dir][l] = 0;
      sent_take_cycle[dir][l] = -1000;
      sent_messages[dir][l].delete();
    end
  fork
    forever begin
      @(negedge clk);
      for (int l = 0; l < NUM_LINKS; l++) begin
        sent_step(UP, l);
        sent_step(DOWN, l);
      end
    end
  join_none
  #0;
endtask

function automatic void clear_sent_flits();
  for (int dir = UP; dir <= DOWN; dir++) for (int l = 0; l < NUM_LINKS; l++) sent_messages[dir][l].delete();
endfunction

// the first message of g and type ftype on the link since the episode started, or -1
function automatic int sent_index(int dir, int l, int g, flit_type_e ftype);
  foreach (sent_messages[dir][l][i])
    if (sent_messages[dir][l][i].start >= episode_start && int'(sent_messages[dir][l][i].group) == g &&
        sent_messages[dir][l][i].ftype == ftype)
      return i;
  return -1;
endfunction

// the link below hub h whose ARRIVE of g started last, or -1
function automatic int last_arrive_link(int h, int g);
  int link = -1;
  longint latest = -1;
  for (int l = 0; l < NUM_LINKS; l++) begin
    int i;
    if (LINK_PARENT[l] != h) continue;
    i = sent_index(UP, l, g, FLIT_ARRIVE);
    if (i >= 0 && sent_messages[UP][l][i].start > latest) begin
      latest = sent_messages[UP][l][i].start;
      link = l;
    end
  end
  return link;
endfunction

// The path runs from the leaf whose ARRIVE its mid hub took last, below the mid hub whose ARRIVE the root
// took last, to the leaf whose wake line rose last.
function automatic void check_null_ahead(int g);
  int wake_leaf = -1;
  longint last_rise = -1;
  int mid_link;
  int leaf_link;
  int dirs[PATH_HOPS];
  int links[PATH_HOPS];
  flit_type_e types[PATH_HOPS] = '{FLIT_ARRIVE, FLIT_ARRIVE, FLIT_RELEASE, FLIT_RELEASE};
  sent_message_t sent;
  null_ahead_path = "";
  for (int h = FIRST_LEAF; h < hub_count; h++)
    for (int m = 0; m < member_count; m++)
      if (tree_members[g][h][m] && env.rise_cycle[h][m] > last_rise) begin
        last_rise = env.rise_cycle[h][m];
        wake_leaf = h;
      end
  mid_link = last_arrive_link(0, g);
  leaf_link = (mid_link >= 0) ? last_arrive_link(LINK_CHILD[mid_link], g) : -1;
  if (wake_leaf < 0 || leaf_link < 0) begin
    env.fail($sformatf("group %0d: ARRIVE flits of the path not seen at the ports", g));
    return;
  end
  dirs = '{UP, UP, DOWN, DOWN};
  links = '{leaf_link, mid_link, LINK_PARENT[wake_leaf - 1] - 1, wake_leaf - 1};
  for (int k = 0; k < PATH_HOPS; k++) begin
    int i = sent_index(dirs[k], links[k], g, types[k]);
    if (i < 0) begin
      env.fail($sformatf("group %0d: %s on link %0d not seen at the port", g, PATH_HOP_NAMES[k], links[k]));
      continue;
    end
    sent = sent_messages[dirs[k]][links[k]][i];
    null_ahead_hop[k] += sent.null_ahead;
    null_fresh_hop[k] += sent.null_ahead && sent.null_fresh;
    null_ahead_path = {null_ahead_path, (k > 0) ? ", " : "", PATH_HOP_NAMES[k],
                       !sent.null_ahead ? " no" : sent.null_fresh ? " yes (fresh)" : " yes"};
  end
  null_ahead_episodes++;

  begin
    int ahead = 0;
    int messages = 0;
    for (int dir = UP; dir <= DOWN; dir++)
      for (int l = 0; l < NUM_LINKS; l++) begin
        int i = sent_index(dir, l, g, (dir == UP) ? FLIT_ARRIVE : FLIT_RELEASE);
        if (i < 0) continue;
        messages++;
        ahead += sent_messages[dir][l][i].null_ahead;
      end
    null_ahead_all += ahead;
    null_ahead_messages += messages;
    null_ahead_path = $sformatf("%s (%0d of the %0d messages of the group)", null_ahead_path, ahead, messages);
  end
endfunction

function automatic void clear_null_ahead();
  foreach (null_ahead_hop[k]) begin
    null_ahead_hop[k] = 0;
    null_fresh_hop[k] = 0;
  end
  null_ahead_episodes = 0;
  null_ahead_all = 0;
  null_ahead_messages = 0;
endfunction

function automatic void report_null_ahead(string what);
  int total = 0;
  string hops = "";
  foreach (null_ahead_hop[k]) begin
    total += null_ahead_hop[k];
    hops = {hops, (k > 0) ? ", " : "", $sformatf("%s %0d (%0d fresh)", PATH_HOP_NAMES[k], null_ahead_hop[k],
                                                  null_fresh_hop[k])};
  end
  $display("NULL ahead %s: %0d of %0d path messages in %0d episodes (%s), %0d of %0d messages of the group", what,
           total, PATH_HOPS * null_ahead_episodes, null_ahead_episodes, hops, null_ahead_all,
           null_ahead_messages);
  if (null_load && null_ahead_fails)
    env.check(total == 0, $sformatf("%s: a NULL ran up to %0d ARRIVE or RELEASE flits of the latency path", what,
                                    total));
endfunction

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

// the operand of a fold operator's episode, a BADD or HADD one with random bits above its format
function automatic logic [DATA_W-1:0] worst_operand(int g, int h, int m);
  case (ddb_model::fold_format(env.model.grp[h][g].op))
    FOLD_NONE: return env.random_operand(env.model.grp[h][g].op);
    FOLD_F32: return {32'h0, fadd_operand[h][m]};
    default: return {$urandom, 16'($urandom), fadd_operand[h][m][15:0]};
  endcase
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
// With hold_last the W beat of the last write of every burst hub is held back until every burst hub has room
// for it, and is then presented at every such hub in one cycle. Its address goes with the rest of the burst.
task automatic worst_episode(int g, logic [NUM_HUBS-1:0] burst_hubs, output int latency, input bit hold_last = 0);
  int closing[$];
  ddb_axi_req reqs[$];
  int owners[$];
  ddb_axi_req held[$];
  ddb_axi_req before_last[$];
  ddb_axi_req third_last[$];
  int held_hubs[$];
  longint room_cycle[$];
  longint present_cycle = -1;
  longint last_accept = 0;
  longint last_wake = 0;
  int unsigned nulls_before;
  longint first_last = -1;
  longint last_burst = -1;

  for (int k = 0; k < NUM_MEMBERS / 8; k++) closing.push_back(8 * k + 7);
  closing.shuffle();
  nulls_before = link_nulls();
  episode_start = env.cycle;
  clear_sent_flits();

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
      if (hold_last && order.size() >= 3 && i == order.size() - 1) begin
        req.hub = h;
        env.axi[h].aw_queue.push_back(req);
        held.push_back(req);
        held_hubs.push_back(h);
        room_cycle.push_back(-1);
      end else begin
        env.axi[h].submit(req);
        if (hold_last && order.size() >= 3 && i == order.size() - 2) before_last.push_back(req);
        if (hold_last && order.size() >= 3 && i == order.size() - 3) third_last.push_back(req);
      end
      reqs.push_back(req);
      owners.push_back(h * NUM_MEMBERS + order[i]);
    end
  end

  // The port takes W only while fewer than two accepted arrivals wait for a grant, and a B response comes
  // after the grant. A hub therefore has room for its last W once the B response of the write two before it
  // has come and the write before it and the last address have been accepted. No later write can take the
  // room back, so the last beats are presented together once the slowest hub has it.
  if (held.size() > 0) begin
    int waited = 0;
    bit all_room = 0;
    while (!all_room && waited < HOLD_WAIT_MAX) begin
      @(posedge clk);
      waited++;
      all_room = 1;
      foreach (held[i]) begin
        if (room_cycle[i] < 0 && third_last[i].done && before_last[i].accept_cycle != 0 &&
            env.axi[held_hubs[i]].aw_queue.size() == 0 && !env.axi[held_hubs[i]].vif.awvalid)
          room_cycle[i] = env.cycle;
        if (room_cycle[i] < 0) all_room = 0;
      end
    end
    env.check(all_room, $sformatf("burst hubs still have no room for their last write %0d cycles after the start of %s",
                                  waited, "the episode"));
    foreach (held[i]) env.axi[held_hubs[i]].w_queue.push_back(held[i]);
    @(negedge clk);
    #2;
    present_cycle = env.cycle;
    foreach (held[i])
      env.check(env.axi[held_hubs[i]].vif.wvalid === 1'b1 && env.axi[held_hubs[i]].vif.wdata === held[i].wdata[0],
                $sformatf("hub %0d: last W beat not presented with the others", held_hubs[i]));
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
  check_null_ahead(g);

  // every held beat accepted in the cycle it was presented
  worst_hold_min = -1;
  worst_hold_max = -1;
  foreach (held[i]) begin
    int hold = int'(present_cycle - room_cycle[i]);
    env.check(held[i].accept_cycle == present_cycle, $sformatf(
              "hub %0d: last W beat presented in cycle %0d with room, accepted in cycle %0d", held_hubs[i],
              present_cycle, held[i].accept_cycle));
    if (worst_hold_min < 0 || hold < worst_hold_min) worst_hold_min = hold;
    if (hold > worst_hold_max) worst_hold_max = hold;
  end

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
  if (worst_hold_max >= 0)
    $display("  last W beats held %0d to %0d cycles after their leaves had room", worst_hold_min, worst_hold_max);
  $display("  NULL ahead on the path: %s", null_ahead_path);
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
  clear_null_ahead();
  for (int e = 0; e < worst_episodes; e++) begin
    if (ddb_model::fold_format(op) != FOLD_NONE) fadd_episode(g, FADD_FULL, e % fadd_count[FADD_FULL]);
    if (null_load) set_null_load(1'b1);
    env.wait_cycles($urandom_range(40, 1));
    worst_episode(g, LEAF_HUBS, latency, 1'b1);
    check_worst(what, e, latency);
    env.check(worst_spread == 0, $sformatf("%s episode %0d: the leaves closed their bursts %0d cycles apart", what, e,
                                           worst_spread));
  end
  if (null_load) set_null_load(1'b0);
  report(what, latencies);
  report_null_ahead(what);
endtask

// every one-member leaf arrives in the same cycle
task automatic leaves_lockstep_cases(op_e op);
  int g = pick_group();
  int latency;
  string what = $sformatf("%s one-member leaves in lockstep%s", op_label(op), load_label());
  worst_group(g, op, FADD_SINGLE, 4'h6);
  latencies.delete();
  clear_null_ahead();
  for (int e = 0; e < worst_episodes; e++) begin
    if (ddb_model::fold_format(op) != FOLD_NONE) fadd_episode(g, FADD_SINGLE, e % fadd_count[FADD_SINGLE]);
    if (null_load) set_null_load(1'b1);
    env.wait_cycles($urandom_range(40, 1));
    worst_episode(g, LEAF_HUBS, latency);
    check_worst(what, e, latency);
    env.check(worst_spread == 0, $sformatf("%s episode %0d: the leaves arrived %0d cycles apart", what, e,
                                           worst_spread));
  end
  if (null_load) set_null_load(1'b0);
  report(what, latencies);
  report_null_ahead(what);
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
  clear_null_ahead();
  for (int e = 0; e < worst_episodes && burst_leaf >= 0; e++) begin
    logic [NUM_HUBS-1:0] burst_hubs = '0;
    int lead = $urandom_range(60, 6);
    burst_hubs[burst_leaf] = 1'b1;
    if (ddb_model::fold_format(op) != FOLD_NONE) fadd_episode(g, FADD_BURST, e % fadd_count[FADD_BURST]);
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
  report_null_ahead(what);
endtask

// FADD and ADD, or with half set BADD and HADD, each with the masks and sums of its own episode file
task automatic test_latency_worst(string which, bit half = 0);
  op_e ops[2] = '{OP_FADD, OP_ADD};
  if (half) ops = '{OP_BADD, OP_HADD};
  // every episode over the bound is reported, and the run goes on to the other operator
  env.max_errors = 100;
  load_fadd_cases(ops[0]);
  boot_tree();
  for (int h = 0; h < hub_count; h++) env.axi[h].quiet_timing();
  watch_sequenced();
  watch_sent_flits();
  foreach (ops[i]) begin
    if (i > 0 && ddb_model::fold_format(ops[i]) != FOLD_NONE) load_fadd_cases(ops[i]);
    case (which)
      "burst": burst_lockstep_cases(ops[i]);
      "leaves": leaves_lockstep_cases(ops[i]);
      default: burst_last_cases(ops[i]);
    endcase
  end
  report_worst();
  check_tree();
endtask

// latency_<case> and latency_<case>_short, which runs fewer episodes of each operator, and the same with
// _half after the case for BADD and HADD
task automatic run_worst_test(string name, output bit found);
  string cases[5] = '{"burst_lockstep", "leaves_lockstep", "burst_null", "leaves_null", "burst_last"};
  string kinds[5] = '{"burst", "leaves", "burst", "leaves", "last"};
  string which;
  bit half;
  found = 0;
  foreach (cases[i])
    for (int variant = 0; variant < 2; variant++) begin
      string full = {"latency_", cases[i], variant ? "_half" : ""};
      if (name != full && name != {full, "_short"}) continue;
      found = 1;
      half = variant;
      which = kinds[i];
      null_load = (i == 2 || i == 3);
      if (name != full) worst_episodes = (which == "leaves") ? 3 : 2;
    end
  if (found) test_latency_worst(which, half);
endtask
