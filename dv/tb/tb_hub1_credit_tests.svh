// A far end that acknowledges every flit and sends its keep-alive NULLs but frees no receive entry holds the
// hub's credits for as long as it keeps them, and the port must stay up: flits that wait only for a credit
// run no replay timer. A PHY of the hub that takes no beat while link-up stays high must take the port down
// (REG_RETRY_LIMIT + 1) x (REG_REPLAY_TIMER + 1) cycles after its last beat, after REG_RETRY_LIMIT counted
// expiries.
localparam int CREDIT_DOWN_CYCLES = (RETRY_LIMIT_RESET + 1) * (REPLAY_TIMER_RESET + 1);
localparam logic [TENANT_W-1:0] CREDIT_KEPT_TENANT = 4'h3;

// messages a port takes before its far end's buffer and then its own replay entries are full
localparam int CREDIT_KEPT_FILL = RX_DEPTH + REPLAY_DEPTH;

// longer than the link-down time of the replay timer and than the idle-down time
localparam int CREDIT_HOLD = 1600;
localparam int CREDIT_HOLD_RELEASES = 800;

// From the freeing of the far end's entries, a credit and then an acknowledgment each come back within the
// acknowledgment loop of 44 cycles, and the command's own grant is allowed the scheduler's 63 grants.
localparam int FREED_ANSWER_BOUND = 2 * 44 + 126;

// from the port going down, the sweep's turns in the engine and the command's own grant
localparam int DOWN_ANSWER_BOUND = 200;

// the link-down time is checked to within this many cycles either way
localparam int DOWN_SLACK = 4;

// link state and free replay entries of a port, for the log
task automatic show_port(int p, string what);
  link_state_e state;
  env.link_state(0, p, state);
  $display("%s: port %0d link %s, far end %s, %0d free replay entries, %0d fan-out jobs", what, p, state.name(),
           far_status[p].state.name(), u_hub0.u_hub.tx_free[p], u_hub0.u_hub.u_fanout.count_q);
endtask

// REG_GCMD write in the background, with the cycle of its B response once it comes
longint     gcmd_answer = -1;
logic [1:0] gcmd_resp;

