class ddb_env;
  int             num_hubs;
  ddb_model       model;
  ddb_axi_master  axi[MAX_HUBS];
  ddb_lite_master lite[MAX_HUBS];
  virtual ddb_axi_if  axi_vif[MAX_HUBS];
  virtual ddb_lite_if lite_vif[MAX_HUBS];

  longint cycle;
  longint watchdog_limit = 200000;
  int     errors;
  int     max_errors = 5;
  string  test_name;

  // a hub lags the model by at most this many cycles after an arrival is accepted
  int lag_window = 64;

  // wake bookkeeping per member
  bit     read_in_flight[MAX_HUBS][NUM_MEMBERS];
  longint read_accept_cycle[MAX_HUBS][NUM_MEMBERS];
  longint clear_cycle[MAX_HUBS][NUM_MEMBERS];
  longint fall_cycle[MAX_HUBS][NUM_MEMBERS];
  bit     wake_unknown[MAX_HUBS][NUM_MEMBERS];
  logic [NUM_MEMBERS-1:0] wake_seen[MAX_HUBS];
  longint rise_cycle[MAX_HUBS][NUM_MEMBERS];
  longint accept_cycle[MAX_HUBS][NUM_MEMBERS];
  bit     monitors_on[MAX_HUBS];
  // a status read that showed the member settled; later result reads need no lag
  longint settled_read[MAX_HUBS][NUM_MEMBERS];

  // arrivals to a deferred group are accepted into the model but decided by the test later
  bit         defer[MAX_HUBS][NUM_GROUPS];
  ddb_axi_req deferred[$];

  // arrival statistics
  longint accepted_arrivals[MAX_HUBS];
  longint accept_log[$];

  function new(int num_hubs, string test_name);
    this.num_hubs = num_hubs;
    this.test_name = test_name;
    model = new(num_hubs);
    for (int h = 0; h < MAX_HUBS; h++) clear_hub_tracking(h);
  endfunction

  function void clear_hub_tracking(int h);
    for (int m = 0; m < NUM_MEMBERS; m++) begin
      read_in_flight[h][m] = 0;
      clear_cycle[h][m] = -1000;
      fall_cycle[h][m] = -1000;
      rise_cycle[h][m] = -1000;
      wake_unknown[h][m] = 0;
      settled_read[h][m] = -1000000;
    end
    wake_seen[h] = '0;
    accepted_arrivals[h] = 0;
  endfunction

  function void attach(int h, virtual ddb_axi_if axi_vif, virtual ddb_lite_if lite_vif);
    this.axi_vif[h] = axi_vif;
    this.lite_vif[h] = lite_vif;
    axi[h] = new(axi_vif, this, h);
    lite[h] = new(lite_vif, this, h);
  endfunction

  function void fail(string msg);
    errors++;
    $display("ERROR %0d [cycle %0d] %s", errors, cycle, msg);
    if (errors >= max_errors) $fatal(1, "FAIL %s: %0d errors", test_name, errors);
  endfunction

  function void check(bit ok, string msg);
    if (!ok) fail(msg);
  endfunction

  task automatic start();
    fork
      forever begin
        @(posedge axi_vif[0].clk_i);
        cycle++;
        if (cycle > watchdog_limit) $fatal(1, "FAIL %s: watchdog expired after %0d cycles", test_name, cycle);
      end
    join_none
    for (int h = 0; h < num_hubs; h++) begin
      lite[h].idle_outputs();
      axi[h].start();
      start_monitor(h);
    end
  endtask

  task automatic start_monitor(int h);
    fork
      wake_monitor(h);
    join_none
    #0;
  endtask

  // the bench prints PASS from a final block, so that it comes after the $finish message
  bit passed;

  task automatic finish();
    if (errors > 0) $fatal(1, "FAIL %s: %0d errors", test_name, errors);
    passed = 1;
    $finish;
  endtask

  task automatic wait_cycles(int n);
    repeat (n) @(posedge axi_vif[0].clk_i);
  endtask

  // wake lines against the model

  task automatic wake_monitor(int h);
    forever begin
      logic [NUM_MEMBERS-1:0] now_wake;
      @(negedge axi_vif[h].clk_i);
      #1;
      if (!axi_vif[h].rst_ni || !monitors_on[h]) begin
        wake_seen[h] = axi_vif[h].wake;
        continue;
      end
      now_wake = axi_vif[h].wake;
      for (int m = 0; m < NUM_MEMBERS; m++) begin
        if (now_wake[m] && !wake_seen[h][m]) begin
          rise_cycle[h][m] = cycle;
          if (!model.mem[h][m].wake && !wake_unknown[h][m] && !abort_expected(h, m))
            fail($sformatf("hub %0d: wake %0d rose, model has no release or abort for a waiting member", h, m));
        end
        if (!now_wake[m] && wake_seen[h][m]) begin
          fall_cycle[h][m] = cycle;
          if (!read_in_flight[h][m] && (cycle - clear_cycle[h][m]) > 3 && !wake_unknown[h][m])
            fail($sformatf("hub %0d: wake %0d fell with no read or arrival of that member", h, m));
        end
      end
      wake_seen[h] = now_wake;
    end
  endtask

  function bit abort_expected(int h, int m);
    int g = model.mem[h][m].group;
    return (model.mem[h][m].counted && model.abort_tolerated[h][g]) || (model.mem[h][m].pending && defer[h][g]);
  endfunction

  // wake lines must match the model when no transfer is in flight
  function void check_wakes(int h);
    for (int m = 0; m < NUM_MEMBERS; m++)
      if (!wake_unknown[h][m] && axi_vif[h].wake[m] !== model.mem[h][m].wake)
        fail($sformatf("hub %0d: wake %0d is %0b, model %0b", h, m, axi_vif[h].wake[m], model.mem[h][m].wake));
  endfunction

  // arrival classification, independent of the member's intent

  static function bit is_arrival(ddb_axi_req req, output int group, output bit waiting);
    axi_user_t user = req.user;
    group = -1;
    waiting = 0;
    if (req.is_read || req.len != 0 || req.size != 3'd3 || req.burst > 2'b01) return 0;
    if (req.wstrb[0] != '1 || int'(user.member) >= NUM_MEMBERS || req.addr[2:0] != 0) return 0;
    if (req.addr < ADDR_ARRIVE + 16'(8 * NUM_GROUPS)) begin
      group = int'(req.addr >> 3);
      return 1;
    end
    if (req.addr >= ADDR_WAIT && req.addr < ADDR_WAIT + 16'(8 * NUM_GROUPS)) begin
      group = int'((req.addr - ADDR_WAIT) >> 3);
      waiting = 1;
      return 1;
    end
    return 0;
  endfunction

  function void on_write_accepted(ddb_axi_req req);
    int group;
    bit waiting;
    outcome_e reason;
    axi_user_t user = req.user;
    int h = req.hub;
    int m = int'(user.member);
    req.exp_bresp = AXI_SLVERR;
    req.is_arrival = is_arrival(req, group, waiting);
    if (!req.is_arrival) return;

    if (defer[h][group]) begin
      if (model.accept(h, m, group, user.tenant, req.wdata[0], waiting)) begin
        req.kind = ddb_model::ARR_COUNTED;
        req.check_bresp = 0;
        deferred.push_back(req);
      end else req.kind = ddb_model::ARR_BUSY;
    end else begin
      req.kind = model.arrive(h, m, group, user.tenant, req.wdata[0], waiting, cycle, reason);
    end
    if (req.kind == ddb_model::ARR_COUNTED) req.exp_bresp = AXI_OKAY;
    if (req.kind != ddb_model::ARR_BUSY) begin
      clear_cycle[h][m] = cycle;
      accept_cycle[h][m] = cycle + 1;
      wake_unknown[h][m] = 0;
      accepted_arrivals[h]++;
      accept_log.push_back(cycle);
    end
  endfunction

  function void on_read_accepted(ddb_axi_req req);
    axi_user_t user = req.user;
    if (int'(user.member) >= NUM_MEMBERS) return;
    read_in_flight[req.hub][user.member] = 1;
    read_accept_cycle[req.hub][user.member] = cycle;
  endfunction

  function void on_read_done(ddb_axi_req req);
    axi_user_t user = req.user;
    int h = req.hub;
    int m = int'(user.member);
    bit legal = (req.len == 0) && (req.size == 3'd3) && (m < NUM_MEMBERS);
    if (m < NUM_MEMBERS) read_in_flight[h][m] = 0;
    if (!req.check_data) begin
      if (m < NUM_MEMBERS) clear_cycle[h][m] = cycle;
      return;
    end

    if (!legal || !(req.addr inside {ADDR_RESULT, ADDR_STATUS})) begin
      foreach (req.rresp[i]) begin
        check(req.rresp[i] == AXI_SLVERR, $sformatf("hub %0d: read %04h len %0d size %0d member %0d: RRESP %0d, expected SLVERR",
                                                    h, req.addr, req.len, req.size, m, req.rresp[i]));
        if (req.len == 0)
          check(req.rdata[i] == '0, $sformatf("hub %0d: refused read %04h returned data %h", h, req.addr, req.rdata[i]));
      end
      return;
    end

    check(req.rresp[0] == AXI_OKAY, $sformatf("hub %0d member %0d: read %04h RRESP %0d", h, m, req.addr, req.rresp[0]));
    if (req.addr == ADDR_STATUS) check_status_read(h, m, req);
    else check_result_read(h, m, req);
  endfunction

  function bit in_lag(int h, int m);
    return (cycle - model.mem[h][m].settle_cycle) <= lag_window;
  endfunction

  function void check_status_read(int h, int m, ddb_axi_req req);
    member_status_t seen = req.rdata[0];
    member_status_t exp = model.status(h, m);
    string who = $sformatf("hub %0d member %0d status", h, m);

    check(seen.reserved == '0, $sformatf("%s: reserved bits %h", who, seen.reserved));
    check(seen.waiting == exp.waiting, $sformatf("%s: waiting %0b, expected %0b", who, seen.waiting, exp.waiting));
    check(seen.tenant == exp.tenant, $sformatf("%s: tenant %0d, expected %0d", who, seen.tenant, exp.tenant));
    check(seen.group == exp.group, $sformatf("%s: group %0d, expected %0d", who, seen.group, exp.group));
    if (!seen.pending) begin
      check(!exp.pending, $sformatf("%s: pending 0 while the model still has the arrival pending", who));
      check(seen.outcome == exp.outcome, $sformatf("%s: outcome %s, expected %s", who, seen.outcome.name(),
                                                   exp.outcome.name()));
      check(!seen.counted, $sformatf("%s: counted with pending 0", who));
      check({seen.epoch, seen.sense} == {exp.epoch, exp.sense}, $sformatf(
            "%s: epoch %0d sense %0b, expected %0d %0b", who, seen.epoch, seen.sense, exp.epoch, exp.sense));
      if (!wake_unknown[h][m])
        check(seen.wake == exp.wake, $sformatf("%s: wake bit %0b, expected %0b", who, seen.wake, exp.wake));
      model.mem[h][m].wake = 0;
      wake_unknown[h][m] = 0;
      clear_cycle[h][m] = cycle;
      settled_read[h][m] = req.accept_cycle;
    end else begin
      check(exp.pending || in_lag(h, m), $sformatf("%s: still pending %0d cycles after the model settled it", who,
                                                   cycle - model.mem[h][m].settle_cycle));
      check(seen.outcome == OUT_NONE, $sformatf("%s: pending with outcome %s", who, seen.outcome.name()));
      check(!seen.wake, $sformatf("%s: wake bit set while pending", who));
      check(!seen.counted || model.mem[h][m].counted || in_lag(h, m), $sformatf("%s: counted, model is not", who));
      if (seen.counted || !model.mem[h][m].counted)
        check({seen.epoch, seen.sense} == {exp.epoch, exp.sense}, $sformatf(
              "%s: epoch %0d sense %0b, expected %0d %0b", who, seen.epoch, seen.sense, exp.epoch, exp.sense));
      if (fall_cycle[h][m] >= req.accept_cycle)
        fail($sformatf("%s: wake fell during a read that returned pending 1", who));
    end
  endfunction

  function void check_result_read(int h, int m, ddb_axi_req req);
    logic [DATA_W-1:0] seen = req.rdata[0];
    string who = $sformatf("hub %0d member %0d result", h, m);
    longint first = req.accept_cycle - lag_window;
    if (!model.mem[h][m].pending && settled_read[h][m] > first) first = settled_read[h][m];
    check(model.row_read_ok(h, m, seen, first, cycle), $sformatf(
          "%s: %h, expected %h", who, seen, model.row_value(h, m)));
    if (model.mem[h][m].pending) return;
    if (in_lag(h, m) || (model.mem[h][m].settle_cycle >= read_accept_cycle[h][m] - lag_window)) begin
      if (model.mem[h][m].wake) wake_unknown[h][m] = 1;
      clear_cycle[h][m] = cycle;
      return;
    end
    model.mem[h][m].wake = 0;
    wake_unknown[h][m] = 0;
    clear_cycle[h][m] = cycle;
  endfunction

  // member actions

  function ddb_axi_req make_write(int m, logic [AXI_ADDR_W-1:0] addr, logic [DATA_W-1:0] data,
                                  logic [TENANT_W-1:0] tenant);
    ddb_axi_req req = new();
    axi_user_t user;
    user.member = MEMBER_IDX_W'(m);
    user.tenant = tenant;
    req.member = m;
    req.id = AXI_ID_W'($urandom);
    req.addr = addr;
    req.user = user;
    req.wdata.push_back(data);
    req.wstrb.push_back('1);
    req.burst = ($urandom % 2) ? 2'b01 : 2'b00;
    return req;
  endfunction

  function ddb_axi_req make_read(int m, logic [AXI_ADDR_W-1:0] addr, logic [TENANT_W-1:0] tenant = '0);
    ddb_axi_req req = new();
    axi_user_t user;
    user.member = MEMBER_IDX_W'(m);
    user.tenant = tenant;
    req.is_read = 1;
    req.member = m;
    req.id = AXI_ID_W'($urandom);
    req.addr = addr;
    req.user = user;
    req.burst = 2'b01;
    return req;
  endfunction

  task automatic transfer(int h, ddb_axi_req req);
    axi[h].submit(req);
    while (!req.done) @(posedge axi_vif[h].clk_i);
  endtask

  task automatic arrive(int h, int m, int g, logic [DATA_W-1:0] operand, bit waiting, output logic [1:0] resp,
                        input logic [TENANT_W-1:0] tenant);
    ddb_axi_req req = make_write(m, (waiting ? ADDR_WAIT : ADDR_ARRIVE) + 16'(8 * g), operand, tenant);
    transfer(h, req);
    resp = req.bresp;
  endtask

  task automatic read_status(int h, int m, output member_status_t status);
    ddb_axi_req req = make_read(m, ADDR_STATUS);
    transfer(h, req);
    status = req.rdata[0];
  endtask

  // a status read the test resolves itself, for members of a deferred group
  task automatic peek_status(int h, int m, output member_status_t status);
    ddb_axi_req req = make_read(m, ADDR_STATUS);
    req.check_data = 0;
    transfer(h, req);
    status = req.rdata[0];
  endtask

  task automatic read_result(int h, int m, output logic [DATA_W-1:0] result);
    ddb_axi_req req = make_read(m, ADDR_RESULT);
    transfer(h, req);
    result = req.rdata[0];
  endtask

  // after an accepted arrival: wait for the outcome the way software does
  task automatic await_outcome(int h, int m, bit waiting, int limit = 20000);
    member_status_t status;
    logic [DATA_W-1:0] result;
    if (waiting) begin
      wait_wake(h, m, limit);
      read_status(h, m, status);
    end else begin
      int polls = 0;
      do begin
        read_status(h, m, status);
        if (status.pending) repeat ($urandom_range(8, 1)) @(posedge axi_vif[h].clk_i);
        polls++;
      end while (status.pending && polls < limit / 8);
      check(!status.pending, $sformatf("hub %0d member %0d: still pending after %0d polls, status %h", h, m, polls,
                                       status));
    end
    read_result(h, m, result);
  endtask

  task automatic wait_wake(int h, int m, int limit = 20000);
    int waited = 0;
    while (axi_vif[h].wake[m] !== 1'b1 && waited < limit) begin
      @(posedge axi_vif[h].clk_i);
      waited++;
    end
    check(waited < limit, $sformatf("hub %0d member %0d: no wake within %0d cycles", h, m, limit));
  endtask

  // member threads; wait_mode 0 arrives, 1 arrives and waits, 2 picks at random each time
  process workers[$];
  int     active_workers;

  task automatic member_run(int h, int m, int g, int episodes, int gap_min, int gap_max, int wait_mode,
                            bit reads = 1);
    for (int e = 0; e < episodes; e++) begin
      logic [1:0] resp;
      bit waiting = (wait_mode == 2) ? 1'($urandom) : 1'(wait_mode);
      repeat ($urandom_range(gap_max, gap_min)) @(posedge axi_vif[h].clk_i);
      arrive(h, m, g, random_operand(model.grp[h][g].op), waiting, resp, model.grp[h][g].tenant);
      if (resp != AXI_OKAY) continue;
      if (reads) await_outcome(h, m, waiting, 50000);
      else if (waiting) wait_wake(h, m, 50000);
    end
  endtask

  task automatic spawn_member(int h, int m, int g, int episodes, int gap_min, int gap_max, int wait_mode,
                              bit reads = 1);
    active_workers++;
    fork
      begin
        workers.push_back(process::self());
        member_run(h, m, g, episodes, gap_min, gap_max, wait_mode, reads);
        active_workers--;
      end
    join_none
    #0;
  endtask

  // one arrival with a given operand, then the outcome
  task automatic spawn_arrival(int h, int m, int g, logic [DATA_W-1:0] operand, int gap_max, bit waiting);
    active_workers++;
    fork
      begin
        logic [1:0] resp;
        workers.push_back(process::self());
        repeat ($urandom_range(gap_max, 0)) @(posedge axi_vif[h].clk_i);
        arrive(h, m, g, operand, waiting, resp, model.grp[h][g].tenant);
        if (resp == AXI_OKAY) await_outcome(h, m, waiting, 50000);
        active_workers--;
      end
    join_none
    #0;
  endtask

  function void kill_workers();
    foreach (workers[i]) workers[i].kill();
    workers.delete();
    active_workers = 0;
  endfunction

  task automatic wait_workers(int limit = 400000);
    int waited = 0;
    while (active_workers > 0 && waited < limit) begin
      @(posedge axi_vif[0].clk_i);
      waited++;
    end
    check(active_workers == 0, $sformatf("%0d members still busy after %0d cycles", active_workers, limit));
  endtask

  // configuration

  task automatic reg_write(int h, logic [LITE_ADDR_W-1:0] addr, logic [31:0] data,
                           logic [1:0] exp_resp = AXI_OKAY);
    logic [1:0] resp;
    lite[h].write(addr, data, resp);
    check(resp == exp_resp, $sformatf("hub %0d: write %03h := %08h got %0d, expected %0d", h, addr, data, resp,
                                      exp_resp));
  endtask

  task automatic reg_read(int h, logic [LITE_ADDR_W-1:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    lite[h].read(addr, data, resp);
    check(resp == AXI_OKAY, $sformatf("hub %0d: read %03h got response %0d", h, addr, resp));
  endtask

  task automatic reg_read_refused(int h, logic [LITE_ADDR_W-1:0] addr);
    logic [31:0] data;
    logic [1:0] resp;
    lite[h].read(addr, data, resp);
    check(resp == AXI_SLVERR && data == '0, $sformatf("hub %0d: read of unmapped %03h got %0d data %08h", h, addr,
                                                       resp, data));
  endtask

  task automatic reg_expect(int h, logic [LITE_ADDR_W-1:0] addr, logic [31:0] exp,
                            logic [31:0] mask = '1);
    logic [31:0] data;
    reg_read(h, addr, data);
    check((data & mask) == (exp & mask), $sformatf("hub %0d: register %03h reads %08h, expected %08h (mask %08h)", h,
                                                   addr, data, exp, mask));
  endtask

  static function logic [31:0] pack_cfg(gcfg_t cfg);
    logic [31:0] v = '0;
    v[3:0] = cfg.child_mask;
    v[4] = cfg.root;
    v[11:8] = cfg.op;
    v[15:12] = cfg.tenant;
    v[17:16] = cfg.timeout_sel;
    v[22:20] = cfg.epoch;
    v[23] = cfg.sense;
    return v;
  endfunction

  task automatic group_command(int h, int g, cmd_e cmd, gcfg_t cfg, output bit ok);
    logic [1:0] resp;
    logic [63:0] mask = 64'(cfg.member_mask);
    bit tolerated = model.abort_tolerated[h][g];
    reg_write(h, REG_GCFG_MASK_LO, mask[31:0]);
    reg_write(h, REG_GCFG_MASK_HI, mask[63:32]);
    reg_write(h, REG_GCFG, pack_cfg(cfg));
    // the abort of a quiesce can reach the members before the B response, which the model waits for
    if (cmd == CMD_QUIESCE) model.abort_tolerated[h][g] = 1'b1;
    lite[h].write(REG_GCMD, {20'h0, 4'(cmd), 8'(g)}, resp);
    model.abort_tolerated[h][g] = tolerated;
    ok = model.command(h, g, cmd, cfg, cycle);
    if (cmd == CMD_QUIESCE && resp == AXI_OKAY) wait_drain(h);
    check(resp == (ok ? AXI_OKAY : AXI_SLVERR), $sformatf("hub %0d group %0d: %s answered %0d, model %s", h, g,
                                                          cmd.name(), resp, ok ? "accepts" : "refuses"));
  endtask

  // the cycle in which BVALID of a timed REG_GCMD write is first seen, -1 until then
  longint gcmd_b_seen[MAX_HUBS];

  task automatic timed_command(int h, int g, cmd_e cmd, gcfg_t cfg);
    logic [1:0] resp;
    logic [63:0] mask = 64'(cfg.member_mask);
    bit ok;
    reg_write(h, REG_GCFG_MASK_LO, mask[31:0]);
    reg_write(h, REG_GCFG_MASK_HI, mask[63:32]);
    reg_write(h, REG_GCFG, pack_cfg(cfg));
    gcmd_b_seen[h] = -1;
    fork
      while (gcmd_b_seen[h] < 0) begin
        @(negedge lite_vif[h].clk_i);
        if (lite_vif[h].bvalid) gcmd_b_seen[h] = cycle;
      end
    join_none
    lite[h].write(REG_GCMD, {20'h0, 4'(cmd), 8'(g)}, resp);
    ok = model.command(h, g, cmd, cfg, cycle);
    check(resp == (ok ? AXI_OKAY : AXI_SLVERR), $sformatf("hub %0d group %0d: %s answered %0d, model %s", h, g,
                                                          cmd.name(), resp, ok ? "accepts" : "refuses"));
  endtask

  // REG_STATUS with bits 3 and 4 against the quiesces that the model has in progress
  task automatic read_quiesce_status(int h, output logic [31:0] status);
    int most = model.quiesces(h);
    int least = model.quiesces(h, 1);
    reg_read(h, REG_STATUS, status);
    check(model.status_read(h, status[3], status[4]), $sformatf(
          "hub %0d: REG_STATUS %08h with %0d to %0d quiesces in progress in the model", h, status, least, most));
  endtask

  // REG_STATUS bit 3 is set while a quiesce is in progress, and its groups are QUIESCED once it reads 0
  task automatic wait_drain(int h, int limit = 2000);
    logic [31:0] status;
    int polls = 0;
    do begin
      read_quiesce_status(h, status);
      polls++;
    end while (status[3] && polls < limit);
    check(!status[3], $sformatf("hub %0d: drain did not end", h));
  endtask

  // poll until REG_STATUS bit 4 reads 0, so that the model lets the next quiesce take a place
  task automatic wait_quiesce_place(int h, int limit = 4000);
    logic [31:0] status;
    longint start = cycle;
    do read_quiesce_status(h, status); while (status[4] && cycle - start < limit);
    check(!status[4], $sformatf("hub %0d: REG_STATUS bit 4 still set after %0d cycles", h, limit));
  endtask

  task automatic group_cmd(int h, int g, cmd_e cmd);
    bit ok;
    gcfg_t cfg = '0;
    cfg.epoch = model.grp[h][g].epoch;
    cfg.sense = model.grp[h][g].sense;
    group_command(h, g, cmd, cfg, ok);
  endtask

  task automatic configure(int h, int g, gcfg_t cfg);
    bit ok;
    group_command(h, g, CMD_WRITE, cfg, ok);
    check(ok, $sformatf("hub %0d group %0d: WRITE refused by the model", h, g));
    group_command(h, g, CMD_ENABLE, cfg, ok);
  endtask

  // read a group back and compare every predicted field
  task automatic check_group(int h, int g);
    bit ok;
    gcfg_t cfg = '0;
    logic [31:0] data;
    logic [63:0] mask = 64'(model.grp[h][g].member_mask);
    logic [63:0] acc = model.grp[h][g].acc;
    group_command(h, g, CMD_READ, cfg, ok);
    reg_expect(h, REG_GRD_MASK_LO, mask[31:0]);
    reg_expect(h, REG_GRD_MASK_HI, mask[63:32]);
    reg_expect(h, REG_GRD_CFG, model.grd_cfg(h, g));
    reg_expect(h, REG_GRD_STATE, model.grd_state(h, g), model.grd_state_mask(h, g));
    if (model.grp[h][g].episode_known) begin
      reg_expect(h, REG_GRD_ACC_LO, acc[31:0]);
      reg_expect(h, REG_GRD_ACC_HI, acc[63:32]);
    end
  endtask

  task automatic wait_init(int h, int limit = 8 * NUM_GROUPS + 200);
    logic [31:0] status;
    int polls = 0;
    do begin
      reg_read(h, REG_STATUS, status);
      polls++;
    end while (!status[0] && polls < limit / 4);
    check(status[0], $sformatf("hub %0d: init_done never set", h));
  endtask

  function logic [LITE_ADDR_W-1:0] link_reg(int p, logic [LITE_ADDR_W-1:0] offset);
    return REG_LINK_BASE + LITE_ADDR_W'(p) * REG_LINK_STRIDE + offset;
  endfunction

  task automatic link_state(int h, int p, output link_state_e state);
    logic [31:0] data;
    reg_read(h, link_reg(p, REG_LINK_STATUS), data);
    state = link_state_e'(data[1:0]);
  endtask

  // poll a port until it reaches the state or the limit runs out
  task automatic wait_link(int h, int p, link_state_e want, int limit = 5000);
    link_state_e state;
    longint start = cycle;
    do link_state(h, p, state); while (state != want && cycle - start < limit);
    check(state == want, $sformatf("hub %0d port %0d: link %s after %0d cycles, expected %s", h, p, state.name(),
                                   limit, want.name()));
  endtask

  task automatic wait_link_lost(int h, int p, int limit = 20000);
    link_state_e state;
    longint start = cycle;
    do link_state(h, p, state); while (state == LINK_ACTIVE && cycle - start < limit);
    check(state != LINK_ACTIVE, $sformatf("hub %0d port %0d: link still ACTIVE after %0d cycles", h, p, limit));
  endtask

  // operands

  static function logic [DATA_W-1:0] random_operand(op_e op);
    logic [DATA_W-1:0] v = {$urandom, $urandom};
    if (op == OP_FMAX) begin
      case ($urandom % 10)
        0: v[31:0] = 32'h7f80_0000;
        1: v[31:0] = FP_NEG_INF;
        2: v[31:0] = 32'h0000_0000;
        3: v[31:0] = FP_NEG_ZERO;
        4: v[31:0] = {$urandom_range(1, 0) == 1, 8'hff, 23'($urandom_range(32'h7f_ffff, 1))};
        5: v[31:0] = {1'($urandom), 8'h00, 23'($urandom)};
        default: ;
      endcase
      return v;
    end
    case ($urandom % 8)
      0: v = '0;
      1: v = '1;
      2: v = {1'b1, 63'h0};
      3: v = {1'b0, {63{1'b1}}};
      4: v = 64'($urandom_range(16, 0));
      default: ;
    endcase
    return v;
  endfunction

endclass
