// cycles from AR acceptance to RVALID with RREADY high and no earlier read outstanding
localparam int STATUS_READ_LATENCY = 3;
localparam int RESULT_READ_LATENCY_MAX = STATUS_READ_LATENCY + TABLE_WAIT_MAX;

class fadd_case;
  string       name;
  logic [63:0] mask;
  logic [31:0] expected;
  logic [31:0] operand[64];
endclass

fadd_case fadd_cases[$];

// generated sums

task automatic read_fadd_cases(string path);
  int fd = $fopen(path, "r");
  if (fd == 0) $fatal(1, "FAIL %s: cannot open %s", test_name, path);
  while (!$feof(fd)) begin
    string line;
    fadd_case entry;
    int offset;
    void'($fgets(line, fd));
    if (line.len() < 32 || line[0] == "#") continue;
    entry = new();
    void'($sscanf(line, "%s %h %h", entry.name, entry.mask, entry.expected));
    offset = entry.name.len() + 27;
    for (int i = 0; i < 64; i++) begin
      void'($sscanf(line.substr(offset, offset + 7), "%h", entry.operand[i]));
      offset += 9;
    end
    fadd_cases.push_back(entry);
  end
  $fclose(fd);
endtask

task automatic load_fadd_cases();
  if (fadd_cases.size() > 0) return;
  read_fadd_cases("dv/tests/cases/fadd_hub1_cases.txt");
  read_fadd_cases("dv/tests/cases/fadd_audit_hub1.txt");
  env.check(NUM_MEMBERS == 64, "the generated sums are for 64 member slots");
endtask

function automatic fadd_case find_fadd_case(string name, int index);
  int seen = 0;
  foreach (fadd_cases[i])
    if (fadd_cases[i].name == name) begin
      if (seen == index) return fadd_cases[i];
      seen++;
    end
  $fatal(1, "FAIL %s: no case %s %0d", test_name, name, index);
  return null;
endfunction

function automatic gcfg_t fadd_cfg(logic [NUM_MEMBERS-1:0] members, logic [TENANT_W-1:0] tenant);
  return root_cfg(members, OP_FADD, tenant);
endfunction

// common steps

task automatic expect_result(int m, logic [DATA_W-1:0] value, string what);
  logic [DATA_W-1:0] result;
  env.read_result(0, m, result);
  env.check(result == value, $sformatf("%s: member %0d result %h, expected %h", what, m, result, value));
endtask