task automatic gcmd_post(int g, cmd_e cmd);
  gcmd_answer = -1;
  fork
    begin
      env.lite[0].write(REG_GCMD, {20'h0, 4'(cmd), 8'(g)}, gcmd_resp);
      gcmd_answer = env.cycle;
    end
  join_none
  #0;
endtask

// The configuration master holds its lock while the REG_GCMD write waits, so these reads drive the read
// channels directly. The slave serves reads while a write waits.
task automatic side_read(logic [LITE_ADDR_W-1:0] addr, output logic [31:0] data);
  @(negedge clk);
  env.lite_vif[0].arvalid = 1;
  env.lite_vif[0].araddr = addr;
  forever begin
    #1;
    if (env.lite_vif[0].arready) break;
    @(negedge clk);
  end
  @(negedge clk);
  env.lite_vif[0].arvalid = 0;
  forever begin
    @(negedge clk);
    env.lite_vif[0].rready = 1;
    #1;
    if (env.lite_vif[0].rvalid) break;
  end
  data = env.lite_vif[0].rdata;
  env.check(env.lite_vif[0].rresp == AXI_OKAY, $sformatf("read %03h answered %0d", addr, env.lite_vif[0].rresp));
  @(negedge clk);
  env.lite_vif[0].rready = 0;
endtask

task automatic read_replays(int p, output logic [31:0] replays);
  side_read(env.link_reg(p, REG_LINK_REPLAYS), replays);
endtask

// the port ACTIVE at both ends, its fault bit clear and no replay counted since the given count, or what
// differs, with one bit for each of these four kinds
task automatic port_problem(int p, logic [31:0] replays, output string problem, output logic [3:0] kinds);
  logic [31:0] status;
  logic [31:0] fault;
  logic [31:0] now_replays;
  link_state_e state;
  side_read(env.link_reg(p, REG_LINK_STATUS), status);
  side_read(REG_FAULT, fault);
  read_replays(p, now_replays);
  state = link_state_e'(status[1:0]);
  kinds = {state != LINK_ACTIVE, far_status[p].state != LINK_ACTIVE, fault[p], now_replays != replays};
  problem = $sformatf("port %0d %s, far end %s, REG_FAULT %03h, %0d replays counted", p, state.name(),
                      far_status[p].state.name(), fault[11:0], now_replays - replays);
endtask

task automatic expect_port_up(int p, logic [31:0] replays, string what);
  string problem;
  logic [3:0] kinds;
  port_problem(p, replays, problem, kinds);
  env.check(kinds == '0, $sformatf("%s: %s", what, problem));
endtask

// The far end of port p keeps its entries for the given cycles and then frees them. The port must stay up
// and the far end take no further sequenced flit, and a write that waits must stay unanswered. Each
// kind of problem is reported when it first shows.
task automatic hold_credits(int p, int cycles, logic [31:0] replays, bit write_waits, string what);
  longint start = env.cycle;
  string problem;
  logic [3:0] kinds;
  logic [3:0] reported = '0;
  int taken = RX_DEPTH;
  bit answer_reported = 0;
  while (env.cycle - start < cycles) begin
    port_problem(p, replays, problem, kinds);
    if ((kinds & ~reported) != '0)
      env.fail($sformatf("%s, %0d cycles into the hold: %s", what, env.cycle - start, problem));
    reported |= kinds;
    if (far_next_seq[p] != taken) begin
      env.fail($sformatf("%s, %0d cycles into the hold: far end of port %0d took %0d sequenced flits", what,
                         env.cycle - start, p, far_next_seq[p]));
      taken = far_next_seq[p];
    end
    if (write_waits && gcmd_answer >= 0 && !answer_reported) begin
      env.fail($sformatf("%s: REG_GCMD answered %0d cycles into the hold", what, gcmd_answer - start));
      answer_reported = 1;
    end
  end
  if (gcmd_answer >= start) $display("%s: REG_GCMD answered %0d cycles into the hold", what, gcmd_answer - start);
  far_keep[p] = 0;
endtask

// B response of the posted write, within the bound from the cycle of the given event. A write left
// unanswered keeps the configuration master, so the test ends there.
task automatic gcmd_wait(longint from, string event_name, int bound, int g, cmd_e cmd, gcfg_t cfg, string what);
  bit ok;
  while (gcmd_answer < 0 && env.cycle - from < bound) @(posedge clk);
  if (gcmd_answer < 0) begin
    env.fail($sformatf("%s: %s of group %0d not answered %0d cycles after %s", what, cmd.name(), g, bound,
                       event_name));
    env.finish();
  end
  if (gcmd_answer >= from)
    $display("%s: %s of group %0d answered %0d cycles after %s", what, cmd.name(), g, gcmd_answer - from,
             event_name);
  else $display("%s: %s of group %0d answered before %s", what, cmd.name(), g, event_name);
  ok = env.model.command(0, g, cmd, cfg, env.cycle);
  env.check(gcmd_resp == (ok ? AXI_OKAY : AXI_SLVERR), $sformatf("%s: %s of group %0d answered %0d, model %s", what,
                                                                 cmd.name(), g, gcmd_resp,
                                                                 ok ? "accepts" : "refuses"));
endtask

// REG_GRD registers filled by a CMD_READ of g. Only the configuration is compared when the state may have
// changed since the read.
task automatic expect_read_back(int g, bit config_only);
  logic [63:0] mask = 64'(env.model.grp[0][g].member_mask);
  env.reg_expect(0, REG_GRD_MASK_LO, mask[31:0]);
  env.reg_expect(0, REG_GRD_MASK_HI, mask[63:32]);
  env.reg_expect(0, REG_GRD_CFG, env.model.grd_cfg(0, g), config_only ? 32'h0003_ffff : '1);
  if (!config_only) env.reg_expect(0, REG_GRD_STATE, env.model.grd_state(0, g), env.model.grd_state_mask(0, g));
endtask

function automatic msg_t expected_msg(flit_type_e ftype, int g, logic [DATA_W-1:0] operand);
  msg_t msg = '0;
  msg.ftype = ftype;
  msg.group = FLIT_GROUP_W'(g);
  msg.epoch = env.model.grp[0][g].epoch;
  msg.sense = env.model.grp[0][g].sense;
  msg.operand = operand;
  return msg;
endfunction

task automatic expect_messages(int p, msg_t expected[$]);
  foreach (expected[k])
    expect_message(p, expected[k].ftype, int'(expected[k].group), expected[k].epoch, expected[k].sense,
                   expected[k].operand);
  env.wait_cycles(100);
  env.check(far_inbox[p].size() == 0, $sformatf("port %0d: %0d messages more than the %0d expected", p,
                                                far_inbox[p].size(), expected.size()));
endtask

// until the far end of port p holds RX_DEPTH messages and nothing more is on its way from it
task automatic wait_filled(int p);
  int waited = 0;
  while ((far_next_seq[p] < RX_DEPTH || far_outbox[p].size() > 0) && waited < 5000) begin
    @(posedge clk);
    waited++;
  end
  env.check(far_next_seq[p] == RX_DEPTH, $sformatf("port %0d: far end took %0d messages, expected %0d", p,
                                                   far_next_seq[p], RX_DEPTH));
  env.wait_cycles(200);
endtask

// Sixteen non-root groups of one member each complete and send their ARRIVEs up. The far end of the parent
// port keeps the first eight, and the other eight take the port's replay entries.
task automatic fill_parent(ref int groups[CREDIT_KEPT_FILL], ref msg_t expected[$]);
  foreach (groups[k]) begin
    groups[k] = pick_group();
    setup_group(groups[k], OP_ADD, 64'(1) << k, 4'b0000, 1'b0, CREDIT_KEPT_TENANT);
  end
  far_keep[PORT_PARENT] = 1;
  foreach (groups[k]) begin
    logic [1:0] resp;
    env.arrive(0, k, groups[k], {$urandom, $urandom}, 1'b0, resp, CREDIT_KEPT_TENANT);
    env.check(resp == AXI_OKAY, $sformatf("member %0d refused", k));
    env.check(env.model.grp[0][groups[k]].complete, $sformatf("group %0d: not complete in the model", groups[k]));
    expected.push_back(expected_msg(FLIT_ARRIVE, groups[k], env.model.grp[0][groups[k]].acc));
  end
  wait_filled(PORT_PARENT);
endtask

// Group g releases onto child port 0 until the far end holds eight RELEASEs, eight more wait in the replay
// entries and one job waits at the head of the fan-out. CMD_ENABLE of another group waits for that job, so
// it must stay unanswered through the hold and be answered soon after the far end frees its entries.
task automatic test_credit_kept_start_wait();
  int g;
  int other;
  int member = 3;
  gcfg_t other_cfg;
  msg_t expected[$];
  logic [31:0] replays;
  longint freed;
  boot(1'b0);
  g = pick_group();
  other = pick_group();
  setup_group(g, OP_ADD, 64'(1) << member, 4'b0001, 1'b1, CREDIT_KEPT_TENANT);
  read_replays(0, replays);
  far_keep[0] = 1;

  for (int e = 0; e <= CREDIT_KEPT_FILL; e++) begin
    logic [1:0] resp;
    msg_t msg;
    env.arrive(0, member, g, {$urandom, $urandom}, 1'b0, resp, CREDIT_KEPT_TENANT);
    env.check(resp == AXI_OKAY, $sformatf("episode %0d: member %0d refused", e, member));
    msg = expected_msg(FLIT_RELEASE, g, '0);
    send_arrive(0, g, {$urandom, $urandom});
    msg.operand = env.model.mem[0][member].result;
    expected.push_back(msg);
    // the member may see the last release only once its job has left the fan-out
    if (e < CREDIT_KEPT_FILL) env.await_outcome(0, member, 1'b0);
  end
  wait_filled(0);
  show_port(0, "before the command");

  other_cfg = group_cfg('0, '0, 1'b1, OP_ADD, CREDIT_KEPT_TENANT);
  gcmd_post(other, CMD_ENABLE);
  hold_credits(0, CREDIT_HOLD, replays, 1'b1, "enable");
  freed = env.cycle;
  gcmd_wait(freed, "the entries were freed", FREED_ANSWER_BOUND, other, CMD_ENABLE, other_cfg, "enable");

  expect_messages(0, expected);
  env.await_outcome(0, member, 1'b0);
  expect_port_up(0, replays, "after the hold");
  env.check_group(0, other);
  env.check_group(0, g);
endtask

// The far end of the parent port keeps its entries through the hold, with CMD_READ of one of the groups
// written at its start. A command is granted only while the parent route has a free replay entry, so the
// read must stay unanswered through the hold and be answered soon after the entries are freed.
task automatic test_credit_kept_cmd_read();
  int groups[CREDIT_KEPT_FILL];
  msg_t expected[$];
  logic [31:0] replays;
  longint freed;
  boot(1'b0);
  read_replays(PORT_PARENT, replays);
  fill_parent(groups, expected);
  show_port(PORT_PARENT, "before the command");

  gcmd_post(groups[0], CMD_READ);
  hold_credits(PORT_PARENT, CREDIT_HOLD, replays, 1'b1, "read");
  freed = env.cycle;
  gcmd_wait(freed, "the entries were freed", FREED_ANSWER_BOUND, groups[0], CMD_READ, '0, "read");
  expect_read_back(groups[0], 1'b0);

  expect_messages(PORT_PARENT, expected);
  expect_port_up(PORT_PARENT, replays, "after the hold");
  foreach (groups[k]) env.check_group(0, groups[k]);
endtask

// The parent port is filled as in credit_kept_cmd_read, and the hub's PHY then stops after the first beat of
// a flit, with CMD_READ written behind it. The port must go down CREDIT_DOWN_CYCLES after that beat with
// REG_RETRY_LIMIT replays counted, and the read must then be answered.
task automatic test_phy_stuck_cmd_read();
  int groups[CREDIT_KEPT_FILL];
  msg_t expected[$];
  logic [31:0] replays;
  logic [31:0] replays_after;
  logic [31:0] status;
  logic [11:0] expected_fault;
  longint last_beat;
  longint down;
  longint waited;
  longint started;
  boot(1'b0);
  read_replays(PORT_PARENT, replays);
  fill_parent(groups, expected);
  expect_port_up(PORT_PARENT, replays, "after the fill");
  env.reg_write(0, REG_IRQ_EN, 32'(1) << PORT_PARENT);
  env.check(env.lite_vif[0].irq === 1'b0, "irq_o high before the PHY stopped");

  // stop in the cycle after the first beat of the next flit, so that the hub holds its second beat
  waited = 0;
  do begin
    @(posedge clk);
    #1;
    waited++;
  end while (!(hub_tx_beats[PORT_PARENT] == 1 && hub_tx_window[PORT_PARENT].cycle[FLIT_BEATS-1] == now) &&
             waited < 1000);
  env.check(waited < 1000, "the hub sent no flit on the parent port within 1000 cycles");
  hub_tx_stop[PORT_PARENT] = 1;
  last_beat = now;
  env.wait_cycles(20);
  gcmd_post(groups[0], CMD_READ);

  waited = 0;
  while (env.lite_vif[0].irq !== 1'b1 && waited < 2 * CREDIT_DOWN_CYCLES) begin
    @(posedge clk);
    #1;
    waited++;
  end
  down = now;
  env.check(env.lite_vif[0].irq === 1'b1, $sformatf("parent port not down %0d cycles after the PHY stopped",
                                                    down - last_beat));
  $display("phy stuck: REG_FAULT bit %0d set %0d cycles after the last beat taken, %0d expected", PORT_PARENT,
           down - last_beat, CREDIT_DOWN_CYCLES);
  env.check(down - last_beat >= CREDIT_DOWN_CYCLES - DOWN_SLACK && down - last_beat <= CREDIT_DOWN_CYCLES +
            DOWN_SLACK, $sformatf("parent port down %0d cycles after its last beat, expected %0d", down - last_beat,
                                  CREDIT_DOWN_CYCLES));
  gcmd_wait(env.cycle, "the port went down", DOWN_ANSWER_BOUND, groups[0], CMD_READ, '0, "phy stuck");
  expect_read_back(groups[0], 1'b1);

  // the sweep aborts every group on the parent route
  env.model.link_down(1, 0, env.cycle);
  read_replays(PORT_PARENT, replays_after);
  env.check(replays_after - replays == RETRY_LIMIT_RESET, $sformatf(
            "%0d replays counted before the link-down, expected %0d", replays_after - replays, RETRY_LIMIT_RESET));
  env.reg_read(0, env.link_reg(PORT_PARENT, REG_LINK_STATUS), status);
  env.check(link_state_e'(status[1:0]) != LINK_ACTIVE, "parent port ACTIVE after REG_FAULT showed it down");
  started = env.cycle;
  do env.reg_read(0, REG_STATUS, status); while (status[2] && env.cycle - started < 4000);
  env.check(!status[2], "link-fault sweep still running 4000 cycles after the link-down");
  expected_fault = env.model.fault[0];
  expected_fault[FAULT_ROUTE_LOST] = BACKUP_EN;
  env.reg_expect(0, REG_FAULT, 32'(expected_fault), 32'hfff);
  foreach (groups[k]) begin
    env.check(env.model.mem[0][k].outcome == OUT_ABORT_LINK, $sformatf("member %0d: the model did not abort it", k));
    env.await_outcome(0, k, 1'b0);
    env.check_group(0, groups[k]);
  end

  // the PHY takes beats again and the port comes back
  hub_tx_stop[PORT_PARENT] = 0;
  env.wait_link(0, PORT_PARENT, LINK_ACTIVE);
  waited = 0;
  while (far_status[PORT_PARENT].state != LINK_ACTIVE && waited < 5000) begin
    @(posedge clk);
    waited++;
  end
  env.check(far_status[PORT_PARENT].state == LINK_ACTIVE, "far end of the parent port not ACTIVE again");
  env.check_wakes(0);
endtask

// Root groups with no members and child port p complete on ARRIVEs from p's far end, which keeps its entries
// for CREDIT_HOLD_RELEASES cycles from its eighth RELEASE on. The port must stay up, and every RELEASE must
// then reach the far end in order.
task automatic test_credit_kept_releases();
  localparam int GROUPS = 24;
  int port;
  int groups[GROUPS];
  msg_t expected[$];
  logic [31:0] replays;
  int waited;
  boot(1'b0);
  port = $urandom_range(NUM_CHILDREN - 1, 0);
  foreach (groups[k]) begin
    groups[k] = pick_group();
    setup_group(groups[k], OP_ADD, '0, NUM_CHILDREN'(1) << port, 1'b1, CREDIT_KEPT_TENANT);
  end
  read_replays(port, replays);
  far_keep[port] = 1;

  foreach (groups[k]) begin
    logic [DATA_W-1:0] operand = {$urandom, $urandom};
    expected.push_back(expected_msg(FLIT_RELEASE, groups[k], ddb_model::combine(OP_ADD, ddb_model::identity(OP_ADD),
                                                                                 operand)));
    send_arrive(port, groups[k], operand);
    env.check(env.model.grp[0][groups[k]].releases == 1, $sformatf("group %0d: not released in the model",
                                                                   groups[k]));
  end
  waited = 0;
  while (far_next_seq[port] < RX_DEPTH && waited < 5000) begin
    @(posedge clk);
    waited++;
  end
  env.check(far_next_seq[port] == RX_DEPTH, $sformatf("port %0d: far end took %0d RELEASEs, expected %0d", port,
                                                      far_next_seq[port], RX_DEPTH));
  show_port(port, "at the eighth RELEASE");

  hold_credits(port, CREDIT_HOLD_RELEASES, replays, 1'b0, "releases");
  expect_messages(port, expected);
  expect_port_up(port, replays, "after the hold");
  foreach (groups[k]) env.check_group(0, groups[k]);
endtask
