localparam int START_FOLD_TRIALS = 12;
localparam int START_DRAIN_TRIALS = 16;
localparam int START_DRAIN_STEP = 3;
localparam int START_HOLD = 300;
localparam int START_FILLER_MEMBER = 48;
localparam logic [TENANT_W-1:0] START_FILLER_TENANT = 4'h5;
localparam logic [NUM_MEMBERS-1:0] START_BURST_MEMBERS = 64'h0000_ffff_ffff_ffff;

int     start_fillers[REPLAY_DEPTH];
longint corrupt_end;

// cycles in which the REG_GCMD write of gcmd_alone was first seen on AW and on B, -1 until then
longint gcmd_aw_cycle;
longint gcmd_b_cycle;

function automatic cmd_e start_command(int trial);
  cmd_e cmds[4] = '{CMD_SET_EPOCH, CMD_REARM, CMD_ENABLE, CMD_REENABLE};
  return cmds[trial%4];
endfunction

task automatic write_gcfg(gcfg_t cfg);
  logic [63:0] mask = 64'(cfg.member_mask);
  env.reg_write(0, REG_GCFG_MASK_LO, mask[31:0]);
  env.reg_write(0, REG_GCFG_MASK_HI, mask[63:32]);
  env.reg_write(0, REG_GCFG, env.pack_cfg(cfg));
endtask

