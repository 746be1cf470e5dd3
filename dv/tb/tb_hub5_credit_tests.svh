// new sequenced flits on three transmit pins: hub 4 up to hub 1, hub 1 up to the root, and the root down
// to hub 1. A replay repeats an older sequence number and is not counted.
localparam int SNOOP_PINS = 3;
localparam int SNOOP_HUB[SNOOP_PINS] = '{4, 1, 0};
localparam int SNOOP_PORT[SNOOP_PINS] = '{PORT_PARENT, PORT_PARENT, 0};

logic [31:0] snoop_window[SNOOP_PINS][FLIT_BEATS];
int          snoop_next_seq[SNOOP_PINS];
int          snoop_new[SNOOP_PINS];
int          snoop_aborts[SNOOP_PINS];
longint      snoop_abort_cycle[SNOOP_PINS];

function automatic logic [31:0] snoop_crc(logic [31:0] beat0, logic [31:0] beat1, logic [31:0] beat2);
  logic [95:0] body = {beat2, beat1, beat0};
  logic [31:0] crc = '1;
  for (int i = 0; i < 96; i++) crc = (crc >> 1) ^ ((body[i] ^ crc[0]) ? 32'hEDB8_8320 : 32'h0);
  return ~crc;
endfunction

always @(posedge clk) begin
  for (int s = 0; s < SNOOP_PINS; s++) begin
    int h;
    int p;
    flit_beat0_t header;
    h = SNOOP_HUB[s];
    p = SNOOP_PORT[s];
    if (!(u_tree.tx_valid[h][p] && u_tree.tx_ready[h][p])) continue;
    for (int b = 0; b < FLIT_BEATS - 1; b++) snoop_window[s][b] = snoop_window[s][b+1];
    snoop_window[s][FLIT_BEATS-1] = u_tree.tx_data[h][p];
    if (snoop_window[s][FLIT_CRC_BEAT] != snoop_crc(snoop_window[s][0], snoop_window[s][1], snoop_window[s][2]))
      continue;
    header = snoop_window[s][FLIT_HEADER_BEAT];
    if (!(header.ftype inside {FLIT_ARRIVE, FLIT_RELEASE, FLIT_ABORT}) || int'(header.seq) != snoop_next_seq[s])
      continue;
    snoop_next_seq[s] = (snoop_next_seq[s] + 1) % (1 << SEQ_W);
    snoop_new[s]++;
    if (header.ftype == FLIT_ABORT) begin
      snoop_aborts[s]++;
      snoop_abort_cycle[s] = env.cycle;
    end
  end
end

// every link of the tree is ACTIVE at both ends and no hub has seen a link fault
task automatic expect_tree_links_up();
  for (int l = 0; l < NUM_LINKS; l++) begin
    link_state_e state;
    if (!primary_link(l)) continue;
    env.link_state(LINK_PARENT[l], LINK_PARENT_PORT[l], state);
    env.check(state == LINK_ACTIVE, $sformatf("link %0d: hub %0d port %0d is %s", l, LINK_PARENT[l],
                                              LINK_PARENT_PORT[l], state.name()));
    env.link_state(LINK_CHILD[l], LINK_CHILD_PORT[l], state);
    env.check(state == LINK_ACTIVE, $sformatf("link %0d: hub %0d port %0d is %s", l, LINK_CHILD[l],
                                              LINK_CHILD_PORT[l], state.name()));
  end
  for (int h = 0; h < hub_count; h++) env.reg_expect(h, REG_FAULT, 32'h0, 32'h3f);
endtask

// right after the links come up, when the next sequence number of every direction is 0
task automatic start_snoop();
  for (int s = 0; s < SNOOP_PINS; s++) begin
    snoop_next_seq[s] = 0;
    for (int b = 0; b < FLIT_BEATS; b++) snoop_window[s][b] = '0;
  end
  clear_snoop_counts();
endtask

function automatic void clear_snoop_counts();
  for (int s = 0; s < SNOOP_PINS; s++) begin
    snoop_new[s] = 0;
    snoop_aborts[s] = 0;
    snoop_abort_cycle[s] = -1;
  end
endfunction

// groups over the given hubs, one member at each hub that has members
task automatic credit_groups(ref int groups[$], input int count, input logic [NUM_HUBS-1:0] hubs,
                             input logic [NUM_HUBS-1:0] member_hubs, input logic [TENANT_W-1:0] tenant);
  for (int i = 0; i < count; i++) begin
    int g = pick_group();
    groups.push_back(g);
    tree_group(g, OP_ADD, tenant, hubs, 1, 0, member_hubs);
  end
endtask

task automatic arrive_groups(int groups[$], int h);
  foreach (groups[i])
    for (int m = 0; m < member_count; m++)
      if (tree_members[groups[i]][h][m]) env.spawn_arrival(h, m, groups[i], {$urandom, $urandom}, 0, 1'b1);
endtask

localparam int CREDIT_IDLE_DOWN = 1000;
localparam int CREDIT_HOLD = 3 * CREDIT_IDLE_DOWN;
localparam int CREDIT_GROUPS = 40;

// Hub 1's parent link replays: every flit from hub 1 to the root is corrupted, so hub 1 can send nothing up
// and its receive buffer from hub 4 fills with ARRIVEs. Hub 4's next ARRIVE then waits for a credit for
// three times the idle-down time of hubs 1 and 4. The link between them must stay up, no group may abort,
// and every episode must complete once the corruption ends. The root's idle-down time is long, because it
// receives no good flit from hub 1 meanwhile.
task automatic test_credit_block_idle();
  int groups[$];
  int sent_before_hold;
  logic [31:0] replays_before, replays_after;
  boot_tree();
  start_snoop();
  enable_irqs();
  for (int h = 0; h < hub_count; h++) begin
    env.reg_write(h, REG_RETRY_LIMIT, 255);
    env.reg_write(h, REG_IDLE_DOWN, (h == 0) ? 16'hffff : CREDIT_IDLE_DOWN);
  end
  credit_groups(groups, CREDIT_GROUPS, 5'b10011, 5'b10001, 4'h6);
  foreach (groups[i]) spawn_group(groups[i], 1, 10);
  wait_workers();

  for (int round = 0; round < 2; round++) begin
    clear_snoop_counts();
    u_tree.corrupt_ba[LINK_ROOT_HUB1] = 1;
    arrive_groups(groups, 0);
    arrive_groups(groups, 4);
    env.wait_cycles(200);
    sent_before_hold = snoop_new[0];
    env.reg_read(4, env.link_reg(PORT_PARENT, REG_LINK_REPLAYS), replays_before);
    env.wait_cycles(CREDIT_HOLD);
    env.reg_read(4, env.link_reg(PORT_PARENT, REG_LINK_REPLAYS), replays_after);
    $display("round %0d: hub 4 sent %0d of %0d ARRIVEs, %0d of them after the first 200 cycles, hub 1 sent %0d up",
             round, snoop_new[0], CREDIT_GROUPS, snoop_new[0] - sent_before_hold, snoop_new[1]);
    env.check(replays_after == replays_before, $sformatf(
              "round %0d: hub 4's parent port, whose ARRIVEs wait only for credit, counted %0d replays in the hold",
              round, replays_after - replays_before));
    env.check(snoop_new[0] < CREDIT_GROUPS, $sformatf("round %0d: hub 4 was never held, it sent all %0d ARRIVEs",
                                                      round, CREDIT_GROUPS));
    env.check(snoop_new[0] == sent_before_hold, $sformatf(
              "round %0d: hub 4 sent ARRIVEs during the hold, so its receive buffer at hub 1 was not full", round));
    expect_tree_links_up();

    u_tree.corrupt_ba[LINK_ROOT_HUB1] = 0;
    wait_workers();
    env.check(snoop_new[0] == CREDIT_GROUPS, $sformatf("round %0d: hub 4 sent %0d ARRIVEs, expected %0d", round,
                                                       snoop_new[0], CREDIT_GROUPS));
    foreach (groups[i])
      env.check(env.model.episode_done[0][groups[i]] == round + 2, $sformatf(
                "round %0d: group %0d released %0d times at the root in the model", round, groups[i],
                env.model.episode_done[0][groups[i]]));
    expect_tree_links_up();
    check_tree();
  end
  report_links();
endtask

// Both ends of the link between the root and hub 1 are credit-blocked at once. Every flit from hub 1 to
// hub 4 is corrupted, so hub 1 cannot send the RELEASEs of the first set of groups down, stops taking
// messages from the root, and the root's RELEASEs to hub 1 wait for credit. The second set of groups
// completes at hub 1 and at the root's members, so each of its ARRIVEs needs a RELEASE that the root
// cannot send, and hub 1's ARRIVEs wait for credit too. Both ends must keep the link up with NULL flits
// for three times the idle-down time, and every episode must complete once the corruption ends.
task automatic test_link_both_credit_blocked();
  int down_groups[$];
  int up_groups[$];
  int released_before;
  int arrived_before;
  logic [31:0] root_replays_before, root_replays_after, mid_replays_before, mid_replays_after;
  boot_tree();
  start_snoop();
  enable_irqs();
  for (int h = 0; h < hub_count; h++) begin
    env.reg_write(h, REG_RETRY_LIMIT, 255);
    env.reg_write(h, REG_IDLE_DOWN, (h == 4) ? 16'hffff : CREDIT_IDLE_DOWN);
  end
  credit_groups(down_groups, 24, 5'b10011, 5'b10001, 4'h7);
  credit_groups(up_groups, 24, 5'b00011, 5'b00011, 4'h8);
  foreach (down_groups[i]) spawn_group(down_groups[i], 1, 10);
  foreach (up_groups[i]) spawn_group(up_groups[i], 1, 10);
  wait_workers();

  for (int round = 0; round < 2; round++) begin
    clear_snoop_counts();
    u_tree.corrupt_ab[LINK_HUB1_HUB4] = 1;
    arrive_groups(down_groups, 4);
    arrive_groups(down_groups, 0);
    env.wait_cycles(600);
    arrive_groups(up_groups, 0);
    env.wait_cycles(100);
    arrive_groups(up_groups, 1);
    env.wait_cycles(400);
    released_before = snoop_new[2];
    arrived_before = snoop_new[1];
    env.reg_read(0, env.link_reg(0, REG_LINK_REPLAYS), root_replays_before);
    env.reg_read(1, env.link_reg(PORT_PARENT, REG_LINK_REPLAYS), mid_replays_before);
    env.wait_cycles(CREDIT_HOLD);
    env.reg_read(0, env.link_reg(0, REG_LINK_REPLAYS), root_replays_after);
    env.reg_read(1, env.link_reg(PORT_PARENT, REG_LINK_REPLAYS), mid_replays_after);
    $display("round %0d: the root sent %0d RELEASEs to hub 1 (%0d during the hold), hub 1 sent %0d ARRIVEs up (%0d during the hold)",
             round, snoop_new[2], snoop_new[2] - released_before, snoop_new[1], snoop_new[1] - arrived_before);
    $display("round %0d: replays during the hold at root port 0 %0d, at hub 1 port 4 %0d", round,
             root_replays_after - root_replays_before, mid_replays_after - mid_replays_before);
    env.check(root_replays_after == root_replays_before, $sformatf(
              "round %0d: root port 0, whose RELEASEs wait only for credit, counted %0d replays in the hold", round,
              root_replays_after - root_replays_before));
    env.check(snoop_new[2] < down_groups.size() + up_groups.size() && snoop_new[2] == released_before, $sformatf(
              "round %0d: the root's RELEASEs to hub 1 were not held", round));
    env.check(snoop_new[1] < down_groups.size() + up_groups.size() && snoop_new[1] == arrived_before, $sformatf(
              "round %0d: hub 1's ARRIVEs to the root were not held", round));
    expect_tree_links_up();

    u_tree.corrupt_ab[LINK_HUB1_HUB4] = 0;
    wait_workers();
    foreach (down_groups[i])
      env.check(env.model.episode_done[4][down_groups[i]] == round + 2, $sformatf(
                "round %0d: group %0d released %0d times at hub 4 in the model", round, down_groups[i],
                env.model.episode_done[4][down_groups[i]]));
    expect_tree_links_up();
    check_tree();
  end
  report_links();
endtask
