// stated figures for a mid hub, last received beat of the last child ARRIVE to the first transmitted beat
// of the ARRIVE, worst case
localparam int MID_UP_WORST = 14;
localparam int MID_UP_WORST_FADD = 25;

// the hub's view of a group's state, without the model
task automatic peek_group(int g, output gstate_e state, output logic [EPOCH_W-1:0] epoch);
  logic [1:0] resp;
  logic [31:0] data;
  env.lite[0].write(REG_GCMD, {20'h0, 4'(CMD_READ), 8'(g)}, resp);
  env.reg_read(0, REG_GRD_STATE, data);
  state = gstate_e'(data[2:0]);
  env.reg_read(0, REG_GRD_CFG, data);
  epoch = data[22:20];
endtask

task automatic expect_links_up();
  for (int p = 0; p < FAR_PORTS; p++) begin
    link_state_e state;
    env.link_state(0, p, state);
    env.check(state == LINK_ACTIVE && far_status[p].state == LINK_ACTIVE, $sformatf(
              "port %0d: link %s, far end %s", p, state.name(), far_status[p].state.name()));
  end
  env.reg_expect(0, REG_FAULT, 32'h0, 32'h3f);
endtask

// An abort that waits in the release fan-out must leave alone a member counted in the re-armed episode.
// Group g has members a and b at this hub. Every flit to the far end of child port 0 is corrupted, so the
// port replays and acknowledges nothing. The RELEASEs of other groups fill its eight replay entries, and
// one more waits at the head of the fan-out. The deadline of g expires with a counted and b not arrived,
// and the abort's job queues behind that RELEASE with room left for the re-arm and b's arrival. b is
// refused, g is re-armed, and b is counted in the new episode while the abort is still queued, which the
// status of a shows. b must stay counted, must refuse a third arrival, and the next episode must hold
// exactly its operand and a's.
localparam int FANOUT_GROUPS = REPLAY_DEPTH + 1;

task automatic test_abort_fanout_rearm(op_e op);
  int g;
  int a = 3;
  int b = 4;
  int fillers[FANOUT_GROUPS];
  int reached = 0;
  int trials = 6;
  logic [TENANT_W-1:0] tenant = 4'h9;
  gcfg_t cfg;
  boot(1'b1);
  env.lag_window = 20000;
  env.reg_write(0, REG_PRESCALE, PRESCALE_MIN);
  g = pick_group();
  cfg = group_cfg((64'(1) << a) | (64'(1) << b), '0, 1'b1, op, tenant);
  cfg.timeout_sel = 2'd1;
  env.reg_write(0, REG_TIMEOUT0, TIMEOUT_MAX);
  env.configure(0, g, cfg);
  foreach (fillers[k]) begin
    fillers[k] = pick_group();
    env.configure(0, fillers[k], group_cfg(64'(1) << (16 + k), 4'b0001, 1'b1, OP_ADD, 4'h2));
  end

  for (int trial = 0; trial < trials; trial++) begin
    int unsigned whole_a = $urandom_range(1000, 1);
    int unsigned whole_b = $urandom_range(1000, 1);
    logic [DATA_W-1:0] operand_a = (op == OP_FADD) ? {$urandom, ddb_model::fp32_whole(whole_a)} : {$urandom, $urandom};
    logic [DATA_W-1:0] operand_b = (op == OP_FADD) ? {$urandom, ddb_model::fp32_whole(whole_b)} : {$urandom, $urandom};
    logic [DATA_W-1:0] expected;
    logic [EPOCH_W-1:0] old_epoch = env.model.grp[0][g].epoch;
    logic [EPOCH_W-1:0] epoch;
    member_status_t seen_a, seen_b;
    gstate_e state;
    logic [1:0] resp;
    int waited;
    int inbox_before = far_inbox[0].size();
    bit in_window;

    // the fillers wait for their local member, then all complete at once onto a port that takes nothing
    foreach (fillers[k]) send_arrive(0, fillers[k], {$urandom, $urandom});
    env.wait_cycles(300);
    corrupt_ab[0] = 1;
    foreach (fillers[k]) begin
      env.arrive(0, 16 + k, fillers[k], {$urandom, $urandom}, 1'b0, resp, 4'h2);
      env.check(resp == AXI_OKAY, $sformatf("trial %0d: filler member %0d refused", trial, 16 + k));
    end
    env.wait_cycles(20 + 10 * trial);

    // a is counted and the deadline runs out
    env.reg_write(0, REG_TIMEOUT0, 4 + trial);
    env.model.abort_tolerated[0][g] = 1'b1;
    env.arrive(0, a, g, operand_a, 1'b0, resp, tenant);
    env.check(resp == AXI_OKAY, $sformatf("trial %0d: member a refused", trial));
    waited = 0;
    do begin
      peek_group(g, state, epoch);
      waited++;
    end while (state != GS_ABORTED && waited < 400);
    env.check(state == GS_ABORTED, $sformatf("trial %0d: group %0d never timed out", trial, g));
    env.reg_write(0, REG_TIMEOUT0, TIMEOUT_MAX);
    env.model.abort_group(0, g, CAUSE_TIMEOUT, -1, env.cycle);
    env.model.abort_tolerated[0][g] = 1'b0;

    // b is refused by the aborted group, then counted after the re-arm
    env.arrive(0, b, g, {$urandom, $urandom}, 1'b0, resp, tenant);
    env.check(resp == AXI_SLVERR, $sformatf("trial %0d: b's arrival to the aborted group answered %0d", trial, resp));
    env.peek_status(0, b, seen_b);
    env.check(!seen_b.pending && seen_b.outcome == OUT_REF_ABORTED, $sformatf(
              "trial %0d: b after its refused arrival: %h", trial, seen_b));
    env.group_cmd(0, g, CMD_REARM);
    env.arrive(0, b, g, operand_b, 1'b0, resp, tenant);
    env.check(resp == AXI_OKAY, $sformatf("trial %0d: b's arrival after the re-arm answered %0d", trial, resp));
    env.peek_status(0, a, seen_a);
    in_window = seen_a.pending && seen_a.counted && seen_a.epoch == old_epoch;
    if (in_window) reached++;
    env.check(in_window || (!seen_a.pending && seen_a.outcome == OUT_ABORT_TIMEOUT), $sformatf(
              "trial %0d: a after the re-arm: %h", trial, seen_a));
    env.peek_status(0, b, seen_b);
    env.check(seen_b.pending && seen_b.counted && seen_b.epoch == old_epoch + 3'd1 && seen_b.sense == 1'b0,
              $sformatf("trial %0d: b counted in the re-armed episode: %h", trial, seen_b));
    env.arrive(0, b, g, {$urandom, $urandom}, 1'b0, resp, tenant);
    env.check(resp == AXI_SLVERR, $sformatf("trial %0d: b's third arrival answered %0d", trial, resp));

    // the port delivers again and the fan-out drains, the late abort included
    corrupt_ab[0] = 0;
    wait_inbox(0, inbox_before + FANOUT_GROUPS);
    env.wait_cycles(200);
    env.peek_status(0, a, seen_a);
    env.peek_status(0, b, seen_b);
    $display("trial %0d %s: a %s the re-armed count of b, then a %h and b %h", trial, op.name(),
             in_window ? "counted at" : "aborted before", seen_a, seen_b);
    env.read_status(0, a, seen_a);
    env.read_status(0, b, seen_b);
    env.check(seen_b.pending && seen_b.counted, $sformatf("trial %0d: the late abort touched b: %h", trial, seen_b));
    env.arrive(0, b, g, {$urandom, $urandom}, 1'b0, resp, tenant);
    env.check(resp == AXI_SLVERR, $sformatf("trial %0d: b's arrival after the drain answered %0d", trial, resp));
    env.check_group(0, g);

    // a completes the re-armed episode, which holds exactly a's and b's operands
    operand_a = (op == OP_FADD) ? {$urandom, ddb_model::fp32_whole(whole_a)} : {$urandom, $urandom};
    env.model.fadd_expected[0][g] = ddb_model::fp32_whole(whole_a + whole_b);
    expected = (op == OP_FADD) ? {32'h0, ddb_model::fp32_whole(whole_a + whole_b)} : operand_a + operand_b;
    env.arrive(0, a, g, operand_a, 1'b0, resp, tenant);
    env.check(resp == AXI_OKAY, $sformatf("trial %0d: a's arrival after the re-arm answered %0d", trial, resp));
    env.await_outcome(0, a, 1'b0);
    env.await_outcome(0, b, 1'b0);
    begin
      logic [DATA_W-1:0] result;
      env.read_result(0, b, result);
      env.check(result == expected, $sformatf("trial %0d: b's result %h, expected %h", trial, result, expected));
    end
    foreach (fillers[k]) env.await_outcome(0, 16 + k, 1'b0);
    for (int k = 0; k < FANOUT_GROUPS; k++) begin
      msg_t msg = far_inbox[0].pop_front();
      env.check(msg.ftype == FLIT_RELEASE, $sformatf("trial %0d: port 0 carried %s", trial, msg.ftype.name()));
    end
    env.check_group(0, g);
    expect_links_up();
  end
  $display("abort_fanout_rearm %s: the abort was still queued at the re-armed count in %0d of %0d trials", op.name(),
           reached, trials);
  env.check(reached > 0, "the abort never waited in the fan-out past the re-armed count");
  foreach (fillers[k]) env.check_group(0, fillers[k]);
  env.check_wakes(0);
endtask

// Four child ARRIVEs of one group reach the mid hub in the same cycle, after its local members. The ARRIVE
// sent up must carry the combined value, and it must leave within the stated worst case.
task automatic test_four_children_together();
  int groups[2];
  op_e ops[2] = '{OP_FADD, OP_ADD};
  int worst[2] = '{0, 0};
  int skew_worst = 0;
  int over_causes[2] = '{0, 0};
  int episodes = 40;
  int local_members[2][2] = '{'{5, 6}, '{7, 8}};
  boot(1'b1);
  foreach (groups[i]) begin
    groups[i] = pick_group();
    setup_group(groups[i], ops[i], (64'(1) << local_members[i][0]) | (64'(1) << local_members[i][1]), 4'hf, 1'b0,
                4'(3 + i));
  end

  for (int e = 0; e < episodes; e++) begin
    int i = e % 2;
    int g = groups[i];
    op_e op = ops[i];
    logic [EPOCH_W-1:0] epoch = env.model.grp[0][g].epoch;
    logic sense = env.model.grp[0][g].sense;
    int unsigned whole = 0;
    logic [DATA_W-1:0] sum = '0;
    logic [DATA_W-1:0] result;
    logic [DATA_W-1:0] child_operand[NUM_CHILDREN];
    logic [1:0] resp;
    longint last_rx = -1;
    longint first_rx = -1;
    int latency;
    int bound = (op == OP_FADD) ? MID_UP_WORST_FADD : MID_UP_WORST;

    up_tx_start[g] = -1;
    clear_child_rx(g);
    for (int k = 0; k < 2; k++) begin
      int unsigned part = $urandom_range(1000, 1);
      logic [DATA_W-1:0] operand = (op == OP_FADD) ? {$urandom, ddb_model::fp32_whole(part)} : {$urandom, $urandom};
      whole += part;
      sum += operand;
      env.arrive(0, local_members[i][k], g, operand, 1'(k), resp, env.model.grp[0][g].tenant);
      env.check(resp == AXI_OKAY, $sformatf("episode %0d: local member refused", e));
    end
    for (int p = 0; p < NUM_CHILDREN; p++) begin
      int unsigned part = $urandom_range(1000, 1);
      child_operand[p] = (op == OP_FADD) ? {32'h0, ddb_model::fp32_whole(part)} : {$urandom, $urandom};
      whole += part;
      sum += child_operand[p];
    end
    env.model.fadd_expected[0][g] = ddb_model::fp32_whole(whole);
    repeat ($urandom_range(40, 16)) @(posedge clk);

    // all four in one cycle
    @(negedge clk);
    for (int p = 0; p < NUM_CHILDREN; p++) send_arrive(p, g, child_operand[p]);
    expect_message(PORT_PARENT, FLIT_ARRIVE, g, epoch, sense, (op == OP_FADD) ? {32'h0, ddb_model::fp32_whole(whole)} : sum);
    for (int p = 0; p < NUM_CHILDREN; p++) begin
      env.check(child_rx_end[p][g] >= 0, $sformatf("episode %0d: no ARRIVE seen on port %0d", e, p));
      if (child_rx_end[p][g] > last_rx) last_rx = child_rx_end[p][g];
      if (first_rx < 0 || child_rx_end[p][g] < first_rx) first_rx = child_rx_end[p][g];
    end
    latency = int'(up_tx_start[g] - last_rx);
    if (latency > worst[i]) worst[i] = latency;
    if (int'(last_rx - first_rx) > skew_worst) skew_worst = int'(last_rx - first_rx);
    // the causes that the pins show: three events of the group ahead, and a NULL on the parent port
    begin
      int composed = up_bound(op) + queued_wait(op, NUM_CHILDREN - 1);
      if (null_end[PORT_PARENT] == up_tx_start[g] - 1) composed += NULL_HOLD;
      if (latency > composed) begin
        over_causes[i]++;
        $display("episode %0d %s: %0d cycles, %0d from the causes seen at the pins", e, op.name(), latency, composed);
      end
    end
    env.check(latency > 0 && latency <= bound, $sformatf(
              "episode %0d %s: ARRIVE up %0d cycles after the last child ARRIVE, stated worst case %0d", e, op.name(),
              latency, bound));

    // the release comes down to every child and the local members
    repeat ($urandom_range(30, 0)) @(posedge clk);
    send_release(g, local_members[i][0], result);
    for (int p = 0; p < NUM_CHILDREN; p++) expect_message(p, FLIT_RELEASE, g, epoch, sense, result);
    for (int k = 0; k < 2; k++) env.await_outcome(0, local_members[i][k], 1'(k));
  end
  $display("four_children_together: worst %0d cycles for FADD (stated worst %0d) and %0d for ADD (stated worst %0d), last beats up to %0d cycles apart",
           worst[0], MID_UP_WORST_FADD, worst[1], MID_UP_WORST, skew_worst);
  $display("four_children_together: %0d FADD and %0d ADD episodes over the figure of the causes seen at the pins",
           over_causes[0], over_causes[1]);
  foreach (groups[i]) env.check_group(0, groups[i]);
  expect_links_up();
  env.check_wakes(0);
endtask
