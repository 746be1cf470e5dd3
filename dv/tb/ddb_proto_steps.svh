task automatic wait_sweep_done(int h, int limit = 4000);
  logic [31:0] status;
  longint start = env.cycle;
  do env.reg_read(h, REG_STATUS, status); while (status[2] && env.cycle - start < limit);
  env.check(!status[2], $sformatf("hub %0d: link-fault sweep still running after %0d cycles", h, limit));
endtask

// irq_o must follow REG_FAULT and REG_IRQ_EN
task automatic expect_fault(int h, logic [31:0] mask, logic [31:0] value);
  logic [31:0] fault, enable;
  env.reg_expect(h, REG_FAULT, value, mask);
  env.reg_read(h, REG_FAULT, fault);
  env.reg_read(h, REG_IRQ_EN, enable);
  env.check(env.lite_vif[h].irq === |(fault & enable), $sformatf("hub %0d: irq_o %b with REG_FAULT %03h and REG_IRQ_EN %03h",
                                                                h, env.lite_vif[h].irq, fault, enable));
endtask

task automatic enable_irqs();
  for (int h = 0; h < hub_count; h++) env.reg_write(h, REG_IRQ_EN, 32'hf3f);
endtask

task automatic clear_faults(int h);
  env.reg_write(h, REG_FAULT, 32'hffff_ffff);
endtask

task automatic expect_route(int h, bit route);
  env.reg_expect(h, REG_STATUS, 32'(route) << 1, 32'h2);
  env.reg_expect(h, REG_ROUTE, BACKUP_EN ? 32'(route) : 32'h0);
endtask

// one member of a group at a hub, the highest index
function automatic int last_member(int g, int h);
  int member = -1;
  for (int m = 0; m < member_count; m++) if (tree_members[g][h][m]) member = m;
  return member;
endfunction

// every member of g but one arrives and waits
task automatic open_episode(int g, int skip_hub, int skip_member, logic [DATA_W-1:0] base = 64'h10);
  logic [1:0] resp;
  for (int h = 0; h < hub_count; h++)
    for (int m = 0; m < member_count; m++)
      if (tree_members[g][h][m] && !(h == skip_hub && m == skip_member)) begin
        env.arrive(h, m, g, base + 64'(h * NUM_MEMBERS + m), 1'b1, resp, env.model.grp[h][g].tenant);
        env.check(resp == AXI_OKAY, $sformatf("hub %0d member %0d: arrival to group %0d refused", h, m, g));
      end
endtask

// the outcome of every waiting member of g that the model has woken since its last read
task automatic await_group(int g, int limit = 20000);
  for (int h = 0; h < hub_count; h++)
    for (int m = 0; m < member_count; m++)
      if (tree_members[g][h][m] && env.model.mem[h][m].group == g && env.model.mem[h][m].wake)
        env.await_outcome(h, m, 1'b1, limit);
endtask

// the hub's view of a group's state, without the model
task automatic peek_group_state(int h, int g, output gstate_e state, output logic [EPOCH_W-1:0] epoch);
  logic [1:0] resp;
  logic [31:0] data;
  env.lite[h].write(REG_GCMD, {20'h0, 4'(CMD_READ), 8'(g)}, resp);
  env.reg_read(h, REG_GRD_STATE, data);
  state = gstate_e'(data[2:0]);
  env.reg_read(h, REG_GRD_CFG, data);
  epoch = data[22:20];
endtask

task automatic wait_group_state(int h, int g, gstate_e want, int limit = 3000);
  gstate_e state;
  logic [EPOCH_W-1:0] epoch;
  longint start = env.cycle;
  do peek_group_state(h, g, state, epoch); while (state != want && env.cycle - start < limit);
  env.check(state == want, $sformatf("hub %0d group %0d: state %s after %0d cycles, expected %s", h, g, state.name(),
                                     limit, want.name()));
endtask

// rewrite a group that is not ACTIVE with a new child mask, keeping the rest
task automatic rewrite_children(int h, int g, logic [NUM_CHILDREN-1:0] children);
  bit ok;
  gcfg_t cfg = '0;
  cfg.member_mask = env.model.grp[h][g].member_mask;
  cfg.child_mask = children;
  cfg.root = env.model.grp[h][g].root;
  cfg.op = env.model.grp[h][g].op;
  cfg.tenant = env.model.grp[h][g].tenant;
  cfg.timeout_sel = env.model.grp[h][g].timeout_sel;
  env.group_command(h, g, CMD_WRITE, cfg, ok);
  env.check(ok, $sformatf("hub %0d group %0d: rewrite refused", h, g));
endtask

// one epoch for the tree, then ACTIVE again from the root down
task automatic realign_tree(int g);
  logic [EPOCH_W-1:0] epoch = env.model.grp[0][g].epoch;
  for (int h = 0; h < hub_count; h++)
    if (tree_hubs[g][h] && env.model.grp[h][g].state != GS_DISABLED &&
        3'(env.model.grp[h][g].epoch - epoch) < 3'd4)
      epoch = env.model.grp[h][g].epoch;
  for (int h = 0; h < hub_count; h++) begin
    bit ok;
    gcfg_t cfg = '0;
    if (!tree_hubs[g][h]) continue;
    cfg.epoch = epoch;
    env.group_command(h, g, CMD_SET_EPOCH, cfg, ok);
    env.check(ok, $sformatf("hub %0d group %0d: SET_EPOCH refused", h, g));
  end
  for (int h = 0; h < hub_count; h++) begin
    if (!tree_hubs[g][h]) continue;
    case (env.model.grp[h][g].state)
      GS_ABORTED: env.group_cmd(h, g, CMD_REARM);
      GS_QUIESCED: env.group_cmd(h, g, CMD_REENABLE);
      GS_DISABLED: env.group_cmd(h, g, CMD_ENABLE);
      default: ;
    endcase
  end
endtask

// reprogram a group at a hub after the hub was reset, keeping its members and children
task automatic reprogram_hub(int h, int g);
  gcfg_t cfg = '0;
  bit ok;
  cfg.member_mask = tree_members[g][h];
  cfg.child_mask = child_mask_of(h, tree_hubs[g]);
  cfg.root = (h == 0);
  cfg.op = env.model.grp[0][g].op;
  cfg.tenant = env.model.grp[0][g].tenant;
  env.group_command(h, g, CMD_WRITE, cfg, ok);
  env.check(ok, $sformatf("hub %0d group %0d: WRITE after reset refused", h, g));
endtask

// asynchronous reset of one hub
task automatic reset_one_hub(int h, int hold = 6);
  #($urandom_range(9, 1));
  u_tree.hub_rst_n[h] = 1'b0;
  env.monitors_on[h] = 0;
  env.axi[h].stop();
  env.lite[h].stop();
  env.model.reset_hub(h);
  env.clear_hub_tracking(h);
  repeat (hold) @(posedge clk);
  @(negedge clk);
  #($urandom_range(3, 1));
  u_tree.hub_rst_n[h] = 1'b1;
  env.axi[h].start();
  env.monitors_on[h] = 1;
endtask

// model view of a dead link
function automatic void model_cut(int l, bit cut);
  env.model.cut[LINK_PARENT[l]][LINK_PARENT_PORT[l]] = cut;
endfunction

task automatic check_groups(int g);
  for (int h = 0; h < hub_count; h++) if (tree_hubs[g][h]) env.check_group(h, g);
endtask

// an outcome that depends on a race the model cannot time. the model takes the hub's outcome when it is
// one of the allowed ones.
task automatic settle_either(int h, int m, outcome_e other_a, outcome_e other_b);
  member_status_t status;
  env.wait_wake(h, m);
  env.peek_status(h, m, status);
  env.check(!status.pending && (status.outcome == env.model.mem[h][m].outcome || status.outcome == other_a ||
                                status.outcome == other_b),
            $sformatf("hub %0d member %0d: outcome %s, expected %s, %s or %s", h, m, status.outcome.name(),
                      env.model.mem[h][m].outcome.name(), other_a.name(), other_b.name()));
  $display("hub %0d member %0d: %s, model %s", h, m, status.outcome.name(), env.model.mem[h][m].outcome.name());
  if (status.outcome != env.model.mem[h][m].outcome) begin
    env.model.mem[h][m].outcome = status.outcome;
    env.model.mem[h][m].result = env.model.mem[h][m].parked;
  end
  env.model.mem[h][m].wake = 0;
  env.wake_unknown[h][m] = 0;
  env.clear_cycle[h][m] = env.cycle;
endtask

// a fixed number of members at each hub, and a deadline at one hub only
task automatic tree_group_exact(int g, op_e op, logic [TENANT_W-1:0] tenant, logic [NUM_HUBS-1:0] hubs,
                                int members, int timeout_hub = -1);
  tree_groups.push_back(g);
  tree_hubs[g] = hubs;
  for (int h = 0; h < hub_count; h++) begin
    gcfg_t cfg = '0;
    tree_members[g][h] = '0;
    if (!hubs[h]) continue;
    tree_members[g][h] = take_members(h, members);
    cfg.member_mask = tree_members[g][h];
    cfg.child_mask = child_mask_of(h, hubs);
    cfg.root = (h == 0);
    cfg.op = op;
    cfg.tenant = tenant;
    cfg.timeout_sel = (h == timeout_hub) ? 2'd1 : 2'd0;
    env.configure(h, g, cfg);
  end
endtask
