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
