// stated figures in cycles, for an undisturbed event and for each cause that adds to it
localparam int LEAF_CYCLES = 8;
localparam int LEAF_BURST_CYCLES = 37;
localparam int HUB_CYCLES = 5;
localparam int WAKE_CYCLES = 4;
localparam int NULL_HOLD = 3;
localparam int ADJACENT_WAIT = 1;
localparam int ADJACENT_WAIT_FADD = 5;
localparam int SLOT_CYCLES = 2;
localparam int SPACED_ARRIVE_CYCLES = 4;
localparam int FORCED_CHECK_WAIT = 2;
localparam int REFUSED_BURST_CYCLES = 2;
localparam int TABLE_WAIT = TABLE_WAIT_MAX;

// the fold's figures, which change with its design
localparam int FOLD_LONE = 3;
localparam int FOLD_CHILD_LAST = 7;

typedef enum int {
  KIND_LEAF,
  KIND_MID,
  KIND_ROOT
} kind_e;

// episodes of each group per operator, in a variable so that the episode loop is not unrolled
int episodes = 100;
int burst_episodes = 10;
int free_members[$];

// measured cases in the order of their first sample
string case_names[$];
int    case_bound[string];
bit    case_optional[string];
int    case_values[string][$];
bit    measure_a;
bit    measure_b;
bit    measure_c;

