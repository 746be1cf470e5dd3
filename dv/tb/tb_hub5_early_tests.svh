localparam logic [31:0] HEADER_SENSE_BIT = 32'h1 << 19;
localparam logic [31:0] HEADER_EPOCH_BIT = 32'h1 << 16;
localparam logic [31:0] HEADER_GROUP_BIT = 32'h1 << 20;

logic [DATA_W-1:0]      early_operand[NUM_HUBS][NUM_MEMBERS];
logic [NUM_MEMBERS-1:0] early_held[NUM_HUBS];

function automatic int uplink_of(int h);
  for (int l = 0; l < NUM_LINKS; l++) if (primary_link(l) && LINK_CHILD[l] == h) return l;
  return -1;
endfunction

function automatic bit below(int h, int top);
  while (h != top && uplink_of(h) >= 0) h = LINK_PARENT[uplink_of(h)];
  return h == top;
endfunction

// a random member of g at hub h that is not held yet, or -1
function automatic int free_member(int g, int h);
  int members[$];
  for (int m = 0; m < member_count; m++) if (tree_members[g][h][m] && !early_held[h][m]) members.push_back(m);
  if (members.size() == 0) return -1;
  return members[$urandom_range(members.size() - 1, 0)];
endfunction

function automatic void early_operands(int g, tree_fadd_episode episode);
  for (int h = 0; h < hub_count; h++)
    for (int m = 0; m < member_count; m++)
      if (tree_members[g][h][m])
        early_operand[h][m] = (episode != null) ? {$urandom, episode.operand[h][m]} : env.random_operand(OP_ADD);
  if (episode != null) expect_tree_sums(g, episode);
endfunction

function automatic void clear_held();
  for (int h = 0; h < hub_count; h++) early_held[h] = '0;
endfunction