// REG_GCMD alone, so that its timing does not depend on the configuration writes before it
task automatic gcmd_alone(int g, cmd_e cmd, gcfg_t cfg, string what);
  logic [1:0] resp;
  bit ok;
  gcmd_aw_cycle = -1;
  gcmd_b_cycle = -1;
  fork
    while (gcmd_aw_cycle < 0) begin
      @(negedge clk);
      #2;
      if (env.lite_vif[0].awvalid && env.lite_vif[0].awready && env.lite_vif[0].awaddr == REG_GCMD)
        gcmd_aw_cycle = env.cycle;
    end
    while (gcmd_b_cycle < 0) begin
      @(negedge clk);
      if (gcmd_aw_cycle >= 0 && env.lite_vif[0].bvalid) gcmd_b_cycle = env.cycle;
    end
  join_none
  env.lite[0].write(REG_GCMD, {20'h0, 4'(cmd), 8'(g)}, resp);
  ok = env.model.command(0, g, cmd, cfg, env.cycle);
  env.check(resp == (ok ? AXI_OKAY : AXI_SLVERR), $sformatf("%s: %s of group %0d answered %0d, model %s", what,
                                                            cmd.name(), g, resp, ok ? "accepts" : "refuses"));
endtask

task automatic setup_start_fillers();
  foreach (start_fillers[k]) begin
    start_fillers[k] = pick_group();
    env.configure(0, start_fillers[k], group_cfg(64'(1) << (START_FILLER_MEMBER + k), 4'b0001, 1'b1, OP_ADD,
                                                 START_FILLER_TENANT));
  end
endtask

// Group g's child ARRIVE comes first. The fillers then complete onto child port 0 while it delivers nothing,
// so that their RELEASEs take its eight replay entries and leave the fan-out empty. A later job to port 0
// waits at the head of the fan-out until the corruption ends.
task automatic fill_port(int g, logic [DATA_W-1:0] child_operand, string what);
  logic [1:0] resp;
  send_arrive(0, g, child_operand);
  foreach (start_fillers[k]) send_arrive(0, start_fillers[k], {$urandom, $urandom});
  env.wait_cycles(300);
  corrupt_ab[0] = 1;
  foreach (start_fillers[k]) begin
    env.arrive(0, START_FILLER_MEMBER + k, start_fillers[k], {$urandom, $urandom}, 1'b0, resp, START_FILLER_TENANT);
    env.check(resp == AXI_OKAY, $sformatf("%s: filler member %0d refused", what, START_FILLER_MEMBER + k));
  end
  env.wait_cycles(20);
endtask

// the corruption ends START_HOLD cycles after REG_GCMD is written, and the command must not be answered before
task automatic hold_port(string what);
  while (gcmd_aw_cycle < 0) @(posedge clk);
  env.wait_cycles(START_HOLD);
  env.check(gcmd_b_cycle < 0, $sformatf("%s: B response at cycle %0d while child port 0 delivered nothing", what,
                                        gcmd_b_cycle));
  corrupt_ab[0] = 0;
  corrupt_end = env.cycle;
endtask

// the filler RELEASEs reach the far end in order, then g's with the released sum
task automatic expect_port_releases(int inbox, int g, logic [EPOCH_W-1:0] epoch, logic sense,
                                    logic [DATA_W-1:0] expected, string what);
  wait_inbox(0, inbox + REPLAY_DEPTH + 1);
  foreach (start_fillers[k]) env.await_outcome(0, START_FILLER_MEMBER + k, 1'b0);
  for (int k = 0; k <= REPLAY_DEPTH; k++) begin
    msg_t msg;
    int want = (k < REPLAY_DEPTH) ? start_fillers[k] : g;
    if (far_inbox[0].size() == 0) break;
    msg = far_inbox[0].pop_front();
    env.check(msg.ftype == FLIT_RELEASE && int'(msg.group) == want, $sformatf(
              "%s: port 0 carried %s of group %0d, expected the RELEASE of group %0d", what, msg.ftype.name(),
              msg.group, want));
    if (k == REPLAY_DEPTH)
      env.check(msg.epoch == epoch && msg.sense == sense && msg.operand == expected, $sformatf(
                "%s: RELEASE of group %0d at epoch %0d sense %0b with %h, expected epoch %0d sense %0b with %h",
                what, g, msg.epoch, msg.sense, msg.operand, epoch, sense, expected));
  end
endtask

// Every member of the mask arrives and waits, in the fold's worst order, with whole-number operands. With
// hold_last the last arrival is left for the test to submit. The sum includes the child's whole number.
task automatic submit_burst(int g, logic [NUM_MEMBERS-1:0] members, bit hold_last, int unsigned child_whole,
                            output ddb_axi_req writes[$], output logic [DATA_W-1:0] expected);
  int rank[NUM_MEMBERS];
  int order[$];
  int unsigned whole = child_whole;
  burst_order(members, rank);
  for (int m = 0; m < NUM_MEMBERS; m++) if (members[m]) order.push_back(m);
  order.sort() with (rank[item]);
  foreach (order[i]) begin
    int unsigned part = $urandom_range(1000, 1);
    ddb_axi_req req = env.make_write(order[i], ADDR_WAIT + 16'(8 * g),
                                     {$urandom, ddb_model::fp32_whole(part)}, env.model.grp[0][g].tenant);
    whole += part;
    writes.push_back(req);
  end
  expected = {32'h0, ddb_model::fp32_whole(whole)};
  env.model.fadd_expected[0][g] = expected[FP_W-1:0];
  foreach (writes[i]) if (!hold_last || i < writes.size() - 1) env.axi[0].submit(writes[i]);
endtask

task automatic wait_writes(ddb_axi_req writes[$], int count);
  foreach (writes[i]) begin
    if (i >= count) break;
    while (!writes[i].done) @(posedge clk);
  end
endtask

// every member of the burst is released with the sum, at the epoch and sense of its episode
task automatic expect_burst_released(ddb_axi_req writes[$], logic [DATA_W-1:0] expected, logic [EPOCH_W-1:0] epoch,
                                     logic sense, string what, output longint first_rise,
                                     output longint last_rise);
  first_rise = -1;
  last_rise = -1;
  foreach (writes[i]) begin
    int m = writes[i].member;
    env.check(writes[i].bresp == AXI_OKAY, $sformatf("%s: arrival of member %0d answered %0d", what, m,
                                                     writes[i].bresp));
    env.wait_wake(0, m);
    if (first_rise < 0 || env.rise_cycle[0][m] < first_rise) first_rise = env.rise_cycle[0][m];
    if (env.rise_cycle[0][m] > last_rise) last_rise = env.rise_cycle[0][m];
  end
  foreach (writes[i]) begin
    int m = writes[i].member;
    member_status_t seen;
    logic [DATA_W-1:0] result;
    env.read_status(0, m, seen);
    env.check(!seen.pending && seen.outcome == OUT_RELEASED && seen.epoch == epoch && seen.sense == sense,
              $sformatf("%s: member %0d status %h, expected released at epoch %0d sense %0b", what, m, seen, epoch,
                        sense));
    env.read_result(0, m, result);
    env.check(result == expected, $sformatf("%s: member %0d result %h, expected %h", what, m, result, expected));
  end
endtask

// Group g, an FADD root group of members 0 to 47 and child port 0, runs an episode in the fold's worst
// burst, with its child's ARRIVE counted first and child port 0 held by the fillers. Once the last arrival
// has been answered, so that g's sum is still being folded, one of the four commands that start an episode
// is written for g, 0 to 11 cycles later. The command must wait for the fold work and then for g's RELEASE
// to leave the fan-out, so it must not be answered before the corruption ends. g is ACTIVE, so the command
// is refused, and the epoch and sense of its REG_GCFG must not be taken.
task automatic test_start_wait_fold();
  logic [TENANT_W-1:0] tenant = 4'ha;
  int g;
  int reached = 0;
  boot(1'b1);
  env.lag_window = 20000;
  g = pick_group();
  env.configure(0, g, group_cfg(START_BURST_MEMBERS, 4'b0001, 1'b1, OP_FADD, tenant));
  setup_start_fillers();
  env.axi[0].quiet_timing();
  env.lite[0].delay_max = 0;

  for (int trial = 0; trial < START_FOLD_TRIALS; trial++) begin
    cmd_e cmd = start_command(trial);
    string what = $sformatf("trial %0d %s", trial, cmd.name());
    logic [EPOCH_W-1:0] epoch = env.model.grp[0][g].epoch;
    logic sense = env.model.grp[0][g].sense;
    int unsigned child_whole = $urandom_range(1000, 1);
    int inbox = far_inbox[0].size();
    gcfg_t cfg = group_cfg(START_BURST_MEMBERS, 4'b0001, 1'b1, OP_FADD, tenant);
    ddb_axi_req writes[$];
    logic [DATA_W-1:0] expected;
    longint first_rise;
    longint last_rise;

    cfg.epoch = epoch + 3'd3;
    cfg.sense = !sense;
    write_gcfg(cfg);
    fill_port(g, {32'h0, ddb_model::fp32_whole(child_whole)}, what);

    submit_burst(g, START_BURST_MEMBERS, 1'b0, child_whole, writes, expected);
    wait_writes(writes, writes.size());
    repeat (trial) @(posedge clk);
    gcmd_aw_cycle = -1;
    fork
      gcmd_alone(g, cmd, cfg, what);
      hold_port(what);
    join

    expect_burst_released(writes, expected, epoch, sense, what, first_rise, last_rise);
    env.check(gcmd_b_cycle > last_rise, $sformatf(
              "%s: B response at cycle %0d, before the release reached every member (last wake at cycle %0d)", what,
              gcmd_b_cycle, last_rise));
    if (gcmd_aw_cycle < first_rise) reached++;
    $display("%s: REG_GCMD at cycle %0d, wake lines at %0d, corruption ended at %0d, B response at %0d", what,
             gcmd_aw_cycle, first_rise, corrupt_end, gcmd_b_cycle);
    expect_port_releases(inbox, g, epoch, sense, expected, what);
    env.check_group(0, g);
  end

  $display("start_wait_fold: the command came before the release reached the members in %0d of %0d trials",
           reached, START_FOLD_TRIALS);
  env.check(reached > 0, "no command was written before the release of its episode");
  env.lite[0].delay_max = 3;
  foreach (start_fillers[k]) env.check_group(0, start_fillers[k]);
  env.check_wakes(0);
  expect_links_up();
endtask

// Group a (ADD) is a non-root group of member 63, whose subtree is complete when it is quiesced, so the
// quiesce waits for the release and is repeated. Group b is the FADD group of start_wait_fold, with child
// port 0 held by the fillers and all but its last member counted in the fold's worst order. The parent's
// RELEASE of a is sent as soon as the quiesce is answered, and b's last member arrives 0 to 45 cycles later.
// Once it is answered, one of the four commands that start an episode is written for b, so that b's sum is
// being folded while the repeat of a's quiesce aborts a's next episode and a drains. The command is refused
// (b is ACTIVE), and not before the corruption ends. b releases the exact sum, a's member is released with
// the parent's result, the ABORT of a's next episode goes up at its epoch and a ends QUIESCED. a is then
// re-enabled and completes an episode.
task automatic test_start_wait_drain();
  int ma = NUM_MEMBERS - 1;
  logic [TENANT_W-1:0] tenant_a = 4'hc;
  logic [TENANT_W-1:0] tenant_b = 4'hb;
  gcfg_t parent_cfg = '0;
  int a;
  int b;
  int reached = 0;
  boot(1'b1);
  env.lag_window = 20000;
  a = pick_group();
  b = pick_group();
  setup_group(a, OP_ADD, 64'(1) << ma, '0, 1'b0, tenant_a);
  env.configure(0, b, group_cfg(START_BURST_MEMBERS, 4'b0001, 1'b1, OP_FADD, tenant_b));
  setup_start_fillers();
  parent_cfg.child_mask = 4'b0011;
  parent_cfg.root = 1'b1;
  parent_cfg.op = OP_ADD;
  env.axi[0].quiet_timing();
  env.lite[0].delay_max = 0;

  for (int trial = 0; trial < START_DRAIN_TRIALS; trial++) begin
    cmd_e cmd = start_command(trial);
    int lead = START_DRAIN_STEP * trial;
    string what = $sformatf("trial %0d %s", trial, cmd.name());
    logic [EPOCH_W-1:0] epoch_a = env.model.grp[0][a].epoch;
    logic sense_a = env.model.grp[0][a].sense;
    logic [EPOCH_W-1:0] epoch_b = env.model.grp[0][b].epoch;
    logic sense_b = env.model.grp[0][b].sense;
    int unsigned child_whole = $urandom_range(1000, 1);
    int inbox = far_inbox[0].size();
    logic [DATA_W-1:0] operand_a = {$urandom, $urandom};
    logic [DATA_W-1:0] result_a;
    logic [DATA_W-1:0] expected;
    gcfg_t cfg = group_cfg(START_BURST_MEMBERS, 4'b0001, 1'b1, OP_FADD, tenant_b);
    ddb_axi_req writes[$];
    ddb_axi_req last;
    member_status_t seen;
    logic [DATA_W-1:0] result;
    longint first_rise;
    longint last_rise;
    logic [1:0] resp;
    bit ok;

    // b waits for its last member with port 0 held, and a's subtree is complete
    cfg.epoch = epoch_b + 3'd3;
    cfg.sense = !sense_b;
    write_gcfg(cfg);
    fill_port(b, {32'h0, ddb_model::fp32_whole(child_whole)}, what);
    submit_burst(b, START_BURST_MEMBERS, 1'b1, child_whole, writes, expected);
    last = writes[writes.size()-1];
    wait_writes(writes, writes.size() - 1);
    env.arrive(0, ma, a, operand_a, 1'b1, resp, tenant_a);
    env.check(resp == AXI_OKAY, $sformatf("%s: member %0d refused by group a", what, ma));
    expect_message(PORT_PARENT, FLIT_ARRIVE, a, epoch_a, sense_a, operand_a);

    // a's quiesce waits for the release, which follows at once
    env.lite[0].write(REG_GCMD, {20'h0, 4'(CMD_QUIESCE), 8'(a)}, resp);
    ok = env.model.command(0, a, CMD_QUIESCE, '0, env.cycle);
    env.check(ok && resp == AXI_OKAY && env.model.grp[0][a].quiesce_waiting, $sformatf(
              "%s: quiesce of group a answered %0d", what, resp));
    send_release(a, ma, result_a);

    // b's last member, then the command while b's sum is folded
    repeat (lead) @(posedge clk);
    env.axi[0].submit(last);
    while (!last.done) @(posedge clk);
    gcmd_aw_cycle = -1;
    fork
      gcmd_alone(b, cmd, cfg, what);
      hold_port(what);
    join
    expect_burst_released(writes, expected, epoch_b, sense_b, what, first_rise, last_rise);
    env.check(gcmd_b_cycle > last_rise, $sformatf(
              "%s: B response at cycle %0d, before b's release reached every member (last wake at cycle %0d)",
              what, gcmd_b_cycle, last_rise));
    if (gcmd_aw_cycle < first_rise) reached++;
    $display("%s: b's last member %0d cycles after the RELEASE of a, REG_GCMD at cycle %0d, wake lines at %0d, B at %0d",
             what, lead, gcmd_aw_cycle, first_rise, gcmd_b_cycle);
    expect_port_releases(inbox, b, epoch_b, sense_b, expected, what);

    // a is released, and the repeat of its quiesce aborts the next episode
    env.wait_wake(0, ma);
    env.read_status(0, ma, seen);
    env.check(!seen.pending && seen.outcome == OUT_RELEASED && seen.epoch == epoch_a && seen.sense == sense_a,
              $sformatf("%s: member %0d status %h, expected released at epoch %0d sense %0b", what, ma, seen, epoch_a,
                        sense_a));
    env.read_result(0, ma, result);
    env.check(result == result_a, $sformatf("%s: member %0d result %h, expected %h", what, ma, result, result_a));
    wait_inbox(PORT_PARENT, 1, 2000);
    if (far_inbox[PORT_PARENT].size() > 0) begin
      msg_t msg = far_inbox[PORT_PARENT].pop_front();
      env.check(msg.ftype == FLIT_ABORT && int'(msg.group) == a && msg.epoch == epoch_a, $sformatf(
                "%s: parent port carried %s of group %0d epoch %0d, expected the ABORT of group a at epoch %0d",
                what, msg.ftype.name(), msg.group, msg.epoch, epoch_a));
    end
    env.wait_drain(0);
    env.check(env.model.grp[0][a].state == GS_QUIESCED, $sformatf("%s: the model has group a %s", what,
                                                                  env.model.grp[0][a].state.name()));
    env.check_group(0, a);
    env.check_group(0, b);

    // a back in service, with the model's parent re-armed after the ABORT
    env.group_cmd(0, a, CMD_REENABLE);
    ok = env.model.command(1, a, CMD_REARM, parent_cfg, env.cycle);
    env.check(ok, $sformatf("%s: model parent of group a not re-armed", what));
    operand_a = {$urandom, $urandom};
    env.arrive(0, ma, a, operand_a, 1'b1, resp, tenant_a);
    env.check(resp == AXI_OKAY, $sformatf("%s: member %0d refused after the re-enable", what, ma));
    expect_message(PORT_PARENT, FLIT_ARRIVE, a, epoch_a + 3'd1, 1'b0, operand_a);
    send_release(a, ma, result_a);
    env.wait_wake(0, ma);
    env.read_status(0, ma, seen);
    env.check(!seen.pending && seen.outcome == OUT_RELEASED && seen.epoch == epoch_a + 3'd1 && !seen.sense,
              $sformatf("%s: member %0d status %h after the re-enable", what, ma, seen));
    env.read_result(0, ma, result);
    env.check(result == result_a, $sformatf("%s: member %0d result %h after the re-enable, expected %h", what, ma,
                                            result, result_a));
    env.check_group(0, a);
  end

  $display("start_wait_drain: b's command came before b's release reached the members in %0d of %0d trials",
           reached, START_DRAIN_TRIALS);
  env.check(reached > 0, "no command was written before the release of b's episode");
  env.lite[0].delay_max = 3;
  foreach (start_fillers[k]) env.check_group(0, start_fillers[k]);
  env.check_wakes(0);
  expect_links_up();
endtask

localparam int START_ABORT_TRIALS = 12;
localparam int START_ABORT_DELAY = 8;
localparam int START_HOLDER_MEMBER = START_FILLER_MEMBER + REPLAY_DEPTH;
localparam op_e START_ABORT_OPS[3] = '{OP_FADD, OP_BADD, OP_HADD};

// a whole number as an operand of the fold format, exact in the sums of these tests
function automatic logic [DATA_W-1:0] whole_operand(op_e op, int unsigned whole);
  logic [31:0] single = ddb_model::fp32_whole(whole);
  int top = 0;
  for (int b = 0; b < 11; b++) if (whole[b]) top = b;
  case (op)
    OP_FADD: return {$urandom, single};
    OP_BADD: return half_operand(single[31:16]);
    default: return half_operand({1'b0, 5'(top + 15), 10'((whole << (10 - top)) & 32'h3ff)});
  endcase
endfunction

function automatic int unsigned pick_whole(op_e op);
  return (op == OP_FADD) ? $urandom_range(1000, 1) : $urandom_range(4, 1);
endfunction

function automatic logic [DATA_W-1:0] whole_sum(op_e op, int unsigned whole);
  logic [DATA_W-1:0] value = whole_operand(op, whole);
  return (op == OP_FADD) ? {32'h0, value[31:0]} : {48'h0, value[15:0]};
endfunction

// Groups g of FADD, BADD and HADD are roots with members 0 to 47 and child port 0, taken in turn. Port 0 is
// held by the fillers as in start_wait_fold, and the holder group (ADD, member 56) then completes, so that
// its RELEASE waits at the head of the fan-out until the corruption ends. g counts its child and every
// member but the last in the fold's worst order, and CMD_REARM or CMD_SET_EPOCH of g is written as soon as
// the last W beat is accepted. The far end of port 0 sends an ABORT at g's epoch 8 to 19 cycles later. It
// must reach the hub after the last B response, so that every member has been counted, and it then meets
// either g's fold work or the wait for the holder's job. The command must be executed (OKAY), not before
// the corruption ends and the abort has reached every member, which must read OUT_ABORT_REMOTE. CMD_REARM
// leaves g ACTIVE at the next epoch and sense 0. CMD_SET_EPOCH takes g back to the aborted epoch and sense
// while g stays ABORTED, and g is then re-armed. Every member and the child then complete an episode with
// the exact sum.
task automatic test_start_wait_abort();
  logic [TENANT_W-1:0] tenant = 4'h7;
  int groups[3];
  int holder;
  int met_fold = 0;
  boot(1'b1);
  env.lag_window = 20000;
  foreach (groups[i]) begin
    groups[i] = pick_group();
    env.configure(0, groups[i], group_cfg(START_BURST_MEMBERS, 4'b0001, 1'b1, START_ABORT_OPS[i], tenant));
  end
  holder = pick_group();
  env.configure(0, holder, group_cfg(64'(1) << START_HOLDER_MEMBER, 4'b0001, 1'b1, OP_ADD, START_FILLER_TENANT));
  setup_start_fillers();
  env.axi[0].quiet_timing();
  env.lite[0].delay_max = 0;

  for (int trial = 0; trial < START_ABORT_TRIALS; trial++) begin
    cmd_e cmd = (trial % 2 == 0) ? CMD_REARM : CMD_SET_EPOCH;
    int kind = (trial / 2) % 3;
    op_e op = START_ABORT_OPS[kind];
    int g = groups[kind];
    int delay = START_ABORT_DELAY + trial;
    string what = $sformatf("trial %0d %s %s", trial, op.name(), cmd.name());
    logic [EPOCH_W-1:0] epoch = env.model.grp[0][g].epoch;
    logic sense = env.model.grp[0][g].sense;
    logic [EPOCH_W-1:0] next_epoch;
    logic next_sense;
    int unsigned whole = pick_whole(op);
    int inbox = far_inbox[0].size();
    gcfg_t cfg = group_cfg(START_BURST_MEMBERS, 4'b0001, 1'b1, op, tenant);
    int rank[NUM_MEMBERS];
    int order[$];
    ddb_axi_req writes[$];
    ddb_axi_req last;
    logic [DATA_W-1:0] expected;
    longint last_wake = -1;
    longint fold_at_b;
    logic [1:0] resp;

    // REARM keeps the epoch and sense of the abort, and SET_EPOCH goes back to the aborted ones
    if (cmd == CMD_REARM) begin
      cfg.epoch = epoch + 3'd3;
      cfg.sense = !sense;
      next_epoch = epoch + 3'd1;
      next_sense = 1'b0;
    end else begin
      cfg.epoch = epoch;
      cfg.sense = sense;
      next_epoch = epoch;
      next_sense = sense;
    end
    write_gcfg(cfg);

    // port 0 held, and the holder's RELEASE at the head of the fan-out
    send_arrive(0, holder, {$urandom, $urandom});
    fill_port(g, whole_operand(op, whole), what);
    env.arrive(0, START_HOLDER_MEMBER, holder, {$urandom, $urandom}, 1'b0, resp, START_FILLER_TENANT);
    env.check(resp == AXI_OKAY, $sformatf("%s: holder member %0d refused", what, START_HOLDER_MEMBER));
    env.wait_cycles(10);

    // every member but the last of the worst order, waiting
    burst_order(START_BURST_MEMBERS, rank);
    for (int m = 0; m < NUM_MEMBERS; m++) if (START_BURST_MEMBERS[m]) order.push_back(m);
    order.sort() with (rank[item]);
    void'(order.pop_back());
    foreach (order[i]) begin
      ddb_axi_req req = env.make_write(order[i], ADDR_WAIT + 16'(8 * g), whole_operand(op, pick_whole(op)), tenant);
      env.axi[0].submit(req);
      writes.push_back(req);
    end
    last = writes[writes.size()-1];
    while (last.accept_cycle <= 0) @(posedge clk);

    // the command once the last W beat is accepted, and the ABORT while the command waits
    child_abort_rx_end[g] = -1;
    gcmd_aw_cycle = -1;
    fork
      gcmd_alone(g, cmd, cfg, what);
      hold_port(what);
      begin
        env.wait_cycles(delay);
        send_abort(0, g);
      end
    join
    fold_at_b = last_fold_access;
    foreach (writes[i]) env.check(writes[i].done && writes[i].bresp == AXI_OKAY, $sformatf(
                                  "%s: arrival of member %0d answered %0d", what, writes[i].member, writes[i].bresp));
    env.check(child_abort_rx_end[g] > last.done_cycle, $sformatf(
              "%s: ABORT received at cycle %0d, before the B response of the last arrival at cycle %0d", what,
              child_abort_rx_end[g], last.done_cycle));
    if (gcmd_aw_cycle < child_abort_rx_end[g] && fold_at_b >= child_abort_rx_end[g]) met_fold++;

    // the abort at every counted member, before the command was executed
    foreach (writes[i]) begin
      int m = writes[i].member;
      member_status_t seen;
      logic [DATA_W-1:0] result;
      env.wait_wake(0, m);
      if (env.rise_cycle[0][m] > last_wake) last_wake = env.rise_cycle[0][m];
      env.read_status(0, m, seen);
      env.check(!seen.pending && seen.outcome == OUT_ABORT_REMOTE && seen.epoch == epoch && seen.sense == sense,
                $sformatf("%s: member %0d status %h, expected OUT_ABORT_REMOTE at epoch %0d sense %0b", what, m, seen,
                          epoch, sense));
      env.read_result(0, m, result);
      env.check(result == 0, $sformatf("%s: member %0d result %h after the abort", what, m, result));
    end
    env.check(gcmd_b_cycle > last_wake, $sformatf(
              "%s: B response at cycle %0d, before the abort reached every member (last wake at cycle %0d)", what,
              gcmd_b_cycle, last_wake));
    $display("%s: last W beat at cycle %0d and its B at %0d, REG_GCMD at %0d, ABORT received at %0d, last fold access %0d, corruption ended at %0d, B at %0d",
             what, last.accept_cycle, last.done_cycle, gcmd_aw_cycle, child_abort_rx_end[g], fold_at_b, corrupt_end,
             gcmd_b_cycle);

    // port 0 carries the filler and holder RELEASEs, and nothing of g
    wait_inbox(0, inbox + REPLAY_DEPTH + 1);
    foreach (start_fillers[k]) env.await_outcome(0, START_FILLER_MEMBER + k, 1'b0);
    env.await_outcome(0, START_HOLDER_MEMBER, 1'b0);
    env.wait_cycles(100);
    for (int k = 0; k <= REPLAY_DEPTH; k++) begin
      msg_t msg;
      int want = (k < REPLAY_DEPTH) ? start_fillers[k] : holder;
      if (far_inbox[0].size() == 0) break;
      msg = far_inbox[0].pop_front();
      env.check(msg.ftype == FLIT_RELEASE && int'(msg.group) == want, $sformatf(
                "%s: port 0 carried %s of group %0d, expected the RELEASE of group %0d", what, msg.ftype.name(),
                msg.group, want));
    end
    expect_inbox_empty(0, what);

    // the state that the command left
    if (cmd == CMD_REARM)
      env.check(env.model.grp[0][g].state == GS_ACTIVE, $sformatf("%s: the model has g %s after CMD_REARM", what,
                                                                  env.model.grp[0][g].state.name()));
    else
      env.check(env.model.grp[0][g].state == GS_ABORTED && env.model.grp[0][g].cause == CAUSE_REMOTE, $sformatf(
                "%s: the model has g %s after CMD_SET_EPOCH", what, env.model.grp[0][g].state.name()));
    env.check(env.model.grp[0][g].epoch == next_epoch && env.model.grp[0][g].sense == next_sense, $sformatf(
              "%s: the model has g at epoch %0d sense %0b, expected epoch %0d sense %0b", what,
              env.model.grp[0][g].epoch, env.model.grp[0][g].sense, next_epoch, next_sense));
    env.check_group(0, g);
    if (cmd == CMD_SET_EPOCH) env.group_cmd(0, g, CMD_REARM);

    // the next episode, every member and the child
    whole = pick_whole(op);
    send_arrive(0, g, whole_operand(op, whole));
    writes.delete();
    for (int m = 0; m < NUM_MEMBERS; m++) begin
      int unsigned part;
      ddb_axi_req req;
      if (!START_BURST_MEMBERS[m]) continue;
      part = pick_whole(op);
      whole += part;
      req = env.make_write(m, ADDR_WAIT + 16'(8 * g), whole_operand(op, part), tenant);
      writes.push_back(req);
    end
    expected = whole_sum(op, whole);
    env.model.fadd_expected[0][g] = expected[FP_W-1:0];
    env.wait_cycles(200);
    foreach (writes[i]) env.axi[0].submit(writes[i]);
    wait_writes(writes, writes.size());
    begin
      longint first_rise;
      longint last_rise;
      expect_burst_released(writes, expected, next_epoch, next_sense, what, first_rise, last_rise);
    end
    wait_inbox(0, 1);
    if (far_inbox[0].size() > 0) begin
      msg_t msg = far_inbox[0].pop_front();
      env.check(msg.ftype == FLIT_RELEASE && int'(msg.group) == g && msg.epoch == next_epoch &&
                msg.sense == next_sense && msg.operand == expected, $sformatf(
                "%s: port 0 carried %s of group %0d at epoch %0d sense %0b with %h, expected the RELEASE at epoch %0d sense %0b with %h",
                what, msg.ftype.name(), msg.group, msg.epoch, msg.sense, msg.operand, next_epoch, next_sense,
                expected));
    end
    env.check_group(0, g);
    env.check_group(0, holder);
  end

  $display("start_wait_abort: the ABORT reached the hub after the command and before the end of the fold work in %0d of %0d trials",
           met_fold, START_ABORT_TRIALS);
  env.check(met_fold > 0, "no ABORT reached the hub while the command waited for the fold work");
  env.lite[0].delay_max = 3;
  foreach (start_fillers[k]) env.check_group(0, start_fillers[k]);
  env.reg_expect(0, REG_PROTO_COUNT, 0);
  env.check_wakes(0);
  expect_links_up();
endtask
