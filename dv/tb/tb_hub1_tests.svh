// a variable loop bound, so that Verilator does not unroll the member loops
int member_count = NUM_MEMBERS;

// common steps

task automatic wait_workers(int limit = 400000);
  env.wait_workers(limit);
endtask

task automatic wait_init(int limit = 8 * NUM_GROUPS + 200);
  logic [31:0] status;
  int polls = 0;
  do begin
    env.reg_read(0, REG_STATUS, status);
    polls++;
  end while (!status[0] && polls < limit / 4);
  env.check(status[0], "init_done never set");
endtask

task automatic release_reset(int hold = 8);
  repeat (hold) @(posedge clk);
  @(negedge clk);
  #($urandom_range(3, 1));
  rst_n = 1'b1;
  env.monitors_on[0] = 1;
endtask

task automatic boot();
  release_reset();
  wait_init();
endtask

// an asynchronous reset at a random point of the cycle, with the model reset too
task automatic hub_reset(int hold = 6);
  env.kill_workers();
  #($urandom_range(9, 1));
  rst_n = 1'b0;
  env.monitors_on[0] = 0;
  env.axi[0].stop();
  env.lite[0].stop();
  env.model.reset_hub(0);
  env.clear_hub_tracking(0);
  repeat (hold) @(posedge clk);
  @(negedge clk);
  #($urandom_range(3, 1));
  rst_n = 1'b1;
  env.axi[0].start();
  env.monitors_on[0] = 1;
endtask

function automatic void shuffle_members(ref int members[$]);
  members.delete();
  for (int m = 0; m < member_count; m++) members.push_back(m);
  members.shuffle();
endfunction

function automatic int random_group(ref bit used[NUM_GROUPS]);
  int g;
  do g = $urandom_range(NUM_GROUPS - 1, 0); while (used[g]);
  used[g] = 1;
  return g;
endfunction

function automatic gcfg_t root_cfg(logic [NUM_MEMBERS-1:0] members, op_e op, logic [TENANT_W-1:0] tenant);
  gcfg_t cfg = '0;
  cfg.member_mask = members;
  cfg.root = 1'b1;
  cfg.op = op;
  cfg.tenant = tenant;
  return cfg;
endfunction

task automatic spawn_member(int m, int g, int episodes, int max_gap, int wait_mode);
  env.spawn_member(0, m, g, episodes, 0, max_gap, wait_mode);
endtask