// every member of g that is not held arrives and is counted, then the links drain
task automatic settle_others(int g, int limit = 3000);
  bit counted;
  longint start = env.cycle;
  for (int h = 0; h < hub_count; h++)
    for (int m = 0; m < member_count; m++)
      if (tree_members[g][h][m] && !early_held[h][m])
        env.spawn_arrival(h, m, g, early_operand[h][m], 40, 1'($urandom));
  do begin
    @(posedge clk);
    counted = 1;
    for (int h = 0; h < hub_count; h++)
      for (int m = 0; m < member_count; m++)
        if (tree_members[g][h][m] && !early_held[h][m] && !env.model.mem[h][m].counted) counted = 0;
  end while (!counted && env.cycle - start < limit);
  env.check(counted, $sformatf("group %0d: arrivals not counted within %0d cycles", g, limit));
  env.wait_cycles(200);
endtask

task automatic arrive_held(int g, int h, int m);
  env.spawn_arrival(h, m, g, early_operand[h][m], 0, 1'b1);
endtask

// registers, interrupt and wake lines of hub h against the model
task automatic expect_hub_counters(int h);
  env.reg_expect(h, REG_STALE_COUNT, env.model.stale_count[h]);
  env.reg_expect(h, REG_PROTO_COUNT, env.model.proto_count[h]);
  expect_fault(h, '1, 32'(env.model.fault[h]));
  env.check_wakes(h);
endtask

// group g at hub h and its pending members, read back while the episode is still open
task automatic expect_open_group(int h, int g);
  bit ok;
  gcfg_t cfg = '0;
  logic [63:0] mask = 64'(env.model.grp[h][g].member_mask);
  logic [63:0] acc = env.model.grp[h][g].acc;
  env.group_command(h, g, CMD_READ, cfg, ok);
  env.reg_expect(h, REG_GRD_MASK_LO, mask[31:0]);
  env.reg_expect(h, REG_GRD_MASK_HI, mask[63:32]);
  env.reg_expect(h, REG_GRD_CFG, env.model.grd_cfg(h, g));
  env.reg_expect(h, REG_GRD_STATE, env.model.grd_state(h, g), env.model.grd_state_mask(h, g));
  env.reg_expect(h, REG_GRD_ACC_LO, acc[31:0]);
  env.reg_expect(h, REG_GRD_ACC_HI, acc[63:32]);
  for (int m = 0; m < member_count; m++)
    if (tree_members[g][h][m] && env.model.mem[h][m].pending) begin
      member_status_t status;
      env.read_status(h, m, status);
    end
  expect_hub_counters(h);
endtask

task automatic expect_closed_group(int g, tree_fadd_episode episode, string what);
  for (int h = 0; h < hub_count; h++) begin
    if (!tree_hubs[g][h]) continue;
    env.check_group(h, g);
    expect_hub_counters(h);
    if (episode != null)
      for (int m = 0; m < member_count; m++)
        if (tree_members[g][h][m]) tree_expect_result(h, m, {32'h0, episode.value[0]}, what);
  end
endtask

task automatic expect_struck(logic [31:0] header, flit_type_e ftype, int g, string what);
  flit_beat0_t seen = header;
  env.check(seen.ftype == ftype && int'(seen.group) == g, $sformatf(
            "%s: struck flit has type %0d group %0d, expected %s of group %0d", what, seen.ftype, seen.group,
            ftype.name(), g));
endtask

function automatic int receiver_port(int l, bit down);
  return down ? LINK_CHILD_PORT[l] : LINK_PARENT_PORT[l];
endfunction

task automatic crc_errors(int l, bit down, output logic [31:0] count);
  int receiver = down ? LINK_CHILD[l] : LINK_PARENT[l];
  env.reg_read(receiver, env.link_reg(receiver_port(l, down), REG_LINK_CRC_ERR), count);
endtask

task automatic expect_one_crc_error(int l, bit down, logic [31:0] count_before, int unsigned misses_before, string what);
  logic [31:0] after;
  crc_errors(l, down, after);
  env.check(after == count_before + 1, $sformatf("%s: %0d CRC errors counted at the receiver, expected 1", what,
                                          after - count_before));
  env.check(strike_misses(l, down) == misses_before, $sformatf("%s: the struck beat had left the line", what));
endtask

// one episode of g whose flit on link l (the ARRIVE going up, the RELEASE going down) is struck in one beat;
// with hold, one member of the receiver is kept back until the receiver has been read back
task automatic struck_episode(int g, tree_fadd_episode episode, int l, bit down, int beat, logic [31:0] mask,
                              bit hold, string what);
  int receiver = down ? LINK_CHILD[l] : LINK_PARENT[l];
  int trigger_hub = -1;
  int trigger_member;
  int hold_member = -1;
  logic [31:0] crc_before, header;
  int unsigned misses_before;

  clear_held();
  early_operands(g, episode);

  // going up the sender completes last; going down the root does, from outside the receiver's subtree
  if (!down) trigger_hub = LINK_CHILD[l];
  else if (tree_members[g][0] != '0) trigger_hub = 0;
  else
    for (int h = 1; h < hub_count; h++) if (tree_hubs[g][h] && tree_members[g][h] != '0 && !below(h, receiver)) trigger_hub = h;
  env.check(trigger_hub >= 0, $sformatf("%s: no member to complete the episode", what));
  if (trigger_hub < 0) return;
  trigger_member = free_member(g, trigger_hub);
  early_held[trigger_hub][trigger_member] = 1'b1;
  if (hold) begin
    hold_member = free_member(g, receiver);
    env.check(hold_member >= 0, $sformatf("%s: receiver hub %0d has no member to hold", what, receiver));
    if (hold_member >= 0) early_held[receiver][hold_member] = 1'b1;
  end
  settle_others(g);

  crc_errors(l, down, crc_before);
  misses_before = strike_misses(l, down);
  arm_strike(l, down, beat, mask);
  arrive_held(g, trigger_hub, trigger_member);
  await_strike(l, down, header);
  expect_struck(header, down ? FLIT_RELEASE : FLIT_ARRIVE, g, what);
  env.wait_cycles(300);

  if (hold_member >= 0) begin
    expect_open_group(receiver, g);
    arrive_held(g, receiver, hold_member);
  end
  wait_workers();
  env.wait_cycles(100);
  expect_one_crc_error(l, down, crc_before, misses_before, what);
  expect_closed_group(g, episode, what);
endtask

// the two groups of the tests, on hubs 0, 1, 2 and 4, so that the chain 0-1-4 passes a mid hub
task automatic early_groups(output int g_add, output int g_fadd, output tree_fadd_config entry);
  enable_irqs();
  g_add = pick_group();
  tree_group(g_add, OP_ADD, 4'h6, 5'b10111, 3);
  g_fadd = -1;
  if (!FP32_EN) return;
  load_tree_fadd("hub5");
  entry = find_tree_fadd("random4");
  env.check(entry.hubs == 5'b10111, "FADD case random4 is not on hubs 0, 1, 2 and 4");
  g_fadd = pick_group();
  tree_fadd_group(g_fadd, entry, 4'h6);
endtask

// tests

task automatic test_early_arrive();
  int g_add, g_fadd, episode_count;
  tree_fadd_config entry;
  int links[2] = '{3, 1};
  logic [31:0] header_masks[3] = '{32'h1, HEADER_SENSE_BIT, HEADER_EPOCH_BIT};
  boot_tree();
  early_groups(g_add, g_fadd, entry);
  for (int op = 0; op < 2; op++) begin
    int g = op ? g_fadd : g_add;
    if (g < 0) continue;
    foreach (links[i])
      for (int beat = 0; beat < 2; beat++)
        for (int hold = 0; hold < 2; hold++) begin
          tree_fadd_episode episode = op ? entry.episodes[episode_count % entry.episodes.size()] : null;
          int strike_beat = beat ? FLIT_CRC_BEAT : FLIT_HEADER_BEAT;
          logic [31:0] mask = beat ? 32'h1 << $urandom_range(31, 0) : header_masks[$urandom_range(2, 0)];
          struck_episode(g, episode, links[i], 1'b0, strike_beat, mask, 1'(hold), $sformatf(
                         "%s ARRIVE to hub %0d struck in beat %0d with %08h%s", op ? "FADD" : "ADD",
                         LINK_PARENT[links[i]], strike_beat, mask, hold ? ", receiver held" : ""));
          episode_count++;
        end
  end
  check_tree();
endtask

task automatic test_early_release();
  int g_add, g_fadd, episode_count;
  tree_fadd_config entry;
  int links[2] = '{0, 3};
  logic [31:0] header_masks[3] = '{32'h1, HEADER_SENSE_BIT, HEADER_EPOCH_BIT};
  boot_tree();
  early_groups(g_add, g_fadd, entry);
  for (int op = 0; op < 2; op++) begin
    int g = op ? g_fadd : g_add;
    if (g < 0) continue;
    foreach (links[i])
      for (int beat = 0; beat < 2; beat++) begin
        tree_fadd_episode episode = op ? entry.episodes[episode_count % entry.episodes.size()] : null;
        int strike_beat = beat ? FLIT_CRC_BEAT : FLIT_HEADER_BEAT;
        logic [31:0] mask = beat ? 32'h1 << $urandom_range(31, 0) : header_masks[$urandom_range(2, 0)];
        struck_episode(g, episode, links[i], 1'b1, strike_beat, mask, 1'b0, $sformatf(
                       "%s RELEASE to hub %0d struck in beat %0d with %08h", op ? "FADD" : "ADD",
                       LINK_CHILD[links[i]], strike_beat, mask));
        episode_count++;
      end
  end
  check_tree();
endtask

// two groups whose numbers differ in bit 0, on hubs 0, 1, 3 and 4
task automatic flip_pair(bit fadd, output int struck, output int other, output tree_fadd_episode struck_sums,
                         output tree_fadd_episode other_sums);
  int g;
  do g = 2 * $urandom_range(NUM_GROUPS / 2 - 1, 0); while (used_groups[g] || used_groups[g+1]);
  struck = $urandom_range(1, 0) ? g : g + 1;
  other = struck ^ 1;
  struck_sums = null;
  other_sums = null;
  if (fadd) begin
    tree_fadd_config struck_entry = find_tree_fadd("random1");
    tree_fadd_config other_entry = find_tree_fadd("random2");
    tree_fadd_group(struck, struck_entry, 4'h7);
    tree_fadd_group(other, other_entry, 4'h7);
    struck_sums = struck_entry.episodes[$urandom_range(struck_entry.episodes.size() - 1, 0)];
    other_sums = other_entry.episodes[$urandom_range(other_entry.episodes.size() - 1, 0)];
  end else begin
    used_groups[g] = 1'b1;
    used_groups[g+1] = 1'b1;
    tree_group(struck, OP_ADD, 4'h7, 5'b11011, 3);
    tree_group(other, OP_ADD, 4'h7, 5'b11011, 3);
  end
endtask

// the header of one group's flit turned into the other group's; the other group is open at the receiver
// (waiting for the same child going up, waiting for its release going down) and must not move
task automatic flip_episode(bit fadd, bit down);
  int struck, other, trigger_hub, trigger_member;
  int l = down ? 0 : 3;
  int receiver = 1;
  tree_fadd_episode struck_sums, other_sums;
  logic [31:0] crc_before, header;
  int unsigned misses_before;
  string what = $sformatf("%s %s with group bit 0 flipped", fadd ? "FADD" : "ADD", down ? "RELEASE" : "ARRIVE");

  flip_pair(fadd, struck, other, struck_sums, other_sums);

  // the other group: every member but those of the leaf going up, or one of the root going down
  clear_held();
  early_operands(other, other_sums);
  if (down) begin
    int m = free_member(other, 0);
    env.check(m >= 0, $sformatf("%s: no root member of group %0d", what, other));
    if (m >= 0) early_held[0][m] = 1'b1;
  end else early_held[4] = tree_members[other][4];
  settle_others(other);
  expect_open_group(receiver, other);

  // the struck group, completed by the leaf going up or by a hub outside the receiver's subtree going down
  begin
    logic [NUM_MEMBERS-1:0] other_held[NUM_HUBS] = early_held;
    logic [DATA_W-1:0] other_operand[NUM_HUBS][NUM_MEMBERS] = early_operand;
    clear_held();
    early_operands(struck, struck_sums);
    trigger_hub = down ? ((tree_members[struck][0] != '0) ? 0 : 3) : 4;
    trigger_member = free_member(struck, trigger_hub);
    early_held[trigger_hub][trigger_member] = 1'b1;
    settle_others(struck);
    crc_errors(l, down, crc_before);
    misses_before = strike_misses(l, down);
    arm_strike(l, down, FLIT_HEADER_BEAT, HEADER_GROUP_BIT);
    arrive_held(struck, trigger_hub, trigger_member);
    await_strike(l, down, header);
    expect_struck(header, down ? FLIT_RELEASE : FLIT_ARRIVE, struck, what);
    env.wait_cycles(300);
    expect_open_group(receiver, other);

    // the struck group ends, then the other one
    for (int h = 0; h < hub_count; h++)
      for (int m = 0; m < member_count; m++) if (other_held[h][m]) arrive_other(other, h, m, other_operand[h][m]);
  end
  wait_workers();
  env.wait_cycles(100);
  expect_one_crc_error(l, down, crc_before, misses_before, what);
  expect_closed_group(struck, struck_sums, what);
  expect_closed_group(other, other_sums, what);
endtask

task automatic arrive_other(int g, int h, int m, logic [DATA_W-1:0] operand);
  env.spawn_arrival(h, m, g, operand, 0, 1'b1);
endtask

task automatic test_early_group_flip();
  boot_tree();
  enable_irqs();
  if (FP32_EN) load_tree_fadd("hub5");
  for (int fadd = 0; fadd < 2; fadd++) begin
    if (fadd && !FP32_EN) continue;
    flip_episode(1'(fadd), 1'b0);
    flip_episode(1'(fadd), 1'b1);
  end
  check_tree();
endtask

// the last members of leaves 2 and 3 arrive a few cycles apart, so that their ARRIVEs meet at the root
// back to back, the one from hub 2 struck in its CRC beat
task automatic test_early_back_to_back();
  int g_add;
  int g_fadd = -1;
  int episode_count = 0;
  tree_fadd_config entry;
  boot_tree();
  enable_irqs();
  for (int h = 0; h < hub_count; h++) env.axi[h].quiet_timing();
  g_add = pick_group();
  tree_group(g_add, OP_ADD, 4'h8, 5'b01101, 3);
  if (FP32_EN) begin
    load_tree_fadd("hub5");
    entry = find_tree_fadd("random0");
    env.check(entry.hubs == 5'b01101, "FADD case random0 is not on hubs 0, 2 and 3");
    g_fadd = pick_group();
    tree_fadd_group(g_fadd, entry, 4'h8);
  end
  for (int op = 0; op < 2; op++) begin
    int g = op ? g_fadd : g_add;
    if (g < 0) continue;
    for (int lead = 0; lead < 4; lead++) begin
      tree_fadd_episode episode = op ? entry.episodes[episode_count % entry.episodes.size()] : null;
      string what = $sformatf("%s ARRIVEs of hubs 2 and 3 %0d cycles apart, the first struck", op ? "FADD" : "ADD",
                              lead);
      int first_member, second_member;
      logic [31:0] crc_before, header;
      int unsigned misses_before;
      clear_held();
      early_operands(g, episode);
      first_member = free_member(g, 2);
      second_member = free_member(g, 3);
      early_held[2][first_member] = 1'b1;
      early_held[3][second_member] = 1'b1;
      settle_others(g);
      crc_errors(1, 1'b0, crc_before);
      misses_before = strike_misses(1, 1'b0);
      arm_strike(1, 1'b0, FLIT_CRC_BEAT, 32'h1 << $urandom_range(31, 0));
      fork
        arrive_held(g, 2, first_member);
        begin
          repeat (lead) @(posedge clk);
          arrive_held(g, 3, second_member);
        end
      join
      await_strike(1, 1'b0, header);
      expect_struck(header, FLIT_ARRIVE, g, what);
      wait_workers();
      env.wait_cycles(100);
      expect_one_crc_error(1, 1'b0, crc_before, misses_before, what);
      expect_closed_group(g, episode, what);
      episode_count++;
    end
  end
  check_tree();
endtask