// The member threads are counted here and not as workers, so that episodes of several groups can run
// side by side.
task automatic run_fadd_episode(int g, fadd_case entry, int gap_max, string what);
  int members[$];
  int remaining;
  env.model.fadd_expected[0][g] = entry.expected;
  for (int m = 0; m < member_count; m++) if (entry.mask[m]) members.push_back(m);
  members.shuffle();
  remaining = members.size();
  foreach (members[k])
    fork
      automatic int member = members[k];
      begin
        logic [1:0] resp;
        bit waiting = 1'($urandom);
        repeat ($urandom_range(gap_max, 0)) @(posedge clk);
        env.arrive(0, member, g, {$urandom, entry.operand[member]}, waiting, resp, env.model.grp[0][g].tenant);
        if (resp == AXI_OKAY) env.await_outcome(0, member, waiting, 50000);
        remaining--;
      end
    join_none
  while (remaining > 0) @(posedge clk);
  foreach (members[k]) expect_result(members[k], {32'h0, entry.expected}, what);
endtask

// the episode fields of an open group, without its acc
task automatic check_group_state(int g);
  bit ok;
  gcfg_t cfg = '0;
  env.group_command(0, g, CMD_READ, cfg, ok);
  env.reg_expect(0, REG_GRD_STATE, env.model.grd_state(0, g), env.model.grd_state_mask(0, g));
endtask

task automatic submit_arrival(int m, int g, logic [DATA_W-1:0] operand, bit waiting, logic [TENANT_W-1:0] tenant,
                              output ddb_axi_req req);
  req = env.make_write(m, (waiting ? ADDR_WAIT : ADDR_ARRIVE) + 16'(8 * g), operand, tenant);
  env.axi[0].submit(req);
endtask

task automatic wait_requests(ddb_axi_req requests[$]);
  foreach (requests[i]) while (!requests[i].done) @(posedge clk);
endtask

// These reads are left unchecked by the environment, which cannot tell on which side of an arrival they
// were sampled, and the test checks them itself.
task automatic submit_read_stream(int m, int count, ref ddb_axi_req reads[$]);
  for (int i = 0; i < count; i++) begin
    ddb_axi_req req = env.make_read(m, (i % 2) ? ADDR_STATUS : ADDR_RESULT);
    req.check_data = 0;
    reads.push_back(req);
    env.axi[0].submit(req);
  end
endtask

// after unchecked reads the wake line is left to the next checked read
function automatic void forget_wake(int m);
  env.model.mem[0][m].wake = 0;
  env.wake_unknown[0][m] = 1;
endfunction

// the command registers are set up in advance, so the command write itself lands in a known cycle
task automatic stage_command(gcfg_t cfg);
  logic [63:0] mask = 64'(cfg.member_mask);
  env.reg_write(0, REG_GCFG_MASK_LO, mask[31:0]);
  env.reg_write(0, REG_GCFG_MASK_HI, mask[63:32]);
  env.reg_write(0, REG_GCFG, ddb_env::pack_cfg(cfg));
endtask

// tests

// every result row held by one member, then every member releasing again while all rows are in use
task automatic test_rows_all_used();
  int members[$];
  logic [DATA_W-1:0] operand[NUM_MEMBERS];
  op_e ops[6] = '{OP_ADD, OP_OR, OP_XOR, OP_MIN_U, OP_MAX_U, OP_AND};
  boot();
  for (int m = 0; m < member_count; m++)
    env.configure(0, 2 * m + 1, root_cfg(64'(1) << m, ops[m%6], TENANT_W'(m)));

  for (int pass = 0; pass < 3; pass++) begin
    ddb_axi_req writes[$];
    shuffle_members(members);
    foreach (members[k]) begin
      int m = members[k];
      ddb_axi_req req;
      operand[m] = {$urandom, $urandom};
      submit_arrival(m, 2 * m + 1, operand[m], 1'($urandom), TENANT_W'(m), req);
      writes.push_back(req);
    end
    wait_requests(writes);
    foreach (writes[i])
      env.check(writes[i].bresp == AXI_OKAY, $sformatf("pass %0d: arrival of member %0d refused", pass,
                                                         writes[i].member));
    env.wait_cycles(20);
    if (pass == 0) continue;
    foreach (members[k]) expect_result(members[k], operand[members[k]], $sformatf("pass %0d", pass));
  end

  // eight shared groups hold eight rows, then single-member episodes with reads in flight
  for (int i = 0; i < 8; i++) begin
    logic [NUM_MEMBERS-1:0] mask = '0;
    for (int k = 0; k < 8; k++) mask[8*i+k] = 1'b1;
    env.configure(0, 2 * i + 130, root_cfg(mask, OP_ADD, 4'hc));
    for (int k = 0; k < 8; k++) env.spawn_member(0, 8 * i + k, 2 * i + 130, 2, 0, 6, 1, 0);
  end
  wait_workers();
  for (int m = 0; m < member_count; m++) begin
    logic [DATA_W-1:0] result;
    env.read_result(0, m, result);
    env.check(result == env.model.row_value(0, m), $sformatf("shared group: member %0d result %h, expected %h", m,
                                                             result, env.model.row_value(0, m)));
  end
  for (int m = 0; m < member_count; m++) env.spawn_member(0, m, 2 * m + 1, 3, 0, 10, 2, 1);
  wait_workers();
  check_all_groups();
endtask

// Reads are sampled one at a time in address order, and a count or a release changes the status and the
// result in one cycle. Each read of a back-to-back stream is therefore classed as before or after the
// event from its own data, and the classes must not go back within the stream.
function automatic int read_stage(ddb_axi_req req, logic [DATA_W-1:0] old_value, logic [DATA_W-1:0] new_value,
                                  bit releasing);
  member_status_t status = req.rdata[0];
  if (req.addr == ADDR_RESULT) return (req.rdata[0] == old_value) ? 0 : ((req.rdata[0] == new_value) ? 1 : -1);
  if (releasing) return status.pending ? (status.counted ? 0 : -1) : (status.outcome == OUT_RELEASED ? 1 : -1);
  return status.counted ? 1 : 0;
endfunction

task automatic check_stream(ddb_axi_req reads[$], logic [DATA_W-1:0] old_value, logic [DATA_W-1:0] new_value,
                            bit releasing, longint event_edge, string what, output bit straddled);
  int stage = 0;
  bit first_seen[2] = '{0, 0};
  foreach (reads[i]) begin
    int now = read_stage(reads[i], old_value, new_value, releasing);
    string kind = (reads[i].addr == ADDR_RESULT) ? "result" : "status";
    env.check(now >= 0, $sformatf("%s: %s read %0d returned %h", what, kind, i, reads[i].rdata[0]));
    if (now < 0) continue;
    env.check(now >= stage, $sformatf("%s: %s read %0d returned %h from before the %s after a read from after it",
                                      what, kind, i, reads[i].rdata[0], releasing ? "release" : "count"));
    if (event_edge >= 0 && reads[i].accept_cycle >= event_edge)
      env.check(now == 1, $sformatf("%s: %s read %0d accepted after the release returned %h", what, kind, i,
                                    reads[i].rdata[0]));
    first_seen[now] = 1;
    stage = now;
  end
  straddled = first_seen[0] && first_seen[1];
endtask

// release, count and refusal, each met by a stream of reads
task automatic test_result_read_edges();
  int g = 40;
  int g_other = 41;
  int straddled_release = 0;
  int straddled_count = 0;
  logic [DATA_W-1:0] last;
  logic [1:0] resp;
  boot();
  env.axi[0].quiet_timing();
  env.configure(0, g, root_cfg(64'h3, OP_ADD, 4'h3));
  env.configure(0, g_other, root_cfg(64'h6, OP_XOR, 4'h3));

  // a first result for member 0
  env.arrive(0, 0, g, 64'h1111, 1'b0, resp, 4'h3);
  env.arrive(0, 1, g, 64'h2222, 1'b0, resp, 4'h3);
  env.await_outcome(0, 0, 1'b0);
  env.await_outcome(0, 1, 1'b0);
  last = 64'h3333;

  for (int trial = 0; trial < 16; trial++) begin
    ddb_axi_req reads[$];
    ddb_axi_req write;
    logic [DATA_W-1:0] operand = {$urandom, $urandom};
    logic [DATA_W-1:0] partner = {$urandom, $urandom};
    longint phase_start;
    bit straddled;

    // the count of member 0's next arrival
    submit_read_stream(0, 24, reads);
    env.wait_cycles(trial % 8);
    submit_arrival(0, g, operand, 1'b1, 4'h3, write);
    wait_requests(reads);
    forget_wake(0);
    while (!write.done) @(posedge clk);
    env.check(write.bresp == AXI_OKAY, "arrival of member 0 refused");
    check_stream(reads, last, 64'h0, 1'b0, -1, $sformatf("trial %0d count", trial), straddled);
    straddled_count += straddled;

    // the release, member 1 completing after a swept delay
    reads.delete();
    phase_start = env.cycle;
    submit_read_stream(0, 24, reads);
    env.wait_cycles(trial);
    submit_arrival(1, g, partner, 1'b0, 4'h3, write);
    wait_requests(reads);
    forget_wake(0);
    while (!write.done) @(posedge clk);
    env.wait_cycles(10);
    env.check(env.rise_cycle[0][0] > phase_start, $sformatf("trial %0d: wake 0 never rose", trial));
    check_stream(reads, 64'h0, operand + partner, 1'b1, env.rise_cycle[0][0], $sformatf("trial %0d release", trial),
                 straddled);
    straddled_release += straddled;
    last = operand + partner;
    env.await_outcome(0, 0, 1'b0);
    env.await_outcome(0, 1, 1'b0);

    // refusals by tenant and by member
    for (int kind = 0; kind < 2; kind++) begin
      member_status_t before_status;
      env.read_status(0, 0, before_status);
      reads.delete();
      submit_read_stream(0, 16, reads);
      env.wait_cycles(trial % 6);
      if (kind == 0) submit_arrival(0, g, 64'h5, 1'($urandom), 4'h4, write);
      else submit_arrival(0, g_other, 64'h6, 1'($urandom), 4'h3, write);
      wait_requests(reads);
      forget_wake(0);
      while (!write.done) @(posedge clk);
      env.check(write.bresp == AXI_SLVERR, $sformatf("trial %0d: refused arrival answered OKAY", trial));
      foreach (reads[i]) begin
        logic [DATA_W-1:0] seen = reads[i].rdata[0];
        if (reads[i].addr != ADDR_RESULT) continue;
        env.check(seen == last, $sformatf("trial %0d: result read around a refusal returned %h, expected %h", trial,
                                          seen, last));
      end
      begin
        member_status_t status;
        env.read_status(0, 0, status);
        env.check(status.outcome == (kind == 0 ? OUT_REF_TENANT : OUT_REF_MEMBER), $sformatf(
                  "trial %0d: refusal outcome %s", trial, status.outcome.name()));
        env.check({status.epoch, status.sense} == {before_status.epoch, before_status.sense},
                  $sformatf("trial %0d: a refusal changed the epoch and sense of the status", trial));
      end
      expect_result(0, last, $sformatf("trial %0d after a refusal", trial));
    end
  end

  // an abort of a counted member leaves no result to read
  env.arrive(0, 0, g, 64'h77, 1'b0, resp, 4'h3);
  env.group_cmd(0, g, CMD_QUIESCE);
  env.await_outcome(0, 0, 1'b0);
  expect_result(0, 64'h0, "after an abort");
  env.group_cmd(0, g, CMD_REENABLE);

  $display("result_read_edges: read streams across %0d of 16 counts and %0d of 16 releases", straddled_count,
           straddled_release);
  env.check(straddled_count > 0 && straddled_release > 0, "no read stream crossed a count and a release");
  check_all_groups();
endtask

// FADD episodes of four groups on members 32 to 63, episode after episode
int fold_traffic_threads;
bit fold_traffic_stop;

task automatic start_fold_traffic(int first_group, int episodes);
  fold_traffic_stop = 0;
  for (int t = 0; t < 4; t++) begin
    fadd_case entry = find_fadd_case($sformatf("traffic%0d", t), 0);
    env.configure(0, first_group + t, fadd_cfg(entry.mask, 4'he));
  end
  for (int t = 0; t < 4; t++)
    fork
      automatic int traffic = t;
      begin
        fold_traffic_threads++;
        for (int e = 0; e < episodes && !fold_traffic_stop; e++) begin
          fadd_case entry = find_fadd_case($sformatf("traffic%0d", traffic), e % 16);
          run_fadd_episode(first_group + traffic, entry, 3, $sformatf("traffic %0d episode %0d", traffic, e));
        end
        fold_traffic_threads--;
      end
    join_none
endtask

task automatic wait_fold_traffic();
  int waited = 0;
  while (fold_traffic_threads > 0 && waited < 400000) begin
    @(posedge clk);
    waited++;
  end
  env.check(fold_traffic_threads == 0, "FADD traffic did not end");
endtask

// result reads of idle members under FADD traffic, each timed from AR acceptance to RVALID
task automatic test_result_read_fold_traffic();
  longint ar_cycle[$];
  int ar_bound[$];
  int result_worst = 0;
  int status_worst = 0;
  int over = 0;
  int reads = 0;
  bit watch = 1;
  logic [DATA_W-1:0] value[8];
  boot();
  load_fadd_cases();
  env.lag_window = 200;
  env.axi[0].quiet_timing();
  for (int m = 0; m < 8; m++) begin
    logic [1:0] resp;
    env.configure(0, 10 + m, root_cfg(64'(1) << m, OP_ADD, 4'h1));
    value[m] = {$urandom, $urandom};
    env.arrive(0, m, 10 + m, value[m], 1'b0, resp, 4'h1);
    env.await_outcome(0, m, 1'b0);
  end

  // every read is timed, with 5 cycles allowed for each earlier read still outstanding
  fork
    while (watch) begin
      @(negedge clk);
      #1;
      if (env.axi_vif[0].rvalid && env.axi_vif[0].rready && ar_cycle.size() > 0) begin
        int latency = int'(env.cycle - ar_cycle.pop_front());
        int bound = ar_bound.pop_front();
        if (bound == RESULT_READ_LATENCY_MAX && latency > result_worst) result_worst = latency;
        if (bound == STATUS_READ_LATENCY && latency > status_worst) status_worst = latency;
        if (latency > bound) begin
          over++;
          env.fail($sformatf("a read took %0d cycles from AR acceptance to RVALID, bound %0d", latency, bound));
        end
      end
      if (env.axi_vif[0].arvalid && env.axi_vif[0].arready) begin
        ar_bound.push_back(((env.axi_vif[0].araddr == ADDR_RESULT) ? RESULT_READ_LATENCY_MAX : STATUS_READ_LATENCY) +
                           5 * ar_cycle.size());
        ar_cycle.push_back(env.cycle);
      end
    end
  join_none

  // a reader of idle members alongside the FADD traffic
  start_fold_traffic(100, 16);
  #0;
  while (fold_traffic_threads > 0) begin
    int m = $urandom_range(7, 0);
    logic [DATA_W-1:0] result;
    expect_result(m, value[m], "under fold traffic");
    reads++;
  end
  wait_fold_traffic();
  watch = 0;

  $display("result_read_fold_traffic: %0d reads of idle members, worst %0d cycles for a lone result read (bound %0d)",
           reads, result_worst, RESULT_READ_LATENCY_MAX);
  $display("result_read_fold_traffic: worst %0d cycles for a lone status read (bound %0d), %0d reads over their bound",
           status_worst, STATUS_READ_LATENCY, over);
  env.check(reads > 50, "too few reads under fold traffic");
  check_all_groups();
endtask

// a member's read and its next arrival meet while another tenant's group releases (DR-27)
task automatic test_result_read_same_member();
  int g = 50;
  int g_other = 51;
  int m = 5;
  logic [NUM_MEMBERS-1:0] other_mask = 64'hff << 16;
  logic [DATA_W-1:0] last;
  logic [1:0] resp;
  int offset_hits[3] = '{0, 0, 0};
  boot();
  load_fadd_cases();
  env.lag_window = 200;
  env.axi[0].quiet_timing();
  env.configure(0, g, root_cfg(64'h60, OP_ADD, 4'h1));
  env.configure(0, g_other, root_cfg(other_mask, OP_OR, 4'h2));
  env.arrive(0, 5, g, 64'h100, 1'b0, resp, 4'h1);
  env.arrive(0, 6, g, 64'h200, 1'b0, resp, 4'h1);
  env.await_outcome(0, 5, 1'b0);
  env.await_outcome(0, 6, 1'b0);
  last = 64'h300;
  start_fold_traffic(100, 1000);

  for (int trial = 0; trial < 49; trial++) begin
    int read_offset = trial % 7;
    int other_offset = (trial / 7) % 7;
    logic [DATA_W-1:0] operand = {16'h5555, 16'(trial), $urandom} & ~64'hff;
    logic [DATA_W-1:0] other_value = {16'haaaa, 48'(trial) << 8} | 64'hff;
    ddb_axi_req requests[$];
    ddb_axi_req write;
    ddb_axi_req other_write;

    // the other tenant's group waits for its last member
    for (int k = 16; k < 23; k++) env.arrive(0, k, g_other, other_value, 1'b0, resp, 4'h2);

    // reads and the arrival in cycles -3 to 3 of each other, the other release close behind
    fork
      begin
        repeat (3) @(negedge clk);
        submit_arrival(m, g, operand, 1'b0, 4'h1, write);
      end
      begin
        repeat (read_offset) @(negedge clk);
        for (int k = 0; k < 3; k++) begin
          ddb_axi_req req = env.make_read(m, ADDR_RESULT);
          requests.push_back(req);
          env.axi[0].submit(req);
        end
      end
      begin
        repeat (other_offset + 2) @(negedge clk);
        submit_arrival(23, g_other, other_value, 1'b0, 4'h2, other_write);
      end
    join
    requests.push_back(write);
    requests.push_back(other_write);
    wait_requests(requests);
    foreach (requests[i]) begin
      logic [DATA_W-1:0] seen;
      longint offset;
      if (!requests[i].is_read) continue;
      offset = requests[i].accept_cycle - write.accept_cycle;
      if (offset >= -1 && offset <= 1) offset_hits[offset+1]++;
      seen = requests[i].rdata[0];
      env.check(seen == last || seen == 0, $sformatf(
                "trial %0d: member %0d read %h around its arrival, expected %h or 0 (the other tenant's result is %h)",
                trial, m, seen, last, other_value));
    end

    // the member's own episode ends and its result is read
    env.arrive(0, 6, g, 64'h1, 1'b0, resp, 4'h1);
    for (int k = 16; k < 24; k++) env.await_outcome(0, k, 1'b0);
    env.await_outcome(0, 5, 1'b0);
    env.await_outcome(0, 6, 1'b0);
    last = operand + 64'h1;
    expect_result(m, last, $sformatf("trial %0d", trial));
  end
  fold_traffic_stop = 1;
  wait_fold_traffic();

  // AR against W acceptance of the member's arrival
  $display("result_read_same_member: reads accepted one cycle before, in and one cycle after the arrival: %0d %0d %0d",
           offset_hits[0], offset_hits[1], offset_hits[2]);
  foreach (offset_hits[i])
    env.check(offset_hits[i] > 0, $sformatf("no read accepted %0d cycles from the arrival", i - 1));
  check_all_groups();
endtask

// the directed infinities and zeros at one hub
task automatic test_fadd_inf_zero();
  int count = 0;
  boot();
  load_fadd_cases();
  foreach (fadd_cases[i]) begin
    if (fadd_cases[i].name != "inf_zero") continue;
    env.configure(0, 60 + count, fadd_cfg(fadd_cases[i].mask, 4'h7));
    run_fadd_episode(60 + count, fadd_cases[i], 6, $sformatf("inf_zero case %0d", count));
    count++;
  end
  $display("fadd_inf_zero: %0d episodes", count);
  check_all_groups();
endtask

// 32 FADD groups open at once, each with one member counted
task automatic test_fadd_open_groups();
  logic [1:0] resp;
  boot();
  load_fadd_cases();
  for (int g = 0; g < member_count / 2; g++) begin
    fadd_case entry = find_fadd_case("open32", g);
    env.configure(0, 3 * g, fadd_cfg(entry.mask, 4'h2));
    env.model.fadd_expected[0][3*g] = entry.expected;
  end
  for (int g = 0; g < member_count / 2; g++) begin
    fadd_case entry = find_fadd_case("open32", g);
    env.arrive(0, g, 3 * g, {$urandom, entry.operand[g]}, 1'b1, resp, 4'h2);
    env.check(resp == AXI_OKAY, $sformatf("FADD arrival %0d refused with %0d groups open", g, g));
  end
  for (int g = 0; g < member_count / 2; g += 5) check_group_state(3 * g);
  for (int g = 0; g < member_count / 2; g++) begin
    fadd_case entry = find_fadd_case("open32", g);
    int m = g + member_count / 2;
    env.spawn_arrival(0, m, 3 * g, {$urandom, entry.operand[m]}, 10, 1'b0);
  end
  wait_workers();
  for (int g = 0; g < member_count / 2; g++) begin
    fadd_case entry = find_fadd_case("open32", g);
    env.await_outcome(0, g, 1'b1);
    expect_result(g, {32'h0, entry.expected}, $sformatf("group %0d", 3 * g));
    expect_result(g + member_count / 2, {32'h0, entry.expected}, $sformatf("group %0d", 3 * g));
  end
  check_all_groups();
endtask

// arrival orders in which one row holds partials of different levels (DR-24)
task automatic test_fadd_level_orders();
  int orders[2][8] = '{'{1, 0, 6, 7, 5, 4, 2, 3}, '{1, 0, 4, 5, 6, 7, 2, 3}};
  int g = 30;
  boot();
  load_fadd_cases();
  env.axi[0].quiet_timing();
  env.configure(0, g, fadd_cfg(64'hff, 4'h8));
  for (int k = 0; k < 4; k++) begin
    fadd_case entry = find_fadd_case("levels", k);
    for (int order = 0; order < 2; order++)
      for (int gap = 0; gap < 24; gap += 6) begin
        logic [1:0] resp;
        env.model.fadd_expected[0][g] = entry.expected;
        for (int i = 0; i < 8; i++) begin
          int m = orders[order][i];
          env.arrive(0, m, g, {$urandom, entry.operand[m]}, 1'b0, resp, 4'h8);
          env.check(resp == AXI_OKAY, $sformatf("case %0d: arrival of member %0d refused", k, m));
          env.wait_cycles(gap);
        end
        for (int m = 0; m < 8; m++) env.await_outcome(0, m, 1'b0);
        for (int m = 0; m < 8; m++)
          expect_result(m, {32'h0, entry.expected}, $sformatf("case %0d order %0d gap %0d", k, order, gap));
      end
  end
  check_all_groups();
endtask

// a second arrival of a member pending on an FADD group changes nothing (DR-11)
task automatic test_fadd_busy_pending();
  int g_other = 91;
  boot();
  load_fadd_cases();
  env.configure(0, g_other, fadd_cfg(64'h3, 4'h5));
  for (int k = 0; k < 6; k++) begin
    fadd_case entry = find_fadd_case("busy", k);
    int g = 80 + k;
    int members[$];
    int last_member;
    int busy_member;
    logic [1:0] resp;
    member_status_t status_before;
    member_status_t status_after;
    env.axi[0].random_timing();
    env.configure(0, g, fadd_cfg(entry.mask, 4'h5));
    env.model.fadd_expected[0][g] = entry.expected;
    for (int m = 0; m < member_count; m++) if (entry.mask[m]) members.push_back(m);
    members.shuffle();
    last_member = members.pop_back();
    foreach (members[i]) env.arrive(0, members[i], g, {$urandom, entry.operand[members[i]]}, 1'(i % 2), resp, 4'h5);
    busy_member = members[$urandom_range(members.size() - 1, 0)];
    env.wait_cycles(40);
    env.read_status(0, busy_member, status_before);

    // busy arrivals to the same group, both windows, and to another FADD group
    env.arrive(0, busy_member, g, 64'h7f80_0000, 1'b0, resp, 4'h5);
    env.arrive(0, busy_member, g, 64'hffc0_0001, 1'b1, resp, 4'h5);
    env.arrive(0, busy_member, g_other, 64'h4000_0000, 1'b1, resp, 4'h5);
    env.arrive(0, busy_member, g, 64'h1, 1'b0, resp, 4'h0);
    env.read_status(0, busy_member, status_after);
    env.check(status_after == status_before, $sformatf("case %0d: status %h after busy arrivals, %h before", k,
                                                      status_after, status_before));
    expect_result(busy_member, 64'h0, $sformatf("case %0d while counted", k));
    env.check_group(0, g_other);

    env.arrive(0, last_member, g, {$urandom, entry.operand[last_member]}, 1'b0, resp, 4'h5);
    env.check(resp == AXI_OKAY, $sformatf("case %0d: last arrival refused", k));
    env.await_outcome(0, last_member, 1'b0);
    foreach (members[i]) env.await_outcome(0, members[i], 1'(i % 2));
    foreach (members[i]) expect_result(members[i], {32'h0, entry.expected}, $sformatf("case %0d", k));
    expect_result(last_member, {32'h0, entry.expected}, $sformatf("case %0d", k));
  end
  check_all_groups();
endtask

// a quiesce aborts an FADD burst while its fold work is queued, and the aborted members enter another
// FADD group at once (DR-26)
task automatic test_fadd_abort_chain();
  int g = 200;
  int g_next = 201;
  boot();
  load_fadd_cases();
  for (int trial = 0; trial < 8; trial++) begin
    fadd_case burst = find_fadd_case("chain_burst", trial);
    fadd_case next = find_fadd_case("chain_next", trial);
    int late = $urandom_range(member_count - 1, 0);
    ddb_axi_req writes[$];
    ddb_axi_req movers[$];
    logic [1:0] resp;
    gcfg_t cfg = fadd_cfg(burst.mask, 4'h9);
    bit ok;
    int members_done = 0;

    env.axi[0].quiet_timing();
    if (trial == 0) env.configure(0, g, cfg);
    if (trial == 0) env.configure(0, g_next, fadd_cfg(next.mask, 4'h9));
    env.model.fadd_expected[0][g_next] = next.expected;
    cfg.epoch = env.model.grp[0][g].epoch;
    cfg.sense = env.model.grp[0][g].sense;
    stage_command(cfg);

    // the burst, every member but one, waiting
    for (int m = 0; m < member_count; m++) begin
      ddb_axi_req req;
      if (m == late) continue;
      submit_arrival(m, g, {$urandom, burst.operand[m]}, 1'b1, 4'h9, req);
      writes.push_back(req);
    end
    wait_requests(writes);
    foreach (writes[i]) env.check(writes[i].bresp == AXI_OKAY, $sformatf("trial %0d: burst arrival refused", trial));

    // each member moves to the next group as soon as its wake shows the abort
    for (int m = 0; m < member_count; m++) begin
      if (m == late) continue;
      fork
        automatic int member = m;
        begin
          ddb_axi_req req;
          while (env.axi_vif[0].wake[member] !== 1'b1) @(negedge clk);
          submit_arrival(member, g_next, {$urandom, next.operand[member]}, 1'b0, 4'h9, req);
          movers.push_back(req);
          members_done++;
        end
      join_none
    end

    // the abort, a few cycles after the last B
    env.wait_cycles(trial * 2);
    fork
      env.lite[0].write(REG_GCMD, {20'h0, 4'(CMD_QUIESCE), 8'(g)}, resp);
      ok = env.model.command(0, g, CMD_QUIESCE, cfg, env.cycle);
    join
    env.check(ok && resp == AXI_OKAY, $sformatf("trial %0d: quiesce answered %0d", trial, resp));
    env.wait_drain(0);
    while (members_done < member_count - 1) @(posedge clk);
    wait_requests(movers);
    foreach (movers[i])
      env.check(movers[i].bresp == AXI_OKAY, $sformatf("trial %0d: member %0d refused by the next group", trial,
                                                       movers[i].member));

    // the late member, then a whole episode of the aborted group
    env.arrive(0, late, g_next, {$urandom, next.operand[late]}, 1'b0, resp, 4'h9);
    for (int m = 0; m < member_count; m++) env.await_outcome(0, m, 1'b0);
    for (int m = 0; m < member_count; m++) expect_result(m, {32'h0, next.expected}, $sformatf("trial %0d next", trial));
    env.group_cmd(0, g, CMD_REENABLE);
    env.axi[0].random_timing();
    run_fadd_episode(g, burst, 4, $sformatf("trial %0d after the abort", trial));
    env.check_group(0, g);
  end
  check_all_groups();
endtask

// partials of an aborted episode must not be taken up when eight aborts bring the epoch back
task automatic test_fadd_epoch_wrap();
  boot();
  load_fadd_cases();
  for (int k = 0; k < 4; k++) begin
    fadd_case entry = find_fadd_case("wrap", k);
    int g = 220 + k;
    int members[$];
    gcfg_t cfg = fadd_cfg(entry.mask, 4'h4);
    logic [EPOCH_W-1:0] start;
    bit ok;
    logic [1:0] resp;
    for (int m = 0; m < member_count; m++) if (entry.mask[m]) members.push_back(m);
    cfg.epoch = EPOCH_W'($urandom);
    start = cfg.epoch;
    env.group_command(0, g, CMD_WRITE, cfg, ok);
    env.group_command(0, g, CMD_SET_EPOCH, cfg, ok);
    env.group_command(0, g, CMD_ENABLE, cfg, ok);

    // round 0 leaves a partial of the two lowest members, rounds 1 to 7 count the highest one alone
    for (int round = 0; round < 8; round++) begin
      if (round == 0) begin
        env.arrive(0, members[0], g, 64'h4f00_0000, 1'b0, resp, 4'h4);
        env.arrive(0, members[1], g, 64'h4e80_0000, 1'b0, resp, 4'h4);
      end else env.arrive(0, members[$], g, 64'hcf00_0000, 1'b0, resp, 4'h4);
      env.check(resp == AXI_OKAY, $sformatf("mask %h round %0d: arrival refused", entry.mask, round));
      env.wait_cycles(60);
      env.group_cmd(0, g, CMD_QUIESCE);
      env.group_cmd(0, g, CMD_REENABLE);
    end
    env.check(env.model.grp[0][g].epoch == start, "the model epoch did not wrap");
    env.check_group(0, g);
    foreach (members[i]) if (env.model.mem[0][members[i]].outcome != OUT_NONE) env.await_outcome(0, members[i], 1'b0);

    // the next episode, highest slot first
    env.model.fadd_expected[0][g] = entry.expected;
    for (int i = members.size() - 1; i >= 0; i--) begin
      env.arrive(0, members[i], g, {$urandom, entry.operand[members[i]]}, 1'b0, resp, 4'h4);
      env.check(resp == AXI_OKAY, $sformatf("mask %h: arrival of member %0d refused", entry.mask, members[i]));
      if (i % 4 == 0) env.wait_cycles(8);
    end
    foreach (members[i]) env.await_outcome(0, members[i], 1'b0);
    foreach (members[i])
      expect_result(members[i], {32'h0, entry.expected}, $sformatf("mask %h after the wrap", entry.mask));
  end
  check_all_groups();
endtask
