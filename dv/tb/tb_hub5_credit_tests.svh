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

// credit waits next to a link that fails because its PHY stops taking beats

localparam int CREDIT_WAIT_GROUPS = 62;
localparam logic [TENANT_W-1:0] CREDIT_WAIT_TENANT = 4'h5;

// link-down bound of a port at the reset timers, (REG_RETRY_LIMIT + 1) x (REG_REPLAY_TIMER + 1)
localparam int RESET_LINK_BOUND = (int'(RETRY_LIMIT_RESET) + 1) * (int'(REPLAY_TIMER_RESET) + 1);

// Longest stretch without a new sequenced flit on a snooped pin, ended by a flit, and the flits sent before
// it. Both count from the start of the watch.
int gap_longest;
int gap_sent_before;
int gap_sent;
bit gap_stop;

task automatic watch_gap(int pin, int limit);
  longint start = env.cycle;
  longint last = env.cycle;
  int base = snoop_new[pin];
  gap_longest = 0;
  gap_sent_before = 0;
  gap_sent = 0;
  gap_stop = 0;
  while (!gap_stop && env.cycle - start < limit) begin
    @(posedge clk);
    if (snoop_new[pin] - base == gap_sent) continue;
    if (int'(env.cycle - last) > gap_longest) begin
      gap_longest = int'(env.cycle - last);
      gap_sent_before = gap_sent;
    end
    gap_sent = snoop_new[pin] - base;
    last = env.cycle;
  end
endtask

function automatic int parent_of(int h);
  for (int l = 0; l < NUM_LINKS; l++) if (primary_link(l) && LINK_CHILD[l] == h) return LINK_PARENT[l];
  return -1;
endfunction

function automatic int parent_port_of(int h);
  for (int l = 0; l < NUM_LINKS; l++) if (primary_link(l) && LINK_CHILD[l] == h) return LINK_PARENT_PORT[l];
  return -1;
endfunction

// a group with fixed members over a subtree, rooted at its top hub
function automatic void plan_group(int g, logic [NUM_HUBS-1:0] hubs, logic [NUM_MEMBERS-1:0] members[NUM_HUBS]);
  used_groups[g] = 1;
  tree_groups.push_back(g);
  tree_hubs[g] = hubs;
  for (int h = 0; h < hub_count; h++) begin
    tree_members[g][h] = hubs[h] ? members[h] : '0;
    used_members[h] |= tree_members[g][h];
  end
endfunction

// the planned groups written and enabled at every hub, the hubs in parallel
task automatic configure_planned(int groups[$], op_e op, logic [TENANT_W-1:0] tenant);
  int busy = hub_count;
  for (int h = 0; h < hub_count; h++) begin
    automatic int hub = h;
    fork
      begin
        foreach (groups[i]) begin
          int g = groups[i];
          int parent = parent_of(hub);
          gcfg_t cfg = '0;
          if (!tree_hubs[g][hub]) continue;
          cfg.member_mask = tree_members[g][hub];
          cfg.child_mask = child_mask_of(hub, tree_hubs[g]);
          cfg.root = (parent < 0) || !tree_hubs[g][parent];
          cfg.op = op;
          cfg.tenant = tenant;
          env.configure(hub, g, cfg);
        end
        busy--;
      end
    join_none
  end
  while (busy > 0) @(posedge clk);
endtask

task automatic submit_arrival(int h, int m, int g, logic [DATA_W-1:0] operand, bit waiting,
                              ref ddb_axi_req reqs[$]);
  ddb_axi_req req = env.make_write(m, (waiting ? ADDR_WAIT : ADDR_ARRIVE) + 16'(8 * g), operand,
                                   env.model.grp[h][g].tenant);
  env.axi[h].submit(req);
  reqs.push_back(req);
endtask

task automatic await_requests(ddb_axi_req reqs[$], string what, int limit = 20000);
  longint start = env.cycle;
  int open = 0;
  foreach (reqs[i]) while (!reqs[i].done && env.cycle - start < limit) @(posedge clk);
  foreach (reqs[i]) open += !reqs[i].done;
  env.check(open == 0, $sformatf("%s: %0d of %0d arrivals without a B response after %0d cycles", what, open,
                                 reqs.size(), limit));
endtask

// Polls both ends of two links until the failing one has left ACTIVE at both ends. The healthy one must
// stay ACTIVE meanwhile, and the test ends at once when it does not, because the model cannot follow.
task automatic await_failing_link(int failing, int healthy, longint since, int limit);
  bit lost[2] = '{0, 0};
  int hub[2][2] = '{'{LINK_PARENT[failing], LINK_CHILD[failing]}, '{LINK_PARENT[healthy], LINK_CHILD[healthy]}};
  int port[2][2] = '{'{LINK_PARENT_PORT[failing], LINK_CHILD_PORT[failing]},
                     '{LINK_PARENT_PORT[healthy], LINK_CHILD_PORT[healthy]}};
  while (!(lost[0] && lost[1]) && env.cycle - since < limit) begin
    link_state_e state;
    for (int e = 0; e < 2; e++) begin
      env.link_state(hub[1][e], port[1][e], state);
      if (state == LINK_ACTIVE) continue;
      env.fail($sformatf("link %0d: hub %0d port %0d is %s %0d cycles after the stall, before link %0d went down",
                         healthy, hub[1][e], port[1][e], state.name(), env.cycle - since, failing));
      env.finish();
    end
    for (int e = 0; e < 2; e++) begin
      if (lost[e]) continue;
      env.link_state(hub[0][e], port[0][e], state);
      if (state == LINK_ACTIVE) continue;
      lost[e] = 1;
      $display("link %0d: hub %0d port %0d seen %s %0d cycles after the stall", failing, hub[0][e], port[0][e],
               state.name(), env.cycle - since);
    end
  end
  env.check(lost[0] && lost[1], $sformatf("link %0d still ACTIVE at one end %0d cycles after the stall", failing,
                                          limit));
endtask

// the status of each member of the requests once it is no longer pending, read without the model
task automatic peek_settled(int h, ddb_axi_req reqs[$], ref member_status_t seen[$]);
  foreach (reqs[i]) begin
    member_status_t status;
    int polls = 0;
    do begin
      env.peek_status(h, reqs[i].member, status);
      polls++;
    end while (status.pending && polls < 50);
    env.check(!status.pending, $sformatf("hub %0d member %0d: still pending after %0d status reads", h,
                                         reqs[i].member, polls));
    seen.push_back(status);
  end
endtask

// The hub's outcome of each deferred arrival at hub h, applied to the model around the loss of link
// (lost_hub, lost_port). An arrival counted and released is decided first. One counted and then aborted
// is decided with the link above h cut, so that its ARRIVE completes nothing there, and the loss then
// aborts it. A refused one is decided after the loss, against the aborted group.
task automatic resolve_deferred(int h, ddb_axi_req reqs[$], member_status_t seen[$], int lost_hub, int lost_port,
                                bit release_allowed);
  int parent = parent_of(h);
  int port = parent_port_of(h);
  bit was_cut = env.model.cut[parent][port];
  int counts[4] = '{0, 0, 0, 0};
  outcome_e reason;
  foreach (reqs[i]) begin
    if (seen[i].outcome != OUT_RELEASED) continue;
    env.check(release_allowed, $sformatf("hub %0d member %0d: released, which needs the failing link", h,
                                         reqs[i].member));
    env.check(env.model.decide(h, reqs[i].member, env.cycle, reason) == ddb_model::ARR_COUNTED, $sformatf(
              "hub %0d member %0d: released by the hub, refused by the model", h, reqs[i].member));
    counts[0]++;
  end
  env.model.cut[parent][port] = 1'b1;
  foreach (reqs[i]) begin
    if (seen[i].outcome != OUT_ABORT_REMOTE) continue;
    env.check(env.model.decide(h, reqs[i].member, env.cycle, reason) == ddb_model::ARR_COUNTED, $sformatf(
              "hub %0d member %0d: counted by the hub, refused by the model", h, reqs[i].member));
    counts[1]++;
  end
  env.model.cut[parent][port] = was_cut;
  env.model.link_down(lost_hub, lost_port, env.cycle);
  foreach (reqs[i]) begin
    int m = reqs[i].member;
    bit counted = seen[i].outcome inside {OUT_RELEASED, OUT_ABORT_REMOTE};
    case (seen[i].outcome)
      OUT_RELEASED, OUT_ABORT_REMOTE: ;
      OUT_REF_MARKED: begin
        env.model.refuse(h, m, OUT_REF_MARKED, env.cycle);
        counts[2]++;
      end
      OUT_REF_ABORTED: begin
        void'(env.model.decide(h, m, env.cycle, reason));
        env.check(reason == OUT_REF_ABORTED, $sformatf("hub %0d member %0d: refused as ABORTED, model %s", h, m,
                                                       reason.name()));
        counts[3]++;
      end
      default: env.fail($sformatf("hub %0d member %0d: outcome %s", h, m, seen[i].outcome.name()));
    endcase
    env.check(reqs[i].bresp == (counted ? AXI_OKAY : AXI_SLVERR), $sformatf(
              "hub %0d member %0d: BRESP %0d with outcome %s", h, m, reqs[i].bresp, seen[i].outcome.name()));
    // the peek cleared the wake line
    env.model.mem[h][m].wake = 0;
    env.wake_unknown[h][m] = 0;
    env.clear_cycle[h][m] = env.cycle;
  end
  $display("hub %0d: %0d members released, %0d aborted, %0d refused as marked, %0d refused as aborted", h,
           counts[0], counts[1], counts[2], counts[3]);
endtask

// member m of hub h released on group g with the given result
task automatic expect_released(int h, int m, int g, logic [DATA_W-1:0] value, string who);
  member_status_t status;
  logic [DATA_W-1:0] result;
  env.read_status(h, m, status);
  env.read_result(h, m, result);
  env.check(status.outcome == OUT_RELEASED && result == value, $sformatf(
            "group %0d at %s: %s with %h, expected RELEASED with %h", g, who, status.outcome.name(), result, value));
endtask

task automatic read_outcomes(int h, ddb_axi_req reqs[$], bit woken);
  foreach (reqs[i]) begin
    member_status_t status;
    logic [DATA_W-1:0] result;
    if (woken) env.await_outcome(h, reqs[i].member, 1'b1);
    else begin
      env.read_status(h, reqs[i].member, status);
      env.read_result(h, reqs[i].member, result);
    end
  end
endtask

// every primary link ACTIVE at both ends, except the lost one, which is not ACTIVE at either
task automatic expect_links_but(int lost, string why);
  for (int l = 0; l < NUM_LINKS; l++) begin
    link_state_e parent_state, child_state;
    if (!primary_link(l)) continue;
    env.link_state(LINK_PARENT[l], LINK_PARENT_PORT[l], parent_state);
    env.link_state(LINK_CHILD[l], LINK_CHILD_PORT[l], child_state);
    if (l == lost)
      env.check(parent_state != LINK_ACTIVE && child_state != LINK_ACTIVE, $sformatf("link %0d: ACTIVE again %s", l,
                                                                                     why));
    else
      env.check(parent_state == LINK_ACTIVE && child_state == LINK_ACTIVE, $sformatf(
                "link %0d: %s at hub %0d, %s at hub %0d", l, parent_state.name(), LINK_PARENT[l], child_state.name(),
                LINK_CHILD[l]));
  end
endtask

// REG_FAULT bits 0 to 9 of every hub against the model; the route bits are not modelled
task automatic expect_model_faults();
  for (int h = 0; h < hub_count; h++) begin
    logic [31:0] fault;
    env.reg_read(h, REG_FAULT, fault);
    env.check((fault & 32'h33f) == 32'(env.model.fault[h]), $sformatf("hub %0d: REG_FAULT %03h, expected %03h in %03h", h,
                                                                      fault, env.model.fault[h], 32'h33f));
  end
endtask

// R = hub 0, A = hub 1 on its port 0, B = hub 2 on its port 1. Groups 0 to 61 run over all three with
// member g at A and B, and group 62 over R and A with member 0 at R and 62 at A. R's PHY on port 1 stops
// taking beats while A's ARRIVEs complete groups at R, so R's RELEASEs to B fill port 1, R grants no more
// child events and A's ARRIVEs wait for credit. REG_REPLAY_TIMER is 200 at R and 96 elsewhere, so A's credit
// wait outlasts A's own link-down bound. Only the link between R and B may go down.
task automatic test_credit_wait_unequal_timers();
  int groups[$];
  int side = CREDIT_WAIT_GROUPS;
  logic [NUM_MEMBERS-1:0] members[NUM_HUBS];
  ddb_axi_req b_reqs[$];
  ddb_axi_req a_reqs[$];
  ddb_axi_req side_reqs[$];
  member_status_t seen[$];
  logic [31:0] replays_a_before, replays_a_after, replays_r_before, replays_r_after;
  logic [1:0] resp;
  longint stalled;
  boot_tree();
  start_snoop();
  enable_irqs();
  for (int h = 0; h < 3; h++) begin
    env.reg_write(h, REG_REPLAY_TIMER, (h == 0) ? 200 : 96);
    env.reg_write(h, REG_RETRY_LIMIT, 4);
    env.reg_write(h, REG_KEEPALIVE, 128);
    env.reg_write(h, REG_IDLE_DOWN, 1024);
  end

  for (int g = 0; g < CREDIT_WAIT_GROUPS; g++) begin
    members = '{default: '0};
    members[1][g] = 1'b1;
    members[2][g] = 1'b1;
    plan_group(g, 5'b00111, members);
    groups.push_back(g);
  end
  members = '{default: '0};
  members[0][0] = 1'b1;
  members[1][side] = 1'b1;
  plan_group(side, 5'b00011, members);
  groups.push_back(side);
  configure_planned(groups, OP_ADD, CREDIT_WAIT_TENANT);

  // B's part of every group, and A's of group 62
  for (int g = 0; g < CREDIT_WAIT_GROUPS; g++) submit_arrival(2, g, g, {$urandom, $urandom}, 1'b1, b_reqs);
  submit_arrival(1, side, side, 64'd77, 1'b0, side_reqs);
  await_requests(b_reqs, "B");
  await_requests(side_reqs, "A, group 62");
  env.wait_cycles(200);
  env.check_group(0, 0);
  env.check_group(0, CREDIT_WAIT_GROUPS - 1);
  env.check_group(0, side);
  env.reg_read(1, env.link_reg(PORT_PARENT, REG_LINK_REPLAYS), replays_a_before);
  env.reg_read(0, env.link_reg(0, REG_LINK_REPLAYS), replays_r_before);

  // R's port 1 stops taking beats, then A's members arrive back to back
  for (int g = 0; g < CREDIT_WAIT_GROUPS; g++) begin
    tolerate_aborts(g, 1'b1);
    env.defer[1][g] = 1'b1;
  end
  env.model.cut[0][1] = 1'b1;
  @(negedge clk);
  u_tree.stall_a[LINK_ROOT_HUB2] = 1'b1;
  stalled = env.cycle;
  fork
    watch_gap(1, 20000);
  join_none
  env.axi[1].quiet_timing();
  for (int g = 0; g < CREDIT_WAIT_GROUPS; g++) submit_arrival(1, g, g, {$urandom, $urandom}, 1'b1, a_reqs);

  await_failing_link(LINK_ROOT_HUB2, LINK_ROOT_HUB1, stalled, 4000);
  wait_sweep_done(0);
  wait_sweep_done(2);
  await_requests(a_reqs, "A");
  peek_settled(1, a_reqs, seen);
  gap_stop = 1;
  $display("A sent %0d ARRIVEs after the stall, and none for %0d cycles after the first %0d", gap_sent,
           gap_longest, gap_sent_before);
  env.check(gap_longest > RESET_LINK_BOUND && gap_sent_before < CREDIT_WAIT_GROUPS, $sformatf(
            "A's ARRIVEs waited for credit %0d cycles at most, not beyond the link-down bound of %0d",
            gap_longest, RESET_LINK_BOUND));

  resolve_deferred(1, a_reqs, seen, 0, 1, 1'b1);
  for (int g = 0; g < CREDIT_WAIT_GROUPS; g++) begin
    tolerate_aborts(g, 1'b0);
    env.defer[1][g] = 1'b0;
  end
  env.deferred.delete();
  fork
    read_outcomes(1, a_reqs, 1'b0);
    read_outcomes(2, b_reqs, 1'b1);
  join

  // group 62 completes at R's member
  env.arrive(0, 0, side, 64'd5, 1'b1, resp, CREDIT_WAIT_TENANT);
  env.check(resp == AXI_OKAY, $sformatf("R's member 0 refused on group %0d", side));
  env.wait_wake(0, 0);
  expect_released(0, 0, side, 64'd82, "R's member 0");
  env.await_outcome(1, side, 1'b0);
  expect_released(1, side, side, 64'd82, $sformatf("A's member %0d", side));

  // only the link between R and B is lost
  env.reg_read(1, env.link_reg(PORT_PARENT, REG_LINK_REPLAYS), replays_a_after);
  env.reg_read(0, env.link_reg(0, REG_LINK_REPLAYS), replays_r_after);
  $display("replays of the link between R and A: %0d at A, %0d at R", replays_a_after - replays_a_before,
           replays_r_after - replays_r_before);
  env.check(replays_a_after == replays_a_before, $sformatf("A's port 4 counted %0d replays while it waited for credit",
                                                           replays_a_after - replays_a_before));
  env.check(replays_r_after == replays_r_before, $sformatf("R's port 0 counted %0d replays",
                                                           replays_r_after - replays_r_before));
  expect_model_faults();
  expect_links_but(LINK_ROOT_HUB2, "with R's PHY still stalled");
  check_tree();
endtask

// L = hub 4 under M = hub 1 under R = hub 0. Each of 62 groups over the three has one member at L only, so
// L's ARRIVE completes it at M and needs room on M's parent route. M's PHY on port 4 stops taking beats, so
// that route fills, M grants no more child events and L's ARRIVEs wait for credit. REG_REPLAY_TIMER is 300 at
// M and at its reset value elsewhere. A group rooted at M over its link to L, with one member at each, must
// complete normally once M's parent link is down, and only that link may go down.
task automatic test_credit_wait_mid_hub();
  int groups[$];
  int local_group;
  int mid_member = 0;
  int leaf_member = CREDIT_WAIT_GROUPS;
  logic [DATA_W-1:0] mid_operand = {$urandom, $urandom};
  logic [DATA_W-1:0] leaf_operand = {$urandom, $urandom};
  logic [NUM_MEMBERS-1:0] members[NUM_HUBS];
  ddb_axi_req leaf_reqs[$];
  ddb_axi_req mid_reqs[$];
  member_status_t seen[$];
  logic [31:0] replays_l_before, replays_l_after, replays_m_before, replays_m_after;
  logic [1:0] resp;
  longint stalled;
  boot_tree();
  start_snoop();
  enable_irqs();
  env.reg_write(1, REG_REPLAY_TIMER, 300);

  for (int k = 0; k < CREDIT_WAIT_GROUPS; k++) begin
    int g = pick_group();
    members = '{default: '0};
    members[4][k] = 1'b1;
    plan_group(g, 5'b10011, members);
    groups.push_back(g);
  end
  local_group = pick_group();
  members = '{default: '0};
  members[1][mid_member] = 1'b1;
  members[4][leaf_member] = 1'b1;
  plan_group(local_group, 5'b10010, members);
  begin
    int all[$] = groups;
    all.push_back(local_group);
    configure_planned(all, OP_ADD, CREDIT_WAIT_TENANT);
  end
  env.reg_read(4, env.link_reg(PORT_PARENT, REG_LINK_REPLAYS), replays_l_before);
  env.reg_read(1, env.link_reg(0, REG_LINK_REPLAYS), replays_m_before);

  // M's parent port stops taking beats, then L's members arrive back to back and M's member of its own group
  foreach (groups[k]) env.defer[4][groups[k]] = 1'b1;
  env.model.cut[0][0] = 1'b1;
  @(negedge clk);
  u_tree.stall_b[LINK_ROOT_HUB1] = 1'b1;
  stalled = env.cycle;
  fork
    watch_gap(0, 20000);
  join_none
  env.axi[4].quiet_timing();
  foreach (groups[k]) submit_arrival(4, k, groups[k], {$urandom, $urandom}, 1'b1, leaf_reqs);
  submit_arrival(1, mid_member, local_group, mid_operand, 1'b0, mid_reqs);

  await_failing_link(LINK_ROOT_HUB1, LINK_HUB1_HUB4, stalled, 4000);
  wait_sweep_done(0);
  wait_sweep_done(1);
  await_requests(leaf_reqs, "L");
  await_requests(mid_reqs, "M");
  peek_settled(4, leaf_reqs, seen);
  gap_stop = 1;
  $display("L sent %0d ARRIVEs after the stall, and none for %0d cycles after the first %0d", gap_sent,
           gap_longest, gap_sent_before);
  env.check(gap_longest > RESET_LINK_BOUND && gap_sent_before < CREDIT_WAIT_GROUPS, $sformatf(
            "L's ARRIVEs waited for credit %0d cycles at most, not beyond the link-down bound of %0d",
            gap_longest, RESET_LINK_BOUND));

  resolve_deferred(4, leaf_reqs, seen, 0, 0, 1'b0);
  foreach (groups[k]) env.defer[4][groups[k]] = 1'b0;
  env.deferred.delete();
  read_outcomes(4, leaf_reqs, 1'b0);

  // M's own group completes over the link to L
  env.arrive(4, leaf_member, local_group, leaf_operand, 1'b1, resp, CREDIT_WAIT_TENANT);
  env.check(resp == AXI_OKAY, $sformatf("L's member %0d refused on group %0d", leaf_member, local_group));
  env.wait_wake(4, leaf_member);
  expect_released(4, leaf_member, local_group, mid_operand + leaf_operand, $sformatf("L's member %0d", leaf_member));
  env.await_outcome(1, mid_member, 1'b0);
  expect_released(1, mid_member, local_group, mid_operand + leaf_operand, $sformatf("M's member %0d", mid_member));

  // only M's parent link is lost
  env.reg_read(4, env.link_reg(PORT_PARENT, REG_LINK_REPLAYS), replays_l_after);
  env.reg_read(1, env.link_reg(0, REG_LINK_REPLAYS), replays_m_after);
  $display("replays of the link between M and L: %0d at L, %0d at M", replays_l_after - replays_l_before,
           replays_m_after - replays_m_before);
  env.check(replays_l_after == replays_l_before, $sformatf("L's port 4 counted %0d replays while it waited for credit",
                                                           replays_l_after - replays_l_before));
  env.check(replays_m_after == replays_m_before, $sformatf("M's port 0 counted %0d replays",
                                                           replays_m_after - replays_m_before));
  expect_model_faults();
  expect_links_but(LINK_ROOT_HUB1, "with M's PHY still stalled");
  check_tree();
endtask
