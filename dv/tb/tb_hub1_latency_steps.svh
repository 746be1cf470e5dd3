bit used_groups[NUM_GROUPS];

// bring-up of the far ends the test asks for, with every enabled link ACTIVE at both ends
task automatic boot(bit with_faults, logic [FAR_PORTS-1:0] ports = '1);
  faults = with_faults;
  repeat (8) @(posedge clk);
  @(negedge clk);
  rst_n = 1'b1;
  env.monitors_on[0] = 1;
  env.wait_init(0);
  if (faults) env.reg_write(0, REG_RETRY_LIMIT, 255);
  for (int p = 0; p < FAR_PORTS; p++) if (ports[p]) env.reg_write(0, env.link_reg(p, REG_LINK_CTRL), 32'd1);
  for (int p = 0; p < FAR_PORTS; p++) begin
    int waited = 0;
    if (!ports[p]) continue;
    env.wait_link(0, p, LINK_ACTIVE);
    while (far_status[p].state != LINK_ACTIVE && waited < 5000) begin
      @(posedge clk);
      waited++;
    end
    env.check(far_status[p].state == LINK_ACTIVE, $sformatf("far end of port %0d not ACTIVE", p));
  end
  // the parent exists in the model only, with this hub on its port 0
  env.model.connect(1, 0, 0);
  foreach (used_groups[g]) used_groups[g] = 0;
endtask

function automatic int pick_group();
  int g;
  do g = $urandom_range(NUM_GROUPS - 1, 0); while (used_groups[g]);
  used_groups[g] = 1;
  return g;
endfunction

function automatic gcfg_t group_cfg(logic [NUM_MEMBERS-1:0] members, logic [NUM_CHILDREN-1:0] children, bit root,
                                    op_e op, logic [TENANT_W-1:0] tenant);
  gcfg_t cfg = '0;
  cfg.member_mask = members;
  cfg.child_mask = children;
  cfg.root = root;
  cfg.op = op;
  cfg.tenant = tenant;
  return cfg;
endfunction

// below a root, the model's parent holds its release back on a second port until the test sends RELEASE
task automatic setup_group(int g, op_e op, logic [NUM_MEMBERS-1:0] members, logic [NUM_CHILDREN-1:0] children,
                           bit root, logic [TENANT_W-1:0] tenant);
  env.configure(0, g, group_cfg(members, children, root, op, tenant));
  if (!root) begin
    gcfg_t parent = '0;
    bit ok;
    parent.child_mask = 4'b0011;
    parent.root = 1'b1;
    parent.op = op;
    ok = env.model.command(1, g, CMD_WRITE, parent);
    ok &= env.model.command(1, g, CMD_ENABLE, parent);
    env.check(ok, $sformatf("model parent of group %0d not enabled", g));
  end
endtask

// operands; FADD takes small whole numbers, whose sums are exact in any order

function automatic logic [DATA_W-1:0] pick_operand(op_e op, output int unsigned whole);
  whole = $urandom_range(1000, 1);
  if (op == OP_FADD) return {32'h0, ddb_model::fp32_whole(whole)};
  return {$urandom, $urandom};
endfunction

// the whole number that fp32_whole encoded
function automatic int unsigned fp32_to_whole(logic [31:0] value);
  int exponent = int'(value[30:23]) - 127;
  if (value == 0) return 0;
  return (32'h80_0000 | 32'(value[22:0])) >> (23 - exponent);
endfunction

// far-end messages

task automatic send_arrive(int p, int g, logic [DATA_W-1:0] operand);
  msg_t msg = '0;
  msg.ftype = FLIT_ARRIVE;
  msg.group = FLIT_GROUP_W'(g);
  msg.sense = env.model.grp[0][g].sense;
  msg.epoch = env.model.grp[0][g].epoch;
  msg.op = env.model.grp[0][g].op;
  msg.operand = operand;
  env.model.child_arrive(0, p, g, msg.epoch, msg.sense, operand, ddb_model::fold_format(msg.op), env.cycle);
  far_outbox[p].push_back(msg);
endtask

// RELEASE from the parent, with the result that the model's parent computes from the hub's ARRIVE and an
// operand of its own
task automatic send_release(int g, int member, output logic [DATA_W-1:0] result);
  msg_t msg = '0;
  int unsigned whole;
  logic [DATA_W-1:0] extra = pick_operand(env.model.grp[0][g].op, whole);
  env.model.fadd_expected[1][g] = ddb_model::fp32_whole(whole + fp32_to_whole(env.model.fadd_expected[0][g]));
  msg.ftype = FLIT_RELEASE;
  msg.group = FLIT_GROUP_W'(g);
  msg.sense = env.model.grp[0][g].sense;
  msg.epoch = env.model.grp[0][g].epoch;
  env.model.child_arrive(1, 1, g, env.model.grp[1][g].epoch, env.model.grp[1][g].sense, extra,
                         ddb_model::fold_format(env.model.grp[1][g].op), env.cycle);
  env.check(env.model.mem[0][member].outcome == OUT_RELEASED, $sformatf("group %0d: model did not release", g));
  result = env.model.mem[0][member].result;
  msg.operand = result;
  far_outbox[PORT_PARENT].push_back(msg);
endtask

task automatic wait_inbox(int p, int count, int limit = 20000);
  int waited = 0;
  while (far_inbox[p].size() < count && waited < limit) begin
    @(posedge clk);
    waited++;
  end
  env.check(far_inbox[p].size() >= count, $sformatf("port %0d: %0d messages after %0d cycles, expected %0d", p,
                                                    far_inbox[p].size(), limit, count));
endtask

task automatic expect_message(int p, flit_type_e ftype, int g, logic [EPOCH_W-1:0] epoch, logic sense,
                              logic [DATA_W-1:0] operand);
  msg_t msg;
  wait_inbox(p, 1, 2000);
  if (far_inbox[p].size() == 0) return;
  msg = far_inbox[p].pop_front();
  env.check(msg.ftype == ftype && int'(msg.group) == g && msg.epoch == epoch && msg.sense == sense, $sformatf(
            "port %0d: %s group %0d epoch %0d sense %0b, expected %s group %0d epoch %0d sense %0b", p,
            msg.ftype.name(), msg.group, msg.epoch, msg.sense, ftype.name(), g, epoch, sense));
  env.check(msg.operand == operand, $sformatf("port %0d: %s of group %0d carries %h, expected %h", p, ftype.name(), g,
                                              msg.operand, operand));
endtask