// groups over disjoint random member sets, one per operator
task automatic setup_op_groups(ref op_e ops[$], ref int group_of[NUM_MEMBERS], input int max_size);
  int members[$];
  bit used[NUM_GROUPS];
  shuffle_members(members);
  foreach (group_of[m]) group_of[m] = -1;
  foreach (ops[i]) begin
    logic [NUM_MEMBERS-1:0] mask = '0;
    int size = $urandom_range(max_size, 1);
    int g = random_group(used);
    for (int k = 0; k < size && members.size() > 0; k++) begin
      int m = members.pop_front();
      mask[m] = 1'b1;
      group_of[m] = g;
    end
    env.configure(0, g, root_cfg(mask, ops[i], TENANT_W'($urandom)));
  end
endtask

function automatic void all_ops(ref op_e ops[$]);
  ops = {OP_NONE, OP_ADD, OP_MIN_S, OP_MIN_U, OP_MAX_S, OP_MAX_U, OP_AND, OP_OR, OP_XOR};
  if (FP32_EN) ops.push_back(OP_FMAX);
endfunction

task automatic check_all_groups();
  for (int g = 0; g < NUM_GROUPS; g++)
    if (env.model.grp[0][g].state != GS_DISABLED || env.model.grp[0][g].member_mask != 0) env.check_group(0, g);
  env.check_wakes(0);
endtask

// tests

task automatic test_reset_and_init();
  logic [1:0] resp;
  logic [31:0] id;
  member_status_t status;
  gcfg_t cfg;
  logic [DATA_W-1:0] operand = {$urandom, $urandom};

  // accesses presented in the first cycle after reset ends are held, then served
  release_reset();
  fork
    begin
      env.reg_read(0, REG_ID, id);
      env.check(id == HUB_ID, $sformatf("REG_ID %08h", id));
    end
    env.arrive(0, 5, 7, 64'h1234, 1'b1, resp, 4'h0);
    env.read_status(0, 9, status);
  join
  env.check(status == '0, $sformatf("member 9 status after reset %h", status));
  env.read_status(0, 5, status);

  // a group command before init ends waits for the sweep
  cfg = root_cfg(64'h1, OP_ADD, 4'h3);
  env.configure(0, 0, cfg);
  wait_init();

  env.reg_expect(0, REG_BUILD, {6'h0, BACKUP_EN, FP32_EN, 8'(NUM_MEMBERS), 16'(NUM_GROUPS)});
  env.reg_expect(0, REG_STATUS, 32'h1);
  env.reg_expect(0, REG_ROUTE, 32'h0);
  env.reg_expect(0, REG_FAULT, 32'h0);
  env.reg_expect(0, REG_IRQ_EN, 32'h0);
  env.reg_expect(0, REG_PRESCALE, 32'(PRESCALE_RESET));
  env.reg_expect(0, REG_TIMEOUT0, 32'(TIMEOUT_RESET));
  env.reg_expect(0, REG_TIMEOUT1, 32'(TIMEOUT_RESET));
  env.reg_expect(0, REG_TIMEOUT2, 32'(TIMEOUT_RESET));
  env.reg_expect(0, REG_REPLAY_TIMER, 32'(REPLAY_TIMER_RESET));
  env.reg_expect(0, REG_RETRY_LIMIT, 32'(RETRY_LIMIT_RESET));
  env.reg_expect(0, REG_KEEPALIVE, 32'(KEEPALIVE_RESET));
  env.reg_expect(0, REG_IDLE_DOWN, 32'(IDLE_DOWN_RESET));
  env.reg_expect(0, REG_STALE_COUNT, 32'h0);
  env.reg_expect(0, REG_PROTO_COUNT, 32'h0);
  env.reg_expect(0, REG_TIMEOUT_COUNT, 32'h0);
  for (int p = 0; p < NUM_PORTS; p++) begin
    logic [LITE_ADDR_W-1:0] base = REG_LINK_BASE + LITE_ADDR_W'(p) * REG_LINK_STRIDE;
    env.reg_expect(0, base + REG_LINK_CTRL, 32'h0);
    env.reg_expect(0, base + REG_LINK_STATUS, 32'h0, 32'hf);
    env.reg_expect(0, base + REG_LINK_CRC_ERR, 32'h0);
    env.reg_expect(0, base + REG_LINK_REPLAYS, 32'h0);
  end
  env.check(env.lite_vif[0].irq === 1'b0, "irq_o set after reset");
  env.check(env.axi_vif[0].wake === '0, "wake_o set after reset");

  // unconfigured groups read back disabled and empty
  for (int k = 0; k < 8; k++) env.check_group(0, (k == 0) ? NUM_GROUPS - 1 : $urandom_range(NUM_GROUPS - 1, 1));

  // the group configured during init works
  env.arrive(0, 0, 0, operand, 1'b1, resp, 4'h3);
  env.await_outcome(0, 0, 1'b1);
  env.check_group(0, 0);
  env.check_wakes(0);
endtask

task automatic test_cfg_program_readback();
  bit used[NUM_GROUPS];
  int groups[$];
  op_e ops[$];
  boot();
  all_ops(ops);

  // random configurations read back
  for (int k = 0; k < 24; k++) begin
    bit ok;
    gcfg_t cfg;
    int g = random_group(used);
    cfg.member_mask = {$urandom, $urandom};
    cfg.child_mask = 4'($urandom);
    cfg.root = 1'($urandom);
    cfg.op = ops[$urandom_range(ops.size() - 1, 0)];
    cfg.tenant = 4'($urandom);
    cfg.timeout_sel = 2'($urandom);
    cfg.epoch = 3'($urandom);
    cfg.sense = 1'($urandom);
    env.group_command(0, g, CMD_WRITE, cfg, ok);
    env.check_group(0, g);
    if (k % 2) begin
      cfg.epoch = 3'($urandom);
      cfg.sense = 1'($urandom);
      env.group_command(0, g, CMD_SET_EPOCH, cfg, ok);
      env.check_group(0, g);
    end
    groups.push_back(g);
  end

  // operators that this build does not support are refused and change nothing
  begin
    bit ok;
    gcfg_t cfg = root_cfg(64'hff, OP_FADD, 4'h1);
    env.group_command(0, groups[0], CMD_WRITE, cfg, ok);
    cfg.op = op_e'(4'd11);
    env.group_command(0, groups[0], CMD_WRITE, cfg, ok);
    cfg.op = op_e'(4'd15);
    env.group_command(0, groups[0], CMD_WRITE, cfg, ok);
    env.check_group(0, groups[0]);
  end

  // enable half and read back the reloaded episode state
  foreach (groups[i]) begin
    if (i % 2) continue;
    env.group_cmd(0, groups[i], CMD_ENABLE);
    env.check_group(0, groups[i]);
  end

  // every command in every reachable state
  for (int state = 0; state < 3; state++) begin
    for (int c = int'(CMD_NOP); c <= int'(CMD_SET_EPOCH) + 1; c++) begin
      bit ok;
      int m = (2 * c) % NUM_MEMBERS;
      gcfg_t cfg = root_cfg(64'h3 << m, OP_ADD, 4'h2);
      int g = random_group(used);
      cfg.timeout_sel = 2'd1;
      env.configure(0, g, cfg);
      if (state == 0) env.group_cmd(0, g, CMD_DISABLE);
      if (state == 2) begin
        env.reg_write(0, REG_PRESCALE, PRESCALE_MIN);
        env.reg_write(0, REG_TIMEOUT0, 1);
        force_timeout(g, m);
      end
      cfg = root_cfg({$urandom, $urandom}, OP_XOR, 4'($urandom));
      cfg.epoch = 3'($urandom);
      cfg.sense = 1'($urandom);
      env.group_command(0, g, cmd_e'(c), cfg, ok);
      env.check_group(0, g);
    end
  end
  check_all_groups();
endtask

// one member of g arrives and waits until the group times out
task automatic force_timeout(int g, int m);
  logic [1:0] resp;
  env.model.abort_tolerated[0][g] = 1'b1;
  env.arrive(0, m, g, 64'h55, 1'b1, resp, env.model.grp[0][g].tenant);
  repeat (4 * NUM_GROUPS + 8 * PRESCALE_MIN) @(posedge clk);
  env.model.abort_group(0, g, CAUSE_TIMEOUT, -1, env.cycle);
  env.model.abort_tolerated[0][g] = 1'b0;
  env.await_outcome(0, m, 1'b1);
endtask

task automatic test_arrive_all_ops();
  op_e ops[$];
  int group_of[NUM_MEMBERS];
  boot();
  all_ops(ops);
  setup_op_groups(ops, group_of, 6);
  for (int m = 0; m < member_count; m++) if (group_of[m] >= 0) spawn_member(m, group_of[m], 6, 20, 2);
  wait_workers();
  check_all_groups();
endtask

task automatic test_arrive_back_to_back();
  bit used[NUM_GROUPS];
  int members[$];
  logic [NUM_MEMBERS-1:0] mask = '0;
  int size = NUM_MEMBERS / 2;
  int g;
  boot();
  env.axi[0].quiet_timing();
  shuffle_members(members);
  g = random_group(used);
  for (int k = 0; k < size; k++) mask[members[k]] = 1'b1;
  env.configure(0, g, root_cfg(mask, OP_ADD, 4'h9));
  for (int k = 0; k < size; k++) spawn_member(members[k], g, 8, 0, 1);
  wait_workers();

  // two groups interleaved beat by beat
  begin
    logic [NUM_MEMBERS-1:0] mask_b = '0;
    int g2 = random_group(used);
    for (int k = size; k < size + size / 2; k++) mask_b[members[k]] = 1'b1;
    env.configure(0, g2, root_cfg(mask_b, OP_XOR, 4'h9));
    for (int k = 0; k < size + size / 2; k++) spawn_member(members[k], (k < size) ? g : g2, 6, 0, 1);
    wait_workers();
  end
  check_all_groups();
endtask

// a member arrives for episode n+1 a few cycles after the release of episode n
task automatic test_arrive_next_episode();
  bit used[NUM_GROUPS];
  int members[$];
  boot();
  env.axi[0].quiet_timing();
  shuffle_members(members);
  for (int size = 1; size <= 4; size++) begin
    logic [NUM_MEMBERS-1:0] mask = '0;
    int g = random_group(used);
    int group_members[$];
    for (int k = 0; k < size; k++) begin
      group_members.push_back(members.pop_front());
      mask[group_members[k]] = 1'b1;
    end
    env.configure(0, g, root_cfg(mask, OP_ADD, 4'h1));
    for (int delay = 0; delay < 4; delay++) begin
      foreach (group_members[k]) env.spawn_member(0, group_members[k], g, 4, delay, delay, 1, 0);
      wait_workers();
      foreach (group_members[k]) env.await_outcome(0, group_members[k], 1'b1);
    end
  end
  check_all_groups();
endtask

task automatic test_axi_errors();
  logic [1:0] resp;
  member_status_t status;
  logic [DATA_W-1:0] result;
  int g = 3;
  boot();
  env.configure(0, g, root_cfg(64'h6, OP_ADD, 4'h4));

  // member 1 released with its wake high; member 2 pending
  env.arrive(0, 1, g, 64'h11, 1'b1, resp, 4'h4);
  env.arrive(0, 2, g, 64'h22, 1'b1, resp, 4'h4);
  while (env.axi_vif[0].wake[1] !== 1'b1) @(posedge clk);
  env.arrive(0, 2, g, 64'h33, 1'b1, resp, 4'h4);
  env.wait_cycles(20);

  for (int m = 1; m <= 2; m++) begin
    for (int kind = 0; kind < 8; kind++) begin
      ddb_axi_req req = env.make_write(m, ADDR_WAIT + 16'(8 * g), 64'hbad, 4'h4);
      case (kind)
        0: req.addr = ADDR_RESULT;
        1: req.addr = ADDR_ARRIVE + 16'(8 * g) + 16'h4;
        2: begin
          req.len = 8'd3;
          for (int b = 0; b < 3; b++) begin
            req.wdata.push_back(64'hbad);
            req.wstrb.push_back('1);
          end
        end
        3: req.wstrb[0] = 8'h0f;
        4: req.size = 3'd2;
        5: req.burst = 2'b10;
        6: req.burst = 2'b11;
        default: req.addr = 16'h2000 + 16'(8 * $urandom_range(255, 0));
      endcase
      env.transfer(0, req);
    end

    // reads
    for (int kind = 0; kind < 5; kind++) begin
      ddb_axi_req req = env.make_read(m, ADDR_RESULT);
      case (kind)
        0: req.addr = ADDR_ARRIVE;
        1: req.addr = 16'h1010;
        2: req.len = 8'd3;
        3: req.size = 3'd2;
        default: req.addr = ADDR_STATUS + 16'h4;
      endcase
      env.transfer(0, req);
    end
  end

  // member indices and groups past the build size only exist in the smaller builds
  if (NUM_MEMBERS < 64) begin
    ddb_axi_req req = env.make_write(NUM_MEMBERS + 1, ADDR_ARRIVE + 16'(8 * g), 64'h1, 4'h4);
    env.transfer(0, req);
    req = env.make_read(NUM_MEMBERS + 1, ADDR_STATUS);
    env.transfer(0, req);
  end
  if (NUM_GROUPS < 256) begin
    ddb_axi_req req = env.make_write(1, ADDR_ARRIVE + 16'(8 * NUM_GROUPS), 64'h1, 4'h4);
    env.transfer(0, req);
  end

  env.check_wakes(0);
  env.read_status(0, 2, status);
  env.check(status.pending, "member 2 lost its pending arrival to a refused access");
  env.arrive(0, 1, g, 64'h44, 1'b0, resp, 4'h4);
  env.await_outcome(0, 1, 1'b0);
  env.await_outcome(0, 2, 1'b1);

  // refused accesses mixed with arrivals under backpressure
  for (int k = 0; k < 40; k++) begin
    automatic int kk = k;
    env.active_workers++;
    fork
      begin
        ddb_axi_req req;
        env.workers.push_back(process::self());
        req = env.make_write(8 + kk, ADDR_ARRIVE + 16'(8 * (kk % 4)), 64'(kk), 4'h4);
        if (kk % 3 == 0) req.wstrb[0] = 8'hfe;
        if (kk % 3 == 1) req.addr = 16'h3000;
        env.transfer(0, req);
        env.active_workers--;
      end
    join_none
  end
  #0;
  wait_workers();
  check_all_groups();
endtask

task automatic test_busy_refusal();
  logic [1:0] resp;
  member_status_t status;
  int g = 10;
  int g2 = 11;
  boot();
  env.configure(0, g, root_cfg(64'h7, OP_ADD, 4'h5));
  env.configure(0, g2, root_cfg(64'h38, OP_OR, 4'h5));

  // a counted member arriving again, on its own group and on another
  env.arrive(0, 0, g, 64'h100, 1'b0, resp, 4'h5);
  env.arrive(0, 0, g, 64'h200, 1'b1, resp, 4'h5);
  env.arrive(0, 0, g2, 64'h300, 1'b1, resp, 4'h5);
  env.arrive(0, 0, g, 64'h400, 1'b0, resp, 4'h0);
  env.read_status(0, 0, status);
  begin
    logic [DATA_W-1:0] result;
    env.read_result(0, 0, result);
  end

  // two arrivals back to back: the second finds the first still queued
  env.axi[0].quiet_timing();
  for (int k = 0; k < 6; k++) begin
    ddb_axi_req first = env.make_write(1, ADDR_WAIT + 16'(8 * g), 64'h10 + 64'(k), 4'h5);
    ddb_axi_req second = env.make_write(1, ADDR_ARRIVE + 16'(8 * g), 64'h20 + 64'(k), 4'h5);
    env.axi[0].submit(first);
    env.axi[0].submit(second);
    while (!(first.done && second.done)) @(posedge clk);
    if (k == 0) begin
      env.arrive(0, 2, g, 64'h1000, 1'b1, resp, 4'h5);
      env.await_outcome(0, 0, 1'b0);
      env.await_outcome(0, 1, 1'b1);
      env.await_outcome(0, 2, 1'b1);
    end else begin
      env.arrive(0, 0, g, 64'h1, 1'b0, resp, 4'h5);
      env.arrive(0, 2, g, 64'h2, 1'b1, resp, 4'h5);
      env.await_outcome(0, 1, 1'b1);
      env.await_outcome(0, 0, 1'b0);
      env.await_outcome(0, 2, 1'b1);
    end
  end

  // episodes in which the counted members try again before the last member arrives
  env.axi[0].random_timing();
  for (int e = 0; e < 10; e++) begin
    bit waiting[6];
    for (int m = 3; m < 5; m++) begin
      waiting[m] = 1'($urandom);
      env.arrive(0, m, g2, ddb_env::random_operand(OP_OR), waiting[m], resp, 4'h5);
    end
    repeat ($urandom_range(4, 1)) begin
      int m = $urandom_range(4, 3);
      env.arrive(0, m, g2, ddb_env::random_operand(OP_OR), 1'($urandom), resp, 4'h5);
      if ($urandom % 2) begin
        member_status_t early;
        env.read_status(0, m, early);
      end
    end
    waiting[5] = 1'($urandom);
    env.arrive(0, 5, g2, ddb_env::random_operand(OP_OR), waiting[5], resp, 4'h5);
    for (int m = 3; m < 6; m++) env.await_outcome(0, m, waiting[m]);
  end
  check_all_groups();
endtask

// reads of result and status at swept offsets around a release
task automatic test_result_read_race();
  int g = 20;
  boot();
  env.axi[0].quiet_timing();
  env.configure(0, g, root_cfg(64'h3, OP_ADD, 4'h6));
  for (int offset = 0; offset < 24; offset++) begin
    logic [1:0] resp;
    bit seen_settled = 0;
    env.arrive(0, 0, g, ddb_env::random_operand(OP_ADD), 1'b1, resp, 4'h6);
    fork
      env.arrive(0, 1, g, ddb_env::random_operand(OP_ADD), 1'b0, resp, 4'h6);
      begin
        repeat (offset) @(posedge clk);
        repeat (6) begin
          member_status_t status;
          logic [DATA_W-1:0] result;
          env.read_status(0, 0, status);
          env.check(!(seen_settled && status.pending), "status went back to pending after showing the release");
          if (!status.pending) seen_settled = 1;
          env.read_result(0, 0, result);
        end
      end
    join
    env.await_outcome(0, 0, 1'b0);
    env.await_outcome(0, 1, 1'b0);
  end
  check_all_groups();
endtask

// one status read sampled near the release must not clear a wake that rises after it
task automatic test_wake_read_race();
  int g = 21;
  int before_release = 0;
  boot();
  env.axi[0].quiet_timing();
  env.configure(0, g, root_cfg(64'h3, OP_MAX_U, 4'h7));
  for (int offset = 0; offset < 30; offset++) begin
    logic [1:0] resp;
    member_status_t status;
    env.arrive(0, 0, g, 64'(offset), 1'b1, resp, 4'h7);
    fork
      env.arrive(0, 1, g, 64'(offset * 3), 1'b0, resp, 4'h7);
      begin
        repeat (offset / 2) @(posedge clk);
        env.read_status(0, 0, status);
      end
    join
    repeat (40) @(posedge clk);
    before_release += status.pending;
    if (status.pending)
      env.check(env.axi_vif[0].wake[0] === 1'b1, $sformatf("offset %0d: wake low after a read that showed pending",
                                                           offset));
    else
      env.check(env.axi_vif[0].wake[0] === 1'b0, $sformatf("offset %0d: wake high after a read that showed the release",
                                                           offset));
    env.check_wakes(0);
    env.await_outcome(0, 0, 1'b0);
    env.await_outcome(0, 1, 1'b0);
  end
  $display("wake_read_race: %0d reads sampled before the release, %0d after", before_release, 30 - before_release);
  env.check(before_release > 0 && before_release < 30, "the offsets never straddled the release");
  check_all_groups();
endtask

task automatic test_reg_limits();
  logic [31:0] data;
  boot();

  // prescaler: 0 stops the tick, 1..PRESCALE_MIN-1 are refused
  env.reg_write(0, REG_PRESCALE, 0);
  env.reg_expect(0, REG_PRESCALE, 0);
  env.reg_write(0, REG_PRESCALE, 1, AXI_SLVERR);
  env.reg_write(0, REG_PRESCALE, PRESCALE_MIN - 1, AXI_SLVERR);
  env.reg_expect(0, REG_PRESCALE, 0);
  env.reg_write(0, REG_PRESCALE, PRESCALE_MIN);
  env.reg_expect(0, REG_PRESCALE, PRESCALE_MIN);
  env.reg_write(0, REG_PRESCALE, 32'hff_ffff);
  env.reg_expect(0, REG_PRESCALE, 32'hff_ffff);
  env.reg_write(0, REG_PRESCALE, $urandom_range(PRESCALE_MIN - 1, 2), AXI_SLVERR);
  env.reg_expect(0, REG_PRESCALE, 32'hff_ffff);

  // timeouts: TIMEOUT_MIN..TIMEOUT_MAX
  for (int t = 0; t < NUM_TIMEOUTS; t++) begin
    logic [LITE_ADDR_W-1:0] addr = REG_TIMEOUT0 + LITE_ADDR_W'(4 * t);
    int value = $urandom_range(TIMEOUT_MAX, TIMEOUT_MIN);
    env.reg_write(0, addr, 0, AXI_SLVERR);
    env.reg_expect(0, addr, TIMEOUT_RESET);
    env.reg_write(0, addr, TIMEOUT_MIN);
    env.reg_expect(0, addr, TIMEOUT_MIN);
    env.reg_write(0, addr, TIMEOUT_MAX);
    env.reg_expect(0, addr, TIMEOUT_MAX);
    env.reg_write(0, addr, TIMEOUT_MAX + 1, AXI_SLVERR);
    env.reg_write(0, addr, 4095, AXI_SLVERR);
    env.reg_expect(0, addr, TIMEOUT_MAX);
    env.reg_write(0, addr, value);
    env.reg_expect(0, addr, value);
  end

  // plain read-write fields
  begin
    logic [15:0] replay = 16'($urandom_range(65535, 1));
    logic [7:0] retry = 8'($urandom_range(255, 1));
    logic [15:0] keepalive = 16'($urandom_range(65535, 1));
    logic [15:0] idle = 16'($urandom_range(65535, 1));
    env.reg_write(0, REG_REPLAY_TIMER, 32'(replay));
    env.reg_write(0, REG_RETRY_LIMIT, 32'(retry));
    env.reg_write(0, REG_KEEPALIVE, 32'(keepalive));
    env.reg_write(0, REG_IDLE_DOWN, 32'(idle));
    env.reg_expect(0, REG_REPLAY_TIMER, 32'(replay), 32'hffff);
    env.reg_expect(0, REG_RETRY_LIMIT, 32'(retry), 32'hff);
    env.reg_expect(0, REG_KEEPALIVE, 32'(keepalive), 32'hffff);
    env.reg_expect(0, REG_IDLE_DOWN, 32'(idle), 32'hffff);
  end

  // route, interrupt enables and the write-one-to-clear fault register
  env.reg_write(0, REG_ROUTE, 1);
  env.reg_expect(0, REG_ROUTE, 32'(BACKUP_EN), 32'h1);
  env.reg_expect(0, REG_STATUS, {30'h0, BACKUP_EN, 1'b1}, 32'h3);
  env.reg_write(0, REG_ROUTE, 0);
  env.reg_expect(0, REG_STATUS, 32'h1, 32'h3);
  env.reg_write(0, REG_IRQ_EN, 32'hffff_ffff);
  env.reg_expect(0, REG_IRQ_EN, 32'h0000_0f3f);
  env.reg_write(0, REG_FAULT, 32'hfff);
  env.reg_expect(0, REG_FAULT, 32'h0, 32'hfff);
  env.check(env.lite_vif[0].irq === 1'b0, "irq_o with no fault");
  for (int c = 0; c < 3; c++) begin
    env.reg_write(0, REG_STALE_COUNT + LITE_ADDR_W'(4 * c), $urandom);
    env.reg_expect(0, REG_STALE_COUNT + LITE_ADDR_W'(4 * c), 0);
  end

  // refused accesses change nothing
  env.reg_write(0, REG_ID, 32'h1234, AXI_SLVERR);
  env.reg_write(0, REG_BUILD, 32'h0, AXI_SLVERR);
  env.reg_write(0, REG_STATUS, 32'h0, AXI_SLVERR);
  env.reg_write(0, 12'h018, 32'h1, AXI_SLVERR);
  env.reg_write(0, REG_PRESCALE + 12'h2, 32'h40, AXI_SLVERR);
  begin
    logic [1:0] resp;
    env.lite[0].write(REG_PRESCALE, 32'h40, resp, 4'h3);
    env.check(resp == AXI_SLVERR, "partial strobe write accepted");
    env.lite[0].write(REG_IRQ_EN, 32'h1, resp, 4'h1);
    env.check(resp == AXI_SLVERR, "partial strobe write accepted");
  end
  env.reg_expect(0, REG_PRESCALE, 32'hff_ffff);
  env.reg_expect(0, REG_IRQ_EN, 32'h0000_0f3f);
  env.reg_read_refused(0, 12'h018);
  env.reg_read_refused(0, 12'h002);
  env.reg_read_refused(0, 12'h0e0);
  env.reg_read_refused(0, 12'h128);
  env.reg_read_refused(0, 12'hffc);
  env.reg_expect(0, REG_ID, HUB_ID);

  // REG_GCMD reads the last command accepted; a refused write changes nothing
  env.reg_write(0, REG_GCMD, 32'h0000_0007);
  env.reg_expect(0, REG_GCMD, 32'h0000_0007, 32'hfff);
  env.reg_write(0, REG_GCMD, 32'h0000_0905, AXI_SLVERR);
  env.reg_expect(0, REG_GCMD, 32'h0000_0007, 32'hfff);

  // link control: retrain reads 0, a port with link-up low stays down
  for (int p = 0; p < NUM_PORTS; p++) begin
    logic [LITE_ADDR_W-1:0] base = REG_LINK_BASE + LITE_ADDR_W'(p) * REG_LINK_STRIDE;
    env.reg_write(0, base + REG_LINK_CTRL, 32'h3);
    env.reg_expect(0, base + REG_LINK_CTRL, 32'h1, 32'h3);
    env.wait_cycles(50);
    env.reg_expect(0, base + REG_LINK_STATUS, 32'h0, 32'hf);
    env.reg_write(0, base + REG_LINK_CTRL, 32'h0);
    env.reg_expect(0, base + REG_LINK_CTRL, 32'h0, 32'h3);
  end
  env.reg_expect(0, REG_FAULT, 32'h0, 32'hfff);

  // a timeout sets its fault bit and the interrupt follows FAULT & IRQ_EN
  env.reg_write(0, REG_IRQ_EN, 32'h0);
  env.reg_write(0, REG_PRESCALE, PRESCALE_MIN);
  env.reg_write(0, REG_TIMEOUT1, 2);
  begin
    gcfg_t cfg = root_cfg(64'h3, OP_ADD, 4'h0);
    cfg.timeout_sel = 2'd2;
    env.configure(0, 40, cfg);
    force_timeout(40, 0);
  end
  env.reg_expect(0, REG_FAULT, 32'(1 << FAULT_TIMEOUT), 32'hfff);
  env.reg_expect(0, REG_TIMEOUT_COUNT, 1);
  env.check(env.lite_vif[0].irq === 1'b0, "irq_o with the fault masked");
  env.reg_write(0, REG_IRQ_EN, 32'(1 << FAULT_TIMEOUT));
  env.wait_cycles(2);
  env.check(env.lite_vif[0].irq === 1'b1, "irq_o low with a timeout fault enabled");
  env.reg_write(0, REG_FAULT, 32'(1 << FAULT_PROTOCOL));
  env.wait_cycles(2);
  env.check(env.lite_vif[0].irq === 1'b1, "clearing another fault bit dropped irq_o");
  env.reg_write(0, REG_FAULT, 32'(1 << FAULT_TIMEOUT));
  env.wait_cycles(2);
  env.check(env.lite_vif[0].irq === 1'b0, "irq_o still set after the fault was cleared");
  env.reg_write(0, REG_TIMEOUT_COUNT, 0);
  env.reg_expect(0, REG_TIMEOUT_COUNT, 0);
  check_all_groups();
endtask

// arrivals refused by the engine, each reason in its order
task automatic test_arrive_refusals();
  logic [1:0] resp;
  int g = 50;
  gcfg_t cfg = root_cfg(64'hf0, OP_MIN_S, 4'ha);
  boot();
  env.configure(0, g, cfg);
  env.arrive(0, 4, g, 64'h1, 1'b1, resp, 4'hb);
  env.await_outcome(0, 4, 1'b0);
  env.arrive(0, 1, g, 64'h1, 1'b1, resp, 4'ha);
  env.await_outcome(0, 1, 1'b0);
  env.arrive(0, 1, g, 64'h1, 1'b0, resp, 4'hb);
  env.await_outcome(0, 1, 1'b0);
  env.arrive(0, 5, g + 1, 64'h1, 1'b1, resp, 4'h0);
  env.await_outcome(0, 5, 1'b0);

  // aborted group: refused until re-armed
  env.reg_write(0, REG_PRESCALE, PRESCALE_MIN);
  env.reg_write(0, REG_TIMEOUT2, 1);
  cfg.timeout_sel = 2'd3;
  env.configure(0, g + 2, cfg);
  force_timeout(g + 2, 6);
  env.check_group(0, g + 2);
  env.arrive(0, 7, g + 2, 64'h1, 1'b1, resp, 4'ha);
  env.await_outcome(0, 7, 1'b0);
  env.arrive(0, 7, g + 2, 64'h1, 1'b1, resp, 4'h1);
  env.await_outcome(0, 7, 1'b0);
  env.group_cmd(0, g + 2, CMD_REARM);
  env.check_group(0, g + 2);
  for (int m = 4; m < 8; m++) spawn_member(m, g + 2, 3, 10, 2);
  wait_workers();

  // a written but disabled group: tenant and membership are checked first
  begin
    bit ok;
    env.group_command(0, g + 3, CMD_WRITE, root_cfg(64'hf0, OP_ADD, 4'ha), ok);
    env.arrive(0, 4, g + 3, 64'h1, 1'b0, resp, 4'hb);
    env.await_outcome(0, 4, 1'b0);
    env.arrive(0, 1, g + 3, 64'h1, 1'b1, resp, 4'ha);
    env.await_outcome(0, 1, 1'b0);
    env.arrive(0, 4, g + 3, 64'h1, 1'b0, resp, 4'ha);
    env.await_outcome(0, 4, 1'b0);
  end

  // DISABLE is refused while ACTIVE, accepted once aborted
  env.group_cmd(0, g, CMD_DISABLE);
  env.group_cmd(0, g + 2, CMD_DISABLE);
  check_all_groups();
endtask

task automatic test_timeout_abort();
  logic [1:0] resp;
  int g = 60;
  gcfg_t cfg = root_cfg(64'hff00, OP_ADD, 4'h2);
  boot();
  env.reg_write(0, REG_PRESCALE, PRESCALE_MIN);
  env.reg_write(0, REG_TIMEOUT0, 3);
  env.reg_write(0, REG_IRQ_EN, 32'(1 << FAULT_TIMEOUT));
  cfg.timeout_sel = 2'd1;
  env.configure(0, g, cfg);

  // three members counted, the rest never come
  env.model.abort_tolerated[0][g] = 1'b1;
  for (int m = 8; m < 11; m++) env.arrive(0, m, g, 64'(m), 1'(m % 2), resp, 4'h2);
  repeat (4 * NUM_GROUPS + 8 * PRESCALE_MIN) @(posedge clk);
  env.model.abort_group(0, g, CAUSE_TIMEOUT, -1, env.cycle);
  env.model.abort_tolerated[0][g] = 1'b0;
  env.check_wakes(0);
  env.check(env.lite_vif[0].irq === 1'b1, "no interrupt for the timeout");
  for (int m = 8; m < 11; m++) env.await_outcome(0, m, 1'(m % 2));
  env.check_group(0, g);
  env.reg_expect(0, REG_TIMEOUT_COUNT, 1);

  // re-arm and complete at the new epoch, with the deadline armed again
  env.group_cmd(0, g, CMD_REARM);
  for (int m = 8; m < 16; m++) spawn_member(m, g, 3, 4, 2);
  wait_workers();
  env.reg_write(0, REG_FAULT, 32'hfff);
  env.check(env.lite_vif[0].irq === 1'b0, "interrupt still set after clearing");
  check_all_groups();
endtask

task automatic test_throughput();
  bit used[NUM_GROUPS];
  int members[$];
  int episodes = 120;
  int first, last;
  real rate;
  boot();
  env.axi[0].quiet_timing();
  shuffle_members(members);
  for (int i = 0; i < 8; i++) begin
    logic [NUM_MEMBERS-1:0] mask = '0;
    int g = random_group(used);
    for (int k = 0; k < 8; k++) mask[members[8*i+k]] = 1'b1;
    env.configure(0, g, root_cfg(mask, OP_ADD, 4'h0));
    for (int k = 0; k < 8; k++) env.spawn_member(0, members[8*i+k], g, episodes, 0, 2, 1, 0);
  end
  env.accept_log.delete();
  wait_workers();

  // the window leaves out the ramp at both ends
  first = env.accept_log.size() / 10;
  last = env.accept_log.size() - 1 - env.accept_log.size() / 10;
  rate = real'(last - first) / real'(env.accept_log[last] - env.accept_log[first]);
  $display("throughput: %0.3f accepted arrivals per cycle over %0d arrivals (target 0.45)", rate, last - first);
  env.check(rate >= 0.45, $sformatf("throughput %0.3f below 0.45", rate));
  for (int m = 0; m < member_count; m++) env.await_outcome(0, m, 1'b1);
  check_all_groups();
endtask

task automatic test_hub_reset_mid_traffic();
  op_e ops[$];
  int group_of[NUM_MEMBERS];
  all_ops(ops);
  boot();
  for (int round = 0; round < 3; round++) begin
    logic [1:0] resp;
    logic [31:0] data;
    member_status_t status;
    int busy_member = -1;

    setup_op_groups(ops, group_of, 6);
    for (int m = 0; m < member_count; m++) if (group_of[m] >= 0) spawn_member(m, group_of[m], 50, 10, 2);
    if (round == 2) env.reg_write(0, REG_PRESCALE, PRESCALE_MIN);
    repeat ($urandom_range(1500, 200)) @(posedge clk);
    begin
      int pending = 0;
      for (int m = 0; m < member_count; m++)
        if (env.model.mem[0][m].pending) begin
          busy_member = m;
          pending++;
        end
      $display("reset %0d at cycle %0d with %0d arrivals pending", round, env.cycle, pending);
    end
    hub_reset();

    // the first cycle after reset: registers, an arrival and a status read
    fork
      env.reg_read(0, REG_PRESCALE, data);
      env.arrive(0, 2, 5, 64'h1, 1'b1, resp, 4'h0);
      if (busy_member >= 0) env.read_status(0, busy_member, status);
    join
    env.check(data == PRESCALE_RESET, $sformatf("PRESCALE %0d after reset", data));
    if (busy_member >= 0) env.check(status == '0, $sformatf("member %0d status %h after reset", busy_member, status));
    wait_init();
    env.check_wakes(0);
    for (int k = 0; k < 4; k++) env.check_group(0, $urandom_range(NUM_GROUPS - 1, 0));
  end

  // traffic runs to the end after the last reset
  setup_op_groups(ops, group_of, 6);
  for (int m = 0; m < member_count; m++) if (group_of[m] >= 0) spawn_member(m, group_of[m], 4, 10, 2);
  wait_workers();
  check_all_groups();
endtask

// the completing arrival swept across the expiry of the deadline: either outcome, never both
task automatic test_timeout_race();
  int g = 70;
  int completed = 0;
  int aborted = 0;
  gcfg_t cfg = root_cfg(64'h30, OP_ADD, 4'h1);
  boot();
  env.axi[0].quiet_timing();
  env.reg_write(0, REG_PRESCALE, PRESCALE_MIN);
  env.reg_write(0, REG_TIMEOUT0, 1);
  cfg.timeout_sel = 2'd1;
  env.configure(0, g, cfg);
  for (int trial = 0; trial < 120; trial++) begin
    logic [1:0] resp;
    outcome_e reason;
    member_status_t status;
    ddb_axi_req late;
    env.model.abort_tolerated[0][g] = 1'b1;
    env.arrive(0, 4, g, ddb_env::random_operand(OP_ADD), 1'b0, resp, 4'h1);
    repeat (trial * 5 + $urandom_range(4, 0)) @(posedge clk);
    env.defer[0][g] = 1'b1;
    late = env.make_write(5, ADDR_ARRIVE + 16'(8 * g), ddb_env::random_operand(OP_ADD), 4'h1);
    env.transfer(0, late);
    env.defer[0][g] = 1'b0;
    env.deferred.delete();
    repeat (2 * NUM_GROUPS + 2 * PRESCALE_MIN + 200) @(posedge clk);

    if (late.bresp == AXI_OKAY) begin
      void'(env.model.decide(0, 5, env.cycle, reason));
      completed++;
    end else begin
      env.model.abort_group(0, g, CAUSE_TIMEOUT, -1, env.cycle);
      env.peek_status(0, 5, status);
      env.check(status.outcome inside {OUT_REF_ABORTED, OUT_REF_MARKED} && !status.pending,
                $sformatf("trial %0d: late arrival refused with status %h", trial, status));
      env.model.refuse(0, 5, status.outcome, env.cycle);
      aborted++;
    end
    env.model.abort_tolerated[0][g] = 1'b0;
    env.await_outcome(0, 4, 1'b0);
    env.await_outcome(0, 5, 1'b0);
    env.check_group(0, g);
    if (env.model.grp[0][g].state == GS_ABORTED) env.group_cmd(0, g, CMD_REARM);
  end
  $display("timeout_race: %0d episodes completed, %0d aborted", completed, aborted);
  env.check(completed > 0 && aborted > 0, "the sweep never crossed the expiry");
  check_all_groups();
endtask

// arrivals queued at an abort are refused, and a re-arm racing them counts each member at most once
task automatic test_abort_queued_arrivals();
  int g = 71;
  int members[$];
  int burst[$];
  logic [NUM_MEMBERS-1:0] mask = '0;
  gcfg_t cfg;
  int classes[4] = '{0, 0, 0, 0};
  // the burst must outlast the forced check interval, so the check lands inside it
  int group_size = NUM_MEMBERS - 4;
  boot();
  env.axi[0].quiet_timing();
  shuffle_members(members);
  for (int k = 0; k < group_size; k++) mask[members[k]] = 1'b1;
  cfg = root_cfg(mask, OP_ADD, 4'h2);
  cfg.timeout_sel = 2'd1;
  env.reg_write(0, REG_PRESCALE, PRESCALE_MIN);
  env.reg_write(0, REG_TIMEOUT0, 1);
  env.configure(0, g, cfg);

  for (int trial = 0; trial < 24; trial++) begin
    logic [1:0] resp;
    logic [1:0] rearm_resp;
    member_status_t status;
    bit aborted;
    bit rearmed = 0;
    int phase = 0;
    int early_refused = 0;
    int first = members[0];

    // one counted member arms the deadline, then a burst races the expiry and a re-arm
    env.reg_write(0, REG_TIMEOUT0, 1);
    env.model.abort_tolerated[0][g] = 1'b1;
    env.arrive(0, first, g, ddb_env::random_operand(OP_ADD), 1'b0, resp, 4'h2);
    repeat ($urandom_range(40, 0)) @(posedge clk);
    env.defer[0][g] = 1'b1;
    burst.delete();
    for (int k = 1; k < group_size - 1; k++) burst.push_back(members[k]);
    // arrivals spread over a whole scan of the table, so the expiry check lands among them
    fork
      foreach (burst[k]) begin
        automatic ddb_axi_req req = env.make_write(burst[k], ADDR_ARRIVE + 16'(8 * g),
                                                   ddb_env::random_operand(OP_ADD), 4'h2);
        env.axi[0].submit(req);
        repeat ($urandom_range(2 * NUM_GROUPS / group_size + 2, 1)) @(posedge clk);
      end
      begin
        // a long timeout keeps the re-armed episode from timing out again
        env.reg_write(0, REG_TIMEOUT0, TIMEOUT_MAX);
        repeat ($urandom_range(4 * NUM_GROUPS, 0)) @(posedge clk);
        env.lite[0].write(REG_GCMD, {20'h0, 4'(CMD_REARM), 8'(g)}, rearm_resp);
      end
    join
    while (env.axi[0].outstanding() > 0) @(posedge clk);
    repeat (2 * NUM_GROUPS + 2 * PRESCALE_MIN + 200) @(posedge clk);
    env.defer[0][g] = 1'b0;

    // resolve in acceptance order: counted before the abort, refused while in the pipeline, marked while
    // queued, refused after the abort, counted after the re-arm
    env.peek_status(0, first, status);
    aborted = (status.outcome == OUT_ABORT_TIMEOUT);
    foreach (env.deferred[i]) begin
      ddb_axi_req req = env.deferred[i];
      int m = req.member;
      int cls;
      int next;
      outcome_e reason;
      env.peek_status(0, m, status);
      if (req.bresp == AXI_OKAY) cls = (status.pending && aborted) ? 3 : 0;
      else cls = (status.outcome == OUT_REF_MARKED) ? 1 : 2;
      case (cls)
        0: next = (phase == 0) ? 0 : -1;
        1: next = (phase <= 2) ? 2 : -1;
        2: next = (phase <= 1) ? 1 : ((phase <= 3) ? 3 : -1);
        default: next = 4;
      endcase
      if (cls == 2 && next == 1) early_refused++;
      env.check(next >= 0 && !(cls == 1 && early_refused > 2), $sformatf(
                "trial %0d: member %0d outcome %s out of order", trial, m, status.outcome.name()));
      if (cls > 0 && phase == 0) env.model.abort_group(0, g, CAUSE_TIMEOUT, -1, env.cycle);
      if (cls == 3 && !rearmed) begin
        env.check(rearm_resp == AXI_OKAY, $sformatf("trial %0d: member %0d counted again with the re-arm refused",
                                                    trial, m));
        env.check(env.model.command(0, g, CMD_REARM, cfg), "re-arm refused by the model");
        rearmed = 1;
      end
      if (next != phase) $display("trial %0d: arrival %0d of the burst starts phase %0d", trial, i, next);
      if (next >= 0) phase = next;
      classes[cls]++;
      if (cls == 1) env.model.refuse(0, m, OUT_REF_MARKED, env.cycle);
      else void'(env.model.decide(0, m, env.cycle, reason));
    end
    env.deferred.delete();
    env.check(aborted, $sformatf("trial %0d: the group never timed out", trial));
    if (phase == 0) env.model.abort_group(0, g, CAUSE_TIMEOUT, -1, env.cycle);
    if (!rearmed && rearm_resp == AXI_OKAY) void'(env.model.command(0, g, CMD_REARM, cfg));
    if (!rearmed && rearm_resp != AXI_OKAY) env.group_cmd(0, g, CMD_REARM);
    env.model.abort_tolerated[0][g] = 1'b0;

    // the members still out complete the open episode
    for (int k = 0; k < group_size; k++)
      if (!env.model.mem[0][members[k]].pending) spawn_member(members[k], g, 1, 4, 0);
    wait_workers();
    for (int k = 0; k < group_size; k++) env.await_outcome(0, members[k], 1'b0);
    env.check_group(0, g);
  end
  $display("abort_queued_arrivals: %0d counted before the abort, %0d marked, %0d refused, %0d counted after the re-arm",
           classes[0], classes[1], classes[2], classes[3]);
  check_all_groups();
endtask

// FP32 sums in the fixed order, against the generated episodes of one hub without children
task automatic test_fadd_order();
  string path;
  int fd;
  int episodes = 0;
  int g = 0;
  if (!$value$plusargs("FADD_EPISODES=%s", path)) path = "dv/tests/cases/fadd_episodes.txt";
  fd = $fopen(path, "r");
  if (fd == 0) $fatal(1, "FAIL fadd_order: cannot open %s", path);
  env.check(NUM_MEMBERS == 64, "the generated episodes are for 64 member slots");
  boot();
  while (!$feof(fd) && env.errors == 0) begin
    string line;
    logic [63:0] mask;
    logic [3:0] child_mask;
    logic [31:0] expected;
    logic [31:0] operand[64];
    logic [31:0] partial[4];
    int members[$];
    bit ok;
    gcfg_t cfg;
    int offset;
    void'($fgets(line, fd));
    if (line.len() < 16 || line[0] == "#") continue;
    void'($sscanf(line, "%h %h %h", mask, child_mask, expected));
    if (child_mask != 0) continue;
    offset = 28;
    for (int i = 0; i < 64; i++) begin
      void'($sscanf(line.substr(offset, offset + 7), "%h", operand[i]));
      offset += 9;
    end

    // a fresh group per episode, because an ACTIVE group cannot be rewritten
    cfg = root_cfg(mask, OP_FADD, 4'h7);
    env.group_command(0, g, CMD_WRITE, cfg, ok);
    if (!ok) begin
      env.fail("CMD_WRITE with OP_FADD refused");
      break;
    end
    env.group_cmd(0, g, CMD_ENABLE);
    env.model.fadd_expected[0][g] = expected;
    for (int m = 0; m < 64; m++) if (mask[m]) members.push_back(m);
    members.shuffle();

    // all but one arrive, one of them tries again with another operand, then the last one
    for (int k = 0; k < members.size() - 1; k++)
      env.spawn_arrival(0, members[k], g, {$urandom, operand[members[k]]}, 20, 1'($urandom));
    if (members.size() > 1) begin
      logic [1:0] resp;
      while (!env.model.mem[0][members[0]].counted) @(posedge clk);
      env.arrive(0, members[0], g, 64'h7f80_0000, 1'b0, resp, 4'h7);
    end
    env.spawn_arrival(0, members[members.size() - 1], g, {$urandom, operand[members[members.size() - 1]]}, 5,
                      1'($urandom));
    wait_workers();
    g = (g + 1) % NUM_GROUPS;
    episodes++;
  end
  $fclose(fd);
  $display("fadd_order: %0d episodes", episodes);
  check_all_groups();
endtask

// quiesce of an open episode, rewrite of its members and episodes on the new map, while another
// group runs episodes throughout
task automatic test_reconfig_incomplete();
  bit used[NUM_GROUPS];
  int members[$];
  int old_members[$];
  int new_members[$];
  int busy_members[$];
  logic [NUM_MEMBERS-1:0] old_mask = '0;
  logic [NUM_MEMBERS-1:0] new_mask = '0;
  logic [NUM_MEMBERS-1:0] busy_mask = '0;
  int size = NUM_MEMBERS / 4;
  int g;
  int g_busy;
  int busy_before;
  bit ok;
  bit drain_seen = 0;
  bit watch = 1;
  logic [1:0] resp;
  logic [31:0] status;
  member_status_t member_status;
  gcfg_t cfg;
  boot();
  shuffle_members(members);
  for (int k = 0; k < size; k++) begin
    old_members.push_back(members.pop_front());
    new_members.push_back(members.pop_front());
    busy_members.push_back(members.pop_front());
    old_mask[old_members[k]] = 1'b1;
    new_mask[new_members[k]] = 1'b1;
    busy_mask[busy_members[k]] = 1'b1;
  end
  g = random_group(used);
  g_busy = random_group(used);

  // the quiesced group maps two child ports, which are down and count as drained
  cfg = root_cfg(old_mask, OP_ADD, 4'h5);
  cfg.child_mask = 4'b0101;
  cfg.timeout_sel = 2'd1;
  env.configure(0, g, cfg);
  env.configure(0, g_busy, root_cfg(busy_mask, OP_XOR, 4'h6));
  foreach (busy_members[k]) spawn_member(busy_members[k], g_busy, 16, 40, 2);

  // an open episode with half of its members counted
  env.model.abort_tolerated[0][g] = 1'b1;
  for (int k = 0; k < size / 2; k++) begin
    env.arrive(0, old_members[k], g, 64'(k + 1), 1'(k % 2), resp, 4'h5);
    env.check(resp == AXI_OKAY, "arrival to the open episode refused");
  end

  fork
    while (watch) begin
      @(posedge clk);
      if (u_hub0.u_hub.u_reconfig.busy_o) drain_seen = 1'b1;
    end
  join_none
  repeat (20) @(posedge clk);
  busy_before = env.model.grp[0][g_busy].releases;
  env.group_command(0, g, CMD_QUIESCE, cfg, ok);
  env.model.abort_tolerated[0][g] = 1'b0;
  env.check(ok, "quiesce of an open episode refused");
  env.check(drain_seen, "REG_STATUS drain bit never set");
  env.reg_read(0, REG_STATUS, status);
  env.check(!status[3], "drain bit still set after the drain");
  for (int k = 0; k < size / 2; k++) env.await_outcome(0, old_members[k], 1'(k % 2));
  for (int k = 0; k < size / 2; k++) begin
    env.read_status(0, old_members[k], member_status);
    env.check(member_status.outcome == OUT_ABORT_RECONFIG,
              $sformatf("member %0d outcome %s", old_members[k], member_status.outcome.name()));
  end
  env.check_group(0, g);

  // quiesced: arrivals refused, a second quiesce refused, the configuration rewritten
  env.arrive(0, old_members[size-1], g, 64'd9, 1'b0, resp, 4'h5);
  env.check(resp == AXI_SLVERR, "arrival to a quiesced group accepted");
  env.read_status(0, old_members[size-1], member_status);
  env.check(member_status.outcome == OUT_REF_QUIESCED, "arrival to a quiesced group not refused");
  env.group_command(0, g, CMD_QUIESCE, cfg, ok);
  env.check(!ok, "second quiesce accepted");
  cfg = root_cfg(new_mask, OP_MAX_U, 4'h7);
  cfg.epoch = 3'd5;
  cfg.sense = 1'b1;
  env.group_command(0, g, CMD_WRITE, cfg, ok);
  env.group_command(0, g, CMD_SET_EPOCH, cfg, ok);
  env.group_cmd(0, g, CMD_REENABLE);
  env.check_group(0, g);
  env.check(env.model.grp[0][g_busy].releases > busy_before,
            "the other group made no progress during the reconfiguration");

  // episodes with the new map, and an old member refused
  env.arrive(0, old_members[0], g, 64'd1, 1'b0, resp, 4'h7);
  env.check(resp == AXI_SLVERR, "old member accepted by the new map");
  foreach (new_members[k]) spawn_member(new_members[k], g, 6, 20, 2);
  wait_workers();
  watch = 0;
  env.check(env.model.grp[0][g].releases == 6, "episodes of the new map");
  check_all_groups();
endtask

// Two quiesces written back to back. The second one reaches the hub while the first group
// drains, which busy traffic on a third group keeps long enough, and must be accepted and
// drained after it. The pair is written with no random delays on the configuration port,
// because a drain of a root group without children is over within a few cycles of the first
// B response.
task automatic test_reconfig_two_groups();
  localparam int ROUNDS = 12;
  bit used[NUM_GROUPS];
  int members[$];
  int busy_members[$];
  logic [NUM_MEMBERS-1:0] first_mask;
  logic [NUM_MEMBERS-1:0] second_mask;
  logic [NUM_MEMBERS-1:0] busy_mask = '0;
  int quiet[4];
  int first;
  int second;
  int g_busy;
  int overlaps = 0;
  bit watch = 1;
  bit ok;
  logic [1:0] resp_first;
  logic [1:0] resp_second;
  gcfg_t cfg;
  boot();
  shuffle_members(members);
  for (int k = 0; k < NUM_MEMBERS / 2; k++) busy_members.push_back(members.pop_front());
  foreach (busy_members[k]) busy_mask[busy_members[k]] = 1'b1;
  g_busy = random_group(used);
  env.configure(0, g_busy, root_cfg(busy_mask, OP_ADD, 4'h3));
  foreach (busy_members[k]) spawn_member(busy_members[k], g_busy, 200, 4, 2);
  foreach (quiet[k]) quiet[k] = members.pop_front();
  first_mask = '0;
  second_mask = '0;
  first_mask[quiet[0]] = 1'b1;
  first_mask[quiet[1]] = 1'b1;
  second_mask[quiet[2]] = 1'b1;
  second_mask[quiet[3]] = 1'b1;

  fork
    while (watch) begin
      @(posedge clk);
      if (u_hub0.u_hub.u_reconfig.csr_cmd_pop_o &&
          (u_hub0.u_hub.u_reconfig.csr_cmd_event_i.group == GROUP_W'(second)) &&
          (u_hub0.u_hub.u_reconfig.drain_q != '0)) begin
        overlaps++;
      end
    end
  join_none

  for (int round = 0; round < ROUNDS; round++) begin
    first  = random_group(used);
    second = random_group(used);
    cfg = root_cfg(first_mask, OP_XOR, 4'h4);
    env.configure(0, first, cfg);
    cfg = root_cfg(second_mask, OP_XOR, 4'h4);
    env.configure(0, second, cfg);
    env.lite[0].write(REG_GCMD, {20'h0, 4'(CMD_QUIESCE), 8'(first)}, resp_first);
    env.lite[0].write(REG_GCMD, {20'h0, 4'(CMD_QUIESCE), 8'(second)}, resp_second);
    env.check(resp_first == AXI_OKAY, $sformatf("round %0d: first quiesce refused", round));
    env.check(resp_second == AXI_OKAY, $sformatf("round %0d: second quiesce refused", round));
    ok = env.model.command(0, first, CMD_QUIESCE, cfg, env.cycle);
    env.check(ok, "model refuses the first quiesce");
    ok = env.model.command(0, second, CMD_QUIESCE, cfg, env.cycle);
    env.check(ok, "model refuses the second quiesce");
    env.wait_drain(0);
    env.check_group(0, first);
    env.check_group(0, second);

    env.group_cmd(0, first, CMD_REENABLE);
    env.group_cmd(0, second, CMD_REENABLE);
  end

  // the last pair completes an episode after the re-enable
  foreach (quiet[k]) spawn_member(quiet[k], (k < 2) ? first : second, 1, 4, 2);
  wait_workers();
  watch = 0;
  env.check(overlaps > 0, "no second quiesce arrived while the first group drained");
  $display("  %0d of %0d second quiesces arrived during the first drain", overlaps, ROUNDS);
  check_all_groups();
endtask

// A non-root group at a hub whose parent port never came up completes its subtree. The ARRIVE would be
// discarded, so the hub aborts the group with cause LINK instead, and the members see the abort. The group
// stays ABORTED until re-armed, and every later episode ends the same way.
task automatic test_nonroot_parent_down();
  logic [1:0] resp;
  logic [31:0] status;
  member_status_t seen;
  int g = 70;
  logic [EPOCH_W-1:0] epoch;
  gcfg_t cfg = root_cfg(64'h30, OP_ADD, 4'h3);
  boot();
  env.reg_write(0, REG_PRESCALE, PRESCALE_MIN);
  env.reg_write(0, REG_TIMEOUT0, 40);
  cfg.root = 1'b0;
  cfg.timeout_sel = 2'd1;
  env.configure(0, g, cfg);
  epoch = env.model.grp[0][g].epoch;

  // member 4 waits, member 5 completes the subtree
  env.arrive(0, 4, g, 64'h5, 1'b1, resp, 4'h3);
  env.check(resp == AXI_OKAY, "first arrival refused");
  env.arrive(0, 5, g, 64'h7, 1'b0, resp, 4'h3);
  env.check(resp == AXI_OKAY, "completing arrival refused");
  env.check(env.model.grp[0][g].state == GS_ABORTED && env.model.grp[0][g].cause == CAUSE_LINK &&
            env.model.mem[0][4].outcome == OUT_ABORT_LINK, "the model did not abort the group for its parent");
  for (int m = 4; m < 6; m++) env.await_outcome(0, m, m == 4);
  env.check(env.model.grp[0][g].epoch == epoch + 1'b1, "the model did not advance the epoch");
  env.check_group(0, g);
  env.reg_expect(0, REG_TIMEOUT_COUNT, 0);
  env.reg_expect(0, REG_PROTO_COUNT, 0);
  env.reg_expect(0, REG_FAULT, 32'h0, 32'hfff);

  // long past the deadline nothing more happens
  repeat (8 * NUM_GROUPS + 80 * PRESCALE_MIN) @(posedge clk);
  env.reg_expect(0, REG_TIMEOUT_COUNT, 0);
  env.check_group(0, g);

  // refused until re-armed, and the next episode is aborted in the same way
  env.arrive(0, 4, g, 64'h9, 1'b1, resp, 4'h3);
  env.check(resp == AXI_SLVERR, "arrival to the aborted group accepted");
  env.read_status(0, 4, seen);
  env.check(seen.outcome == OUT_REF_ABORTED, $sformatf("arrival to the aborted group: %s", seen.outcome.name()));
  env.group_cmd(0, g, CMD_REARM);
  env.arrive(0, 5, g, 64'h1, 1'b1, resp, 4'h3);
  env.arrive(0, 4, g, 64'h2, 1'b1, resp, 4'h3);
  for (int m = 4; m < 6; m++) env.await_outcome(0, m, 1'b1);
  env.check(env.model.grp[0][g].epoch == epoch + 2'd2, "the model did not abort the re-armed episode");
  env.check_group(0, g);

  // an aborted group quiesces at once
  env.group_cmd(0, g, CMD_QUIESCE);
  env.reg_read(0, REG_STATUS, status);
  env.check(!status[3], "REG_STATUS bit 3 set after the drain");
  env.check_group(0, g);
  env.group_cmd(0, g, CMD_REENABLE);
  for (int m = 4; m < 6; m++) spawn_member(m, g, 2, 10, 2);
  wait_workers();
  env.reg_expect(0, REG_TIMEOUT_COUNT, 0);
  env.reg_expect(0, REG_FAULT, 32'h0, 32'hfff);
  check_all_groups();
endtask

// Four non-root groups complete at a hub whose parent port never came up and are aborted with cause LINK,
// so none of their quiesces waits for a release. A fifth quiesce, of an open root group, is written as soon
// as the fourth is answered. The four may all still be in progress, or one may just have ended, so the
// fifth is either refused with nothing changed and written again once REG_STATUS bit 4 reads 0, or accepted
// at once. All five then drain.
task automatic test_quiesce_parent_down();
  logic [1:0] resp;
  logic [31:0] status;
  member_status_t seen;
  gcfg_t cfg;
  bit ok;
  int g_open = 90;
  boot();
  for (int k = 0; k < 4; k++) begin
    cfg = root_cfg(64'h1 << k, OP_OR, 4'h2);
    cfg.root = 1'b0;
    env.configure(0, 80 + k, cfg);
    env.arrive(0, k, 80 + k, 64'(1 << k), 1'b1, resp, 4'h2);
    env.check(resp == AXI_OKAY, $sformatf("arrival to group %0d refused", 80 + k));
  end
  env.configure(0, g_open, root_cfg(64'h30, OP_ADD, 4'h2));
  env.arrive(0, 4, g_open, 64'h3, 1'b1, resp, 4'h2);
  for (int k = 0; k < 4; k++) begin
    env.await_outcome(0, k, 1'b1);
    env.check(env.model.grp[0][80 + k].state == GS_ABORTED, $sformatf("group %0d not aborted in the model", 80 + k));
  end

  // the four quiesces are answered at once
  for (int k = 0; k < 4; k++) begin
    env.lite[0].write(REG_GCMD, {20'h0, 4'(CMD_QUIESCE), 8'(80 + k)}, resp);
    env.check(resp == AXI_OKAY && env.model.command(0, 80 + k, CMD_QUIESCE, cfg, env.cycle),
              $sformatf("quiesce of group %0d refused", 80 + k));
  end

  // the abort of the open group can wake its member before the test sees the B response
  env.model.abort_tolerated[0][g_open] = 1'b1;
  env.lite[0].write(REG_GCMD, {20'h0, 4'(CMD_QUIESCE), 8'(g_open)}, resp);
  if (resp == AXI_OKAY) begin
    // the hub had ended one of the four, which the model cannot time
    env.model.place_seen[0] = 1'b1;
    $display("  fifth quiesce accepted at the first write");
  end else begin
    env.check(resp == AXI_SLVERR && !env.model.command(0, g_open, CMD_QUIESCE, cfg, env.cycle),
              $sformatf("fifth quiesce answered %0d", resp));
    env.read_status(0, 4, seen);
    env.check(seen.pending && seen.counted, $sformatf("member 4 settled by a refused quiesce: %h", seen));
    env.check_group(0, g_open);
    env.wait_quiesce_place(0);
    env.lite[0].write(REG_GCMD, {20'h0, 4'(CMD_QUIESCE), 8'(g_open)}, resp);
    $display("  fifth quiesce refused, then accepted once bit 4 read 0");
  end
  ok = env.model.command(0, g_open, CMD_QUIESCE, cfg, env.cycle);
  env.check(resp == AXI_OKAY && ok, $sformatf("fifth quiesce answered %0d, model %s", resp, ok ? "accepts" : "refuses"));
  env.model.abort_tolerated[0][g_open] = 1'b0;
  env.wait_drain(0);
  env.check(env.model.mem[0][4].outcome == OUT_ABORT_RECONFIG, "the model did not abort the open root group");
  env.await_outcome(0, 4, 1'b1);
  for (int k = 0; k < 4; k++) env.check_group(0, 80 + k);
  env.check_group(0, g_open);

  env.group_cmd(0, g_open, CMD_REENABLE);
  for (int m = 4; m < 6; m++) spawn_member(m, g_open, 2, 10, 2);
  for (int k = 0; k < 4; k++) begin
    env.group_cmd(0, 80 + k, CMD_REENABLE);
    spawn_member(k, 80 + k, 1, 10, 2);
  end
  wait_workers();
  env.reg_read(0, REG_STATUS, status);
  env.check(!status[3], "REG_STATUS bit 3 set with no quiesce in progress");
  check_all_groups();
endtask

// REG_GCMD reads back a command that the engine refused, and keeps its value over a write refused at once
task automatic test_gcmd_readback();
  logic [1:0] resp;
  int g = 33;
  boot();
  env.configure(0, g, root_cfg(64'h3, OP_OR, 4'h1));
  env.reg_expect(0, REG_GCMD, {20'h0, 4'(CMD_ENABLE), 8'(g)}, 32'hfff);

  // refused by the engine: the group is ACTIVE
  env.lite[0].write(REG_GCMD, {20'h0, 4'(CMD_ENABLE), 8'(g)}, resp);
  env.check(resp == AXI_SLVERR, "ENABLE of an ACTIVE group accepted");
  env.reg_expect(0, REG_GCMD, {20'h0, 4'(CMD_ENABLE), 8'(g)}, 32'hfff);
  env.lite[0].write(REG_GCMD, {20'h0, 4'(CMD_REARM), 8'(g + 1)}, resp);
  env.check(resp == AXI_SLVERR, "REARM of a DISABLED group accepted");
  env.reg_expect(0, REG_GCMD, {20'h0, 4'(CMD_REARM), 8'(g + 1)}, 32'hfff);
  env.lite[0].write(REG_GCMD, {20'h0, 4'(CMD_DISABLE), 8'(g)}, resp);
  env.check(resp == AXI_SLVERR, "DISABLE of an ACTIVE group accepted");
  env.reg_expect(0, REG_GCMD, {20'h0, 4'(CMD_DISABLE), 8'(g)}, 32'hfff);

  // refused at once: command code above 8
  env.lite[0].write(REG_GCMD, {20'h0, 4'hc, 8'(g)}, resp);
  env.check(resp == AXI_SLVERR, "command code 12 accepted");
  env.reg_expect(0, REG_GCMD, {20'h0, 4'(CMD_DISABLE), 8'(g)}, 32'hfff);

  // nothing changed in the group
  for (int m = 0; m < 2; m++) spawn_member(m, g, 2, 10, 2);
  wait_workers();
  check_all_groups();
endtask

// CMD_NOP is refused at once, like every command, when its group is not below NUM_GROUPS
task automatic test_gcmd_nop_range();
  logic [1:0] resp;
  int g = NUM_GROUPS - 1;
  boot();
  env.lite[0].write(REG_GCMD, {20'h0, 4'(CMD_NOP), 8'(g)}, resp);
  env.check(resp == AXI_OKAY, "CMD_NOP of the last group refused");
  env.reg_expect(0, REG_GCMD, {20'h0, 4'(CMD_NOP), 8'(g)}, 32'hfff);
  if (NUM_GROUPS < 256) begin
    int beyond_groups[2] = '{NUM_GROUPS, 255};
    foreach (beyond_groups[i]) begin
      int beyond = beyond_groups[i];
      env.lite[0].write(REG_GCMD, {20'h0, 4'(CMD_NOP), 8'(beyond)}, resp);
      env.check(resp == AXI_SLVERR, $sformatf("CMD_NOP of group %0d answered %0d", beyond, resp));
      env.check(!env.model.command(0, beyond, CMD_NOP, '0), "the model accepts CMD_NOP past NUM_GROUPS");
      env.reg_expect(0, REG_GCMD, {20'h0, 4'(CMD_NOP), 8'(g)}, 32'hfff);
      env.lite[0].write(REG_GCMD, {20'h0, 4'(CMD_READ), 8'(beyond)}, resp);
      env.check(resp == AXI_SLVERR, $sformatf("CMD_READ of group %0d answered %0d", beyond, resp));
    end
  end else begin
    $display("  every group index is below NUM_GROUPS in this build");
  end
  env.configure(0, g, root_cfg(64'h1, OP_ADD, 4'h0));
  spawn_member(0, g, 2, 10, 2);
  wait_workers();
  check_all_groups();
endtask

task automatic run_test(string name);
  case (name)
    "reset_and_init": test_reset_and_init();
    "cfg_program_readback": test_cfg_program_readback();
    "arrive_all_ops": test_arrive_all_ops();
    "arrive_back_to_back": test_arrive_back_to_back();
    "arrive_next_episode": test_arrive_next_episode();
    "arrive_refusals": test_arrive_refusals();
    "axi_errors": test_axi_errors();
    "busy_refusal": test_busy_refusal();
    "result_read_race": test_result_read_race();
    "wake_read_race": test_wake_read_race();
    "reg_limits": test_reg_limits();
    "timeout_abort": test_timeout_abort();
    "throughput": test_throughput();
    "fadd_order": test_fadd_order();
    "timeout_race": test_timeout_race();
    "abort_queued_arrivals": test_abort_queued_arrivals();
    "hub_reset_mid_traffic": test_hub_reset_mid_traffic();
    "reconfig_incomplete": test_reconfig_incomplete();
    "rows_all_used": test_rows_all_used();
    "result_read_edges": test_result_read_edges();
    "result_read_fold_traffic": test_result_read_fold_traffic();
    "result_read_same_member": test_result_read_same_member();
    "fadd_inf_zero": test_fadd_inf_zero();
    "fadd_open_groups": test_fadd_open_groups();
    "fadd_level_orders": test_fadd_level_orders();
    "fadd_busy_pending": test_fadd_busy_pending();
    "fadd_abort_chain": test_fadd_abort_chain();
    "fadd_epoch_wrap": test_fadd_epoch_wrap();
    "reconfig_two_groups": test_reconfig_two_groups();
    "fadd_every_group": test_fadd_every_group();
    "fadd_busy_queued": test_fadd_busy_queued();
    "fadd_level_bursts": test_fadd_level_bursts();
    "quiesce_aborted": test_quiesce_aborted();
    "release_status_early": test_release_status_early();
    "integer_under_fadd_load": test_integer_under_fadd_load();
    "fadd_op_change_race": test_fadd_op_change_race();
    "result_read_row_reuse": test_result_read_row_reuse();
    "nonroot_parent_down": test_nonroot_parent_down();
    "quiesce_parent_down": test_quiesce_parent_down();
    "gcmd_readback": test_gcmd_readback();
    "gcmd_nop_range": test_gcmd_nop_range();
    default: begin
      bit found;
      run_half_test(name, found);
      if (!found) $fatal(1, "FAIL %s: no such test in tb_hub1", name);
    end
  endcase
endtask
