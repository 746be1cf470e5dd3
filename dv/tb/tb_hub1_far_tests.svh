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

// the RELEASEs that fill the eight replay entries of child port 0, and one more at the head of the fan-out
localparam int FANOUT_GROUPS = REPLAY_DEPTH + 1;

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

// cycles from the REG_GCMD write of a refused quiesce to its B response
localparam int QUIESCE_ANSWER_BOUND = 100;

// Four non-root groups wait for a parent that never answers, and their quiesces take the four places. The
// quiesce of a fifth group is refused at once, and the clearing write to REG_FAULT and the retrain of the
// parent port written behind it are executed. The sweep aborts the four with cause LINK, their quiesces
// drain, and the fifth group is quiesced once REG_STATUS bit 4 reads 0.
task automatic test_quiesce_fifth_refused();
  int pool[$];
  int groups[4];
  int members[4];
  int g_fifth;
  int g_stray;
  logic [EPOCH_W-1:0] fifth_epoch;
  logic [11:0] expected_fault;
  logic [31:0] status;
  logic [1:0] resp;
  logic [1:0] fifth_resp;
  logic [1:0] fault_resp;
  logic [1:0] retrain_resp;
  longint written;
  longint fifth_at = -1;
  longint retrain_at = -1;
  bit three_set = 0;
  bit ok;
  int waited;
  msg_t msg;
  boot(1'b0, FAR_PORTS'(1 << PORT_PARENT) | FAR_PORTS'(1));
  env.reg_expect(0, REG_STATUS, 32'h1, 32'h1f);

  // four groups of one waiting member each, whose ARRIVEs go up and stay unanswered
  for (int m = 0; m < NUM_MEMBERS; m++) pool.push_back(m);
  pool.shuffle();
  foreach (groups[k]) begin
    logic [DATA_W-1:0] operand = {$urandom, $urandom};
    logic [EPOCH_W-1:0] epoch;
    logic sense;
    members[k] = pool[k];
    groups[k] = pick_group();
    setup_group(groups[k], OP_ADD, NUM_MEMBERS'(1) << members[k], 4'h0, 1'b0, 4'h0);
    epoch = env.model.grp[0][groups[k]].epoch;
    sense = env.model.grp[0][groups[k]].sense;
    env.arrive(0, members[k], groups[k], operand, 1'b1, resp, 4'h0);
    env.check(resp == AXI_OKAY, $sformatf("group %0d: arrival of member %0d refused", groups[k], members[k]));
    expect_message(PORT_PARENT, FLIT_ARRIVE, groups[k], epoch, sense, operand);
    env.check(env.model.grp[0][groups[k]].complete, $sformatf("group %0d: not complete in the model", groups[k]));
  end

  // a RELEASE from a child port is a protocol error
  env.reg_write(0, REG_IRQ_EN, 32'(1) << FAULT_PROTOCOL);
  env.check(env.lite_vif[0].irq === 1'b0, "irq_o high before any fault");
  g_stray = groups[$urandom_range(3, 0)];
  msg = '0;
  msg.ftype = FLIT_RELEASE;
  msg.group = FLIT_GROUP_W'(g_stray);
  msg.epoch = env.model.grp[0][g_stray].epoch;
  msg.sense = env.model.grp[0][g_stray].sense;
  msg.operand = {$urandom, $urandom};
  far_outbox[0].push_back(msg);
  env.model.protocol_error(0);
  waited = 0;
  while (env.lite_vif[0].irq !== 1'b1 && waited < 500) begin
    @(posedge clk);
    waited++;
  end
  env.check(env.lite_vif[0].irq === 1'b1, "irq_o low 500 cycles after a RELEASE on child port 0");
  env.reg_expect(0, REG_PROTO_COUNT, env.model.proto_count[0]);
  env.reg_expect(0, REG_FAULT, 32'(env.model.fault[0]), 32'hfff);

  // the four quiesces wait for their releases
  foreach (groups[k]) begin
    env.lite[0].write(REG_GCMD, {20'h0, 4'(CMD_QUIESCE), 8'(groups[k])}, resp);
    ok = env.model.command(0, groups[k], CMD_QUIESCE, '0, env.cycle);
    env.check(ok && resp == AXI_OKAY, $sformatf("quiesce of group %0d answered %0d", groups[k], resp));
    env.read_quiesce_status(0, status);
    env.check(status[3] && status[4] == (k == 3), $sformatf("REG_STATUS %08h after %0d quiesces", status, k + 1));
  end
  foreach (groups[k]) env.check_group(0, groups[k]);

  g_fifth = pick_group();
  setup_group(g_fifth, OP_ADD, '0, 4'b0001, 1'b1, 4'h0);
  fifth_epoch = env.model.grp[0][g_fifth].epoch;

  // the fifth quiesce, the clearing write and the retrain, back to back
  foreach (groups[k]) env.model.abort_tolerated[0][groups[k]] = 1'b1;
  written = env.cycle;
  fork
    begin
      env.lite[0].write(REG_GCMD, {20'h0, 4'(CMD_QUIESCE), 8'(g_fifth)}, fifth_resp);
      fifth_at = env.cycle;
      env.lite[0].write(REG_FAULT, 32'(1) << FAULT_PROTOCOL, fault_resp);
      env.lite[0].write(env.link_reg(PORT_PARENT, REG_LINK_CTRL), 32'h3, retrain_resp);
      retrain_at = env.cycle;
    end
  join_none
  while (fifth_at < 0 && env.cycle - written < QUIESCE_ANSWER_BOUND) @(posedge clk);
  if (fifth_at < 0) begin
    env.fail($sformatf("the fifth quiesce got no B response within %0d cycles", QUIESCE_ANSWER_BOUND));
    return;
  end
  ok = env.model.command(0, g_fifth, CMD_QUIESCE, '0, env.cycle);
  env.check(!ok && fifth_resp == AXI_SLVERR, $sformatf("the fifth quiesce answered %0d after %0d cycles, model %s",
                                                       fifth_resp, fifth_at - written, ok ? "accepts" : "refuses"));
  $display("quiesce_fifth_refused: fifth quiesce answered %0d in %0d cycles", fifth_resp, fifth_at - written);
  while (retrain_at < 0 && env.cycle - fifth_at < 200) @(posedge clk);
  env.check(retrain_at >= 0, "the writes behind the fifth quiesce were not answered within 200 cycles");
  if (retrain_at < 0) return;
  env.check(fault_resp == AXI_OKAY && retrain_resp == AXI_OKAY, $sformatf(
            "REG_FAULT write answered %0d, REG_LINK_CTRL write %0d", fault_resp, retrain_resp));
  env.check(env.lite_vif[0].irq === 1'b0, "irq_o still high after REG_FAULT bit 9 was cleared");
  env.model.fault[0][FAULT_PROTOCOL] = 1'b0;
  env.model.link_down(1, 0, env.cycle);
  foreach (groups[k]) begin
    env.model.abort_tolerated[0][groups[k]] = 1'b0;
    env.check(env.model.mem[0][members[k]].outcome == OUT_ABORT_LINK && env.model.grp[0][groups[k]].state ==
              GS_QUIESCING, $sformatf("group %0d: the model did not abort it for the link", groups[k]));
  end
  env.check_group(0, g_fifth);

  // the sweep aborts the four waiting groups and their quiesces drain
  do begin
    env.read_quiesce_status(0, status);
    if (!status[4] && status[3]) three_set = 1;
  end while (status[4] && env.cycle - retrain_at < 4000);
  env.check(!status[4], "REG_STATUS bit 4 still set 4000 cycles after the retrain");
  $display("quiesce_fifth_refused: bit 4 read 0 %0d cycles after the retrain, %s", env.cycle - retrain_at,
           three_set ? "with bit 3 still set" : "together with bit 3");
  foreach (members[k]) env.await_outcome(0, members[k], 1'b1);

  // a place is free, so the fifth group is quiesced and its ABORT goes down
  env.lite[0].write(REG_GCMD, {20'h0, 4'(CMD_QUIESCE), 8'(g_fifth)}, resp);
  ok = env.model.command(0, g_fifth, CMD_QUIESCE, '0, env.cycle);
  env.check(ok && resp == AXI_OKAY, $sformatf("quiesce of the fifth group answered %0d after bit 4 cleared", resp));
  wait_inbox(0, 1, 2000);
  if (far_inbox[0].size() > 0) begin
    msg = far_inbox[0].pop_front();
    env.check(msg.ftype == FLIT_ABORT && int'(msg.group) == g_fifth && msg.epoch == fifth_epoch, $sformatf(
              "port 0: %s group %0d epoch %0d, expected ABORT group %0d epoch %0d", msg.ftype.name(), msg.group,
              msg.epoch, g_fifth, fifth_epoch));
  end
  env.wait_drain(0);

  // every group QUIESCED, the parent port back up, and nothing more sent
  foreach (groups[k]) begin
    env.check(env.model.grp[0][groups[k]].state == GS_QUIESCED && env.model.grp[0][groups[k]].cause == CAUSE_LINK,
              $sformatf("group %0d: not QUIESCED with cause LINK in the model", groups[k]));
    env.check_group(0, groups[k]);
  end
  env.check(env.model.grp[0][g_fifth].state == GS_QUIESCED && env.model.grp[0][g_fifth].cause == CAUSE_RECONFIG,
            "the fifth group is not QUIESCED with cause RECONFIG in the model");
  env.check_group(0, g_fifth);
  env.wait_link(0, PORT_PARENT, LINK_ACTIVE);
  env.check(far_status[PORT_PARENT].state == LINK_ACTIVE, "far end of the parent port not ACTIVE");
  env.check(far_inbox[PORT_PARENT].size() == 0 && far_inbox[0].size() == 0, $sformatf(
            "%0d messages on the parent port and %0d on port 0 after the quiesces", far_inbox[PORT_PARENT].size(),
            far_inbox[0].size()));
  expected_fault = env.model.fault[0];
  expected_fault[FAULT_ROUTE_LOST] = BACKUP_EN;
  env.reg_expect(0, REG_FAULT, 32'(expected_fault), 32'hfff);
  env.check(env.lite_vif[0].irq === 1'b0, "irq_o high with REG_FAULT bit 9 clear");
  env.reg_expect(0, REG_STATUS, 32'h1, 32'h1f);
  env.reg_expect(0, REG_PROTO_COUNT, env.model.proto_count[0]);
  env.check_wakes(0);
endtask
