// Every timer of the hub ends its own waits within (REG_RETRY_LIMIT + 1) x (REG_REPLAY_TIMER + 1) +
// REG_IDLE_DOWN cycles, about 1,500 at the reset values, so a REG_GCMD write must be answered well inside this.
localparam int CREDIT_KEPT_BOUND = 20000;
localparam logic [TENANT_W-1:0] CREDIT_KEPT_TENANT = 4'h3;

// messages a port takes before its far end's buffer and then its own replay entries are full
localparam int CREDIT_KEPT_FILL = RX_DEPTH + REPLAY_DEPTH;

// link state and free replay entries of a port, for the log
task automatic show_port(int p, string what);
  link_state_e state;
  env.link_state(0, p, state);
  $display("%s: port %0d link %s, far end %s, %0d free replay entries, %0d fan-out jobs", what, p, state.name(),
           far_status[p].state.name(), u_hub0.u_hub.tx_free[p], u_hub0.u_hub.u_fanout.count_q);
endtask

// REG_GCMD write whose B response must come within the bound. A write left unanswered keeps the
// configuration slave, so the test ends there.
task automatic gcmd_within(int g, cmd_e cmd, gcfg_t cfg, int p, string what);
  logic [1:0] resp;
  bit answered = 0;
  longint start = env.cycle;
  fork
    begin
      env.lite[0].write(REG_GCMD, {20'h0, 4'(cmd), 8'(g)}, resp);
      answered = 1;
    end
  join_none
  while (!answered && env.cycle - start < CREDIT_KEPT_BOUND) @(posedge clk);
  if (!answered) begin
    string state = (u_hub0.u_hub.link_active[p] && far_status[p].state == LINK_ACTIVE) ? "ACTIVE" : "not ACTIVE";
    env.fail($sformatf(
             "%s: %s of group %0d not answered after %0d cycles, port %0d %s at both ends with %0d free entries, %0d fan-out jobs",
             what, cmd.name(), g, CREDIT_KEPT_BOUND, p, state, u_hub0.u_hub.tx_free[p],
             u_hub0.u_hub.u_fanout.count_q));
    env.finish();
  end
  begin
    bit ok = env.model.command(0, g, cmd, cfg, env.cycle);
    env.check(resp == (ok ? AXI_OKAY : AXI_SLVERR), $sformatf("%s: %s of group %0d answered %0d, model %s", what,
                                                              cmd.name(), g, resp, ok ? "accepts" : "refuses"));
  end
endtask

// The far end of child port 0 acknowledges every flit and keeps its link up with keep-alive NULLs, but never
// frees a receive entry. Group g releases onto port 0 until its eight flits are acknowledged, eight more
// wait in the replay entries and one job waits at the head of the fan-out. CMD_ENABLE of another group,
// which uses no port, must still be answered within the bound.
task automatic test_credit_kept_start_wait();
  int g;
  int other;
  int member = 3;
  gcfg_t other_cfg;
  boot(1'b0);
  g = pick_group();
  other = pick_group();
  setup_group(g, OP_ADD, 64'(1) << member, 4'b0001, 1'b1, CREDIT_KEPT_TENANT);
  env.model.abort_tolerated[0][g] = 1'b1;
  far_keep[0] = 1;

  for (int e = 0; e <= CREDIT_KEPT_FILL; e++) begin
    logic [1:0] resp;
    env.arrive(0, member, g, {$urandom, $urandom}, 1'b0, resp, CREDIT_KEPT_TENANT);
    env.check(resp == AXI_OKAY, $sformatf("episode %0d: member %0d refused", e, member));
    send_arrive(0, g, {$urandom, $urandom});
    env.await_outcome(0, member, 1'b0);
  end

  // longer than every link timer of the hub
  env.wait_cycles(3000);
  show_port(0, "before the command");

  other_cfg = group_cfg('0, '0, 1'b1, OP_ADD, CREDIT_KEPT_TENANT);
  gcmd_within(other, CMD_ENABLE, other_cfg, 0, "enable");
endtask

// The far end of the parent port acknowledges every flit and keeps its link up, but never frees a receive
// entry. Sixteen non-root groups complete and send their ARRIVEs up, which takes every replay entry of the
// port. CMD_READ changes nothing and sends nothing, and must still be answered within the bound.
task automatic test_credit_kept_cmd_read();
  int groups[CREDIT_KEPT_FILL];
  boot(1'b0);
  foreach (groups[k]) begin
    groups[k] = pick_group();
    setup_group(groups[k], OP_ADD, 64'(1) << k, 4'b0000, 1'b0, CREDIT_KEPT_TENANT);
    env.model.abort_tolerated[0][groups[k]] = 1'b1;
  end
  far_keep[PORT_PARENT] = 1;

  foreach (groups[k]) begin
    logic [1:0] resp;
    env.arrive(0, k, groups[k], {$urandom, $urandom}, 1'b0, resp, CREDIT_KEPT_TENANT);
    env.check(resp == AXI_OKAY, $sformatf("member %0d refused", k));
  end

  env.wait_cycles(3000);
  show_port(PORT_PARENT, "before the command");

  gcmd_within(groups[0], CMD_READ, '0, PORT_PARENT, "read");
endtask