function automatic void declare_case(string name, int bound, bit optional = 1'b0);
  case_names.push_back(name);
  case_bound[name] = bound;
  case_optional[name] = optional;
endfunction

function automatic void record(string name, int value);
  case_values[name].push_back(value);
endfunction

// an episode with a cause is its own case, whose bound is the undisturbed figure plus what the causes add
function automatic void record_cause(string name, int bound, string causes, int value);
  if (causes == "") begin
    record(name, value);
    return;
  end
  name = {name, causes};
  if (!case_bound.exists(name)) declare_case(name, bound, 1'b1);
  env.check(case_bound[name] == bound, $sformatf("%s: bound %0d and %0d", name, case_bound[name], bound));
  record(name, value);
endfunction

// a NULL whose last beat went out just before the flit's first beat held it
function automatic bit null_ahead(int p, longint start);
  return null_end[p] >= 0 && null_end[p] == start - 1;
endfunction

// a forced timeout check takes the slot of whatever event waits, of any group
function automatic bit check_ahead(longint first, longint last);
  return forced_check >= first && forced_check <= last;
endfunction

function automatic int worst_of(string name);
  int worst = case_values[name][0];
  foreach (case_values[name][k]) if (case_values[name][k] > worst) worst = case_values[name][k];
  return worst;
endfunction

// one line per case with the count of every value seen
function automatic void report_cases();
  $display("%-32s %8s %6s %6s %10s  %s", "case", "episodes", "mean", "worst", "bound", "cycles:episodes");
  foreach (case_names[i]) begin
    string name = case_names[i];
    string spread = "";
    int count[int];
    real mean = 0.0;
    if (case_values[name].size() == 0) begin
      if (!case_optional[name]) env.fail($sformatf("%s: no episode measured", name));
      continue;
    end
    foreach (case_values[name][k]) begin
      count[case_values[name][k]]++;
      mean += real'(case_values[name][k]);
    end
    mean /= real'(case_values[name].size());
    foreach (count[v]) spread = {spread, $sformatf(" %0d:%0d", v, count[v])};
    $display("%-32s %8d %6.1f %6d %10d %s", name, case_values[name].size(), mean, worst_of(name), case_bound[name],
             spread);
  end
  foreach (case_names[i])
    if (case_values[case_names[i]].size() > 0)
      env.check(worst_of(case_names[i]) <= case_bound[case_names[i]], $sformatf(
                "%s: worst %0d cycles, bound %0d", case_names[i], worst_of(case_names[i]),
                case_bound[case_names[i]]));
endfunction

// bounds of the undisturbed cases; a B RELEASE down is bounded by HUB_CYCLES and C by WAKE_CYCLES
function automatic int leaf_bound(op_e op, bit burst);
  if (burst) return LEAF_BURST_CYCLES;
  return LEAF_CYCLES + ((op == OP_FADD) ? FOLD_LONE : 0);
endfunction

function automatic int up_bound(op_e op);
  return HUB_CYCLES + ((op == OP_FADD) ? FOLD_CHILD_LAST : 0);
endfunction

// child ARRIVEs of the group queued ahead of the last one; the spacing rule holds the second FADD one a slot more
function automatic int queued_wait(op_e op, int queued);
  if (queued == 0) return 0;
  if (op == OP_FADD) return SPACED_ARRIVE_CYCLES + SLOT_CYCLES * (queued - 1);
  return SLOT_CYCLES * queued;
endfunction

function automatic string label(op_e op);
  string name = op.name();
  return name.substr(3, name.len() - 1);
endfunction

// expected values

function automatic logic [DATA_W-1:0] expected_value(op_e op, logic [DATA_W-1:0] sum, int unsigned whole);
  case (op)
    OP_ADD: return sum;
    OP_FADD: return {32'h0, ddb_model::fp32_whole(whole)};
    default: return '0;
  endcase
endfunction

function automatic logic [NUM_MEMBERS-1:0] take_members(int count);
  logic [NUM_MEMBERS-1:0] mask = '0;
  repeat (count) mask[free_members.pop_front()] = 1'b1;
  return mask;
endfunction

// steps of an episode

task automatic spawn_local(int m, int g, logic [DATA_W-1:0] operand, int delay, bit waiting);
  env.active_workers++;
  fork
    begin
      logic [1:0] resp;
      env.workers.push_back(process::self());
      repeat (delay) @(posedge clk);
      env.arrive(0, m, g, operand, waiting, resp, env.model.grp[0][g].tenant);
      env.check(resp == AXI_OKAY, $sformatf("member %0d: arrival to group %0d answered %0d", m, g, resp));
      if (resp == AXI_OKAY) env.await_outcome(0, m, waiting, 50000);
      env.active_workers--;
    end
  join_none
  #0;
endtask

task automatic wait_counted(logic [NUM_MEMBERS-1:0] members);
  int waited = 0;
  bit done;
  do begin
    done = 1;
    for (int m = 0; m < NUM_MEMBERS; m++) if (members[m] && !env.model.mem[0][m].counted) done = 0;
    if (!done) @(posedge clk);
    waited++;
  end while (!done && waited < 5000);
  env.check(done, "local arrivals not accepted");
endtask

function automatic longint first_release_out(int g, logic [NUM_CHILDREN-1:0] children);
  longint first = -1;
  for (int p = 0; p < NUM_CHILDREN; p++)
    if (children[p] && down_tx_start[p][g] >= 0 && (first < 0 || down_tx_start[p][g] < first))
      first = down_tx_start[p][g];
  return first;
endfunction

// a leaf episode: every member arrives, the ARRIVE goes up, the parent releases
task automatic leaf_episode(int g, logic [NUM_MEMBERS-1:0] members, bit burst = 1'b0);
  op_e op = env.model.grp[0][g].op;
  logic [EPOCH_W-1:0] epoch = env.model.grp[0][g].epoch;
  logic sense = env.model.grp[0][g].sense;
  logic [DATA_W-1:0] sum = '0;
  logic [DATA_W-1:0] result;
  logic [DATA_W-1:0] operand[NUM_MEMBERS];
  int delay[NUM_MEMBERS];
  int unsigned whole = 0;
  logic [NUM_MEMBERS-1:0] waiting = '0;
  int first = -1;
  longint wake = -1;

  up_tx_start[g] = -1;
  down_rx_end[g] = -1;
  for (int m = 0; m < NUM_MEMBERS; m++) begin
    int unsigned part;
    if (!members[m]) continue;
    operand[m] = pick_operand(op, part);
    sum += operand[m];
    whole += part;
    waiting[m] = (first < 0) || 1'($urandom);
    delay[m] = $urandom_range(24, 0);
    if (first < 0) first = m;
    wake_rise[m] = -1;
  end
  if (burst) burst_order(members, delay);
  env.model.fadd_expected[0][g] = ddb_model::fp32_whole(whole);
  for (int m = 0; m < NUM_MEMBERS; m++) if (members[m]) spawn_local(m, g, operand[m], delay[m], waiting[m]);

  fold_refused = 0;
  expect_message(PORT_PARENT, FLIT_ARRIVE, g, epoch, sense, expected_value(op, sum, whole));
  env.check(up_tx_start[g] > last_w_accept, $sformatf("group %0d: ARRIVE not seen after the last arrival", g));
  if (measure_a) begin
    string name = burst ? "A leaf FADD burst" : $sformatf("A leaf %s", label(op));
    string causes = "";
    int bound = leaf_bound(op, burst);
    // an FADD arrival can still wait four cycles after its W beat, behind the previous one of its group;
    // in a burst the last arrival always has one ahead, so its figure already counts that wait
    if (!burst && previous_w_accept >= 0 && last_w_accept - previous_w_accept <= ((op == OP_FADD) ? 4 : 2)) begin
      causes = {causes, " adjacent"};
      bound += (op == OP_FADD) ? ADJACENT_WAIT_FADD : ADJACENT_WAIT;
    end
    if (check_ahead(last_w_accept, up_tx_start[g])) begin
      causes = {causes, " check"};
      bound += FORCED_CHECK_WAIT;
    end
    // the parent port is held without a break by the checks of an idle hub, so an overdue NULL can meet it
    if (null_ahead(PORT_PARENT, up_tx_start[g])) begin
      causes = {causes, " NULL"};
      bound += NULL_HOLD;
    end
    if (fold_refused > 0) begin
      causes = {causes, " refused"};
      bound += REFUSED_BURST_CYCLES * fold_refused;
    end
    record_cause(name, bound, causes, int'(up_tx_start[g] - last_w_accept));
  end

  repeat ($urandom_range(40, 0)) @(posedge clk);
  send_release(g, first, result);
  release_held = 0;
  env.wait_workers();
  for (int m = 0; m < NUM_MEMBERS; m++)
    if (waiting[m] && wake_rise[m] > down_rx_end[g] && (wake < 0 || wake_rise[m] < wake)) wake = wake_rise[m];
  env.check(down_rx_end[g] >= 0 && wake >= 0, $sformatf("group %0d: no wake after the RELEASE", g));
  if (measure_c && wake >= 0) begin
    int held = (release_held > TABLE_WAIT) ? TABLE_WAIT : release_held;
    string causes = (held > 0) ? " table" : "";
    int bound = WAKE_CYCLES + held;
    env.check(release_held <= TABLE_WAIT, $sformatf("group %0d: release held %0d cycles", g, release_held));
    if (check_ahead(down_rx_end[g] - 3, wake)) begin
      causes = {causes, " check"};
      bound += FORCED_CHECK_WAIT;
    end
    record_cause($sformatf("C leaf %s", label(op)), bound, causes, int'(wake - down_rx_end[g]));
  end
endtask

// the fold's worst burst: every block of eight slots completes with one of the last eight arrivals, which
// queue one a cycle behind the others
function automatic void burst_order(logic [NUM_MEMBERS-1:0] members, ref int delay[NUM_MEMBERS]);
  int early[$];
  int last[$];
  for (int base = 0; base < NUM_MEMBERS; base += 8) begin
    int block[$];
    for (int m = base; m < base + 8; m++) if (members[m]) block.push_back(m);
    block.shuffle();
    if (block.size() == 0) continue;
    last.push_back(block.pop_back());
    foreach (block[i]) early.push_back(block[i]);
  end
  early.shuffle();
  last.shuffle();
  foreach (last[i]) early.push_back(last[i]);
  foreach (early[i]) delay[early[i]] = i;
endfunction

// a mid hub or root episode: local members arrive first, then the children one by one
task automatic hub_episode(int g, logic [NUM_MEMBERS-1:0] members, logic [NUM_CHILDREN-1:0] children, bit root);
  op_e op = env.model.grp[0][g].op;
  logic [EPOCH_W-1:0] epoch = env.model.grp[0][g].epoch;
  logic sense = env.model.grp[0][g].sense;
  logic [DATA_W-1:0] sum = '0;
  logic [DATA_W-1:0] result;
  logic [DATA_W-1:0] child_operand[NUM_CHILDREN];
  int unsigned whole = 0;
  int order[$];
  int first = -1;
  bit together = ($urandom_range(2, 0) == 0);
  int out_port;
  longint out;
  longint child_in;
  string causes;
  int queued;

  up_tx_start[g] = -1;
  clear_child_rx(g);
  down_rx_end[g] = -1;
  for (int p = 0; p < NUM_CHILDREN; p++) down_tx_start[p][g] = -1;
  for (int m = 0; m < NUM_MEMBERS; m++) begin
    logic [DATA_W-1:0] operand;
    int unsigned part;
    if (!members[m]) continue;
    operand = pick_operand(op, part);
    sum += operand;
    whole += part;
    if (first < 0) first = m;
    spawn_local(m, g, operand, $urandom_range(24, 0), 1'($urandom));
  end
  for (int p = 0; p < NUM_CHILDREN; p++) begin
    int unsigned part;
    if (!children[p]) continue;
    child_operand[p] = pick_operand(op, part);
    sum += child_operand[p];
    whole += part;
    order.push_back(p);
  end
  order.shuffle();
  env.model.fadd_expected[0][g] = ddb_model::fp32_whole(whole);

  wait_counted(members);
  repeat ($urandom_range(30, 12)) @(posedge clk);
  foreach (order[i]) begin
    if (i > 0 && !together) repeat ($urandom_range(30, 8)) @(posedge clk);
    send_arrive(order[i], g, child_operand[order[i]]);
  end
  queued = together ? order.size() - 1 : 0;
  causes = (queued > 0) ? $sformatf(" %0d queued", queued) : "";
  fold_refused = 0;

  if (!root) begin
    expect_message(PORT_PARENT, FLIT_ARRIVE, g, epoch, sense, expected_value(op, sum, whole));
    child_in = last_child_rx(g);
    env.check(child_in >= 0 && up_tx_start[g] > child_in, $sformatf(
              "group %0d: ARRIVE sent before the last child ARRIVE was received", g));
    if (measure_b) begin
      string up_causes = causes;
      int bound = up_bound(op) + queued_wait(op, queued);
      if (null_ahead(PORT_PARENT, up_tx_start[g])) begin
        up_causes = {up_causes, " NULL"};
        bound += NULL_HOLD;
      end
      if (check_ahead(child_in - 3, up_tx_start[g])) begin
        up_causes = {up_causes, " check"};
        bound += FORCED_CHECK_WAIT;
      end
      if (fold_refused > 0) begin
        up_causes = {up_causes, " refused"};
        bound += fold_refused;
      end
      record_cause($sformatf("B mid up %s", label(op)), bound, up_causes, int'(up_tx_start[g] - child_in));
    end
    repeat ($urandom_range(40, 0)) @(posedge clk);
    send_release(g, first, result);
  end else begin
    env.check(env.model.mem[0][first].outcome == OUT_RELEASED, $sformatf("group %0d: model did not release", g));
    result = env.model.mem[0][first].result;
    env.check(result == expected_value(op, sum, whole), $sformatf("group %0d: model result %h, expected %h", g,
                                                                  result, expected_value(op, sum, whole)));
  end

  foreach (order[i]) expect_message(order[i], FLIT_RELEASE, g, epoch, sense, result);
  out = first_release_out(g, children);
  out_port = -1;
  for (int p = 0; p < NUM_CHILDREN; p++) if (children[p] && down_tx_start[p][g] == out) out_port = p;
  if (root) begin
    child_in = last_child_rx(g);
    env.check(child_in >= 0 && out > child_in, $sformatf("group %0d: RELEASE before the last ARRIVE", g));
    if (measure_b) begin
      int bound = up_bound(op) + queued_wait(op, queued);
      // an integer RELEASE can start NULL_HOLD_MAX cycles into its hold only behind three queued ARRIVEs
      if (out_port >= 0 && null_ahead(out_port, out)) begin
        causes = {causes, " NULL"};
        if (op == OP_FADD || queued == NUM_CHILDREN - 1) bound += NULL_HOLD;
      end
      if (check_ahead(child_in - 3, out)) begin
        causes = {causes, " check"};
        bound += FORCED_CHECK_WAIT;
      end
      if (fold_refused > 0) begin
        causes = {causes, " refused"};
        bound += fold_refused;
      end
      record_cause($sformatf("B root %s", label(op)), bound, causes, int'(out - child_in));
    end
  end else begin
    env.check(down_rx_end[g] >= 0 && out > down_rx_end[g], $sformatf("group %0d: RELEASE out before in", g));
    if (measure_b) begin
      int bound = HUB_CYCLES;
      string down_causes = "";
      // the RELEASE starts well within NULL_HOLD_MAX cycles of its hold, so no NULL is allowed for
      if (out_port >= 0 && null_ahead(out_port, out)) down_causes = " NULL";
      if (check_ahead(down_rx_end[g] - 3, out)) begin
        down_causes = {down_causes, " check"};
        bound += FORCED_CHECK_WAIT;
      end
      record_cause($sformatf("B mid down %s", label(op)), bound, down_causes, int'(out - down_rx_end[g]));
    end
  end
  env.wait_workers();
endtask

// groups of one operator and their episodes in random order, one episode at a time
task automatic run_operator(op_e op, bit leaves, bit hubs);
  int groups[$];
  kind_e kinds[$];
  logic [NUM_MEMBERS-1:0] members[$];
  logic [NUM_CHILDREN-1:0] children[$];
  int todo[$];

  if (leaves) begin
    groups.push_back(pick_group());
    kinds.push_back(KIND_LEAF);
    members.push_back(take_members((op == OP_FADD) ? 1 : $urandom_range(4, 1)));
    children.push_back('0);
  end
  if (hubs)
    for (int k = 0; k < 4; k++) begin
      groups.push_back(pick_group());
      kinds.push_back((k < 2) ? KIND_MID : KIND_ROOT);
      members.push_back(take_members($urandom_range(2, 1)));
      children.push_back((k % 2 == 0) ? 4'b1111 : NUM_CHILDREN'($urandom_range(15, 1)));
    end
  foreach (groups[i])
    setup_group(groups[i], op, members[i], children[i], kinds[i] == KIND_ROOT, TENANT_W'($urandom));
  if (measure_a) declare_case($sformatf("A leaf %s", label(op)), leaf_bound(op, 1'b0));
  if (measure_b) begin
    declare_case($sformatf("B mid up %s", label(op)), up_bound(op));
    declare_case($sformatf("B mid down %s", label(op)), HUB_CYCLES);
    declare_case($sformatf("B root %s", label(op)), up_bound(op));
  end
  if (measure_c) declare_case($sformatf("C leaf %s", label(op)), WAKE_CYCLES);

  foreach (groups[i]) repeat (episodes) todo.push_back(i);
  todo.shuffle();
  foreach (todo[k]) begin
    int i = todo[k];
    repeat ($urandom_range(60, 0)) @(posedge clk);
    if (kinds[i] == KIND_LEAF) leaf_episode(groups[i], members[i]);
    else hub_episode(groups[i], members[i], children[i], kinds[i] == KIND_ROOT);
  end

  foreach (groups[i]) env.check_group(0, groups[i]);
  foreach (members[i]) for (int m = 0; m < NUM_MEMBERS; m++) if (members[i][m]) free_members.push_back(m);
endtask

// a leaf FADD group over every member, with the AXI master issuing without delays
task automatic run_burst();
  int g = pick_group();
  logic [NUM_MEMBERS-1:0] members = take_members(NUM_MEMBERS);
  setup_group(g, OP_FADD, members, '0, 1'b0, TENANT_W'($urandom));
  declare_case("A leaf FADD burst", leaf_bound(OP_FADD, 1'b1));
  env.axi[0].quiet_timing();
  for (int e = 0; e < burst_episodes; e++) begin
    repeat ($urandom_range(60, 0)) @(posedge clk);
    leaf_episode(g, members, 1'b1);
  end
  env.axi[0].random_timing();
  env.check_group(0, g);
  for (int m = 0; m < NUM_MEMBERS; m++) if (members[m]) free_members.push_back(m);
endtask

task automatic run_allowances(bit a, bit b, bit c);
  op_e ops[$] = '{OP_NONE, OP_ADD};
  if (FP32_EN) ops.push_back(OP_FADD);
  env.max_errors = 100;
  measure_a = a;
  measure_b = b;
  measure_c = c;
  boot(1'b0);
  for (int m = 0; m < NUM_MEMBERS; m++) free_members.push_back(m);
  free_members.shuffle();
  foreach (ops[i]) run_operator(ops[i], a || c, b);
  if (a && FP32_EN) run_burst();
  env.check_wakes(0);
  env.reg_expect(0, REG_PROTO_COUNT, 0);
  env.reg_expect(0, REG_STALE_COUNT, 0);
  for (int p = 0; p < FAR_PORTS; p++) begin
    env.reg_expect(0, env.link_reg(p, REG_LINK_STATUS), LINK_ACTIVE, 32'h3);
    env.check(far_inbox[p].size() == 0, $sformatf("port %0d: %0d messages left over", p, far_inbox[p].size()));
  end
  $display("PHY delay %0d, header in beat %0d", phy_delay(), HEADER_BEAT);
  report_cases();
endtask
