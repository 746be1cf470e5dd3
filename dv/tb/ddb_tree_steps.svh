// loop bounds held in variables, so that Verilator does not unroll the member loops of every hub
int member_count = NUM_MEMBERS;
int hub_count = NUM_HUBS;

logic [NUM_MEMBERS-1:0] used_members[NUM_HUBS];
bit                     used_groups[NUM_GROUPS];
int                     tree_groups[$];
logic [NUM_HUBS-1:0]    tree_hubs[NUM_GROUPS];
logic [NUM_MEMBERS-1:0] tree_members[NUM_GROUPS][NUM_HUBS];

// common steps

// The bookkeeping arrays above start from random values under --x-initial unique. The bench clears them
// once before the test, because tree_group picks only members that are not marked as used.
function automatic void clear_tree_state();
  for (int h = 0; h < hub_count; h++) used_members[h] = '0;
  for (int g = 0; g < NUM_GROUPS; g++) begin
    used_groups[g] = 0;
    tree_hubs[g] = '0;
    for (int h = 0; h < hub_count; h++) tree_members[g][h] = '0;
  end
  tree_groups.delete();
endfunction

task automatic wait_workers(int limit = 300000);
  env.wait_workers(limit);
endtask

function automatic bit primary_link(int l);
  return LINK_CHILD_PORT[l] == PORT_PARENT;
endfunction

task automatic enable_link(int l, bit enable = 1'b1);
  env.reg_write(LINK_PARENT[l], env.link_reg(LINK_PARENT_PORT[l], REG_LINK_CTRL), 32'(enable));
  env.reg_write(LINK_CHILD[l], env.link_reg(LINK_CHILD_PORT[l], REG_LINK_CTRL), 32'(enable));
endtask

task automatic wait_link_active(int l, int limit = 5000);
  env.wait_link(LINK_PARENT[l], LINK_PARENT_PORT[l], LINK_ACTIVE, limit);
  env.wait_link(LINK_CHILD[l], LINK_CHILD_PORT[l], LINK_ACTIVE, limit);
endtask

task automatic boot_tree();
  repeat (8) @(posedge clk);
  @(negedge clk);
  rst_n = 1'b1;
  for (int h = 0; h < hub_count; h++) env.monitors_on[h] = 1;
  for (int h = 0; h < hub_count; h++) env.wait_init(h);
  for (int l = 0; l < NUM_LINKS; l++) if (primary_link(l)) enable_link(l);
  for (int l = 0; l < NUM_LINKS; l++) if (primary_link(l)) wait_link_active(l);
endtask

function automatic int pick_group();
  int g;
  do g = $urandom_range(NUM_GROUPS - 1, 0); while (used_groups[g]);
  used_groups[g] = 1;
  return g;
endfunction

function automatic logic [NUM_CHILDREN-1:0] child_mask_of(int h, logic [NUM_HUBS-1:0] hubs);
  logic [NUM_CHILDREN-1:0] mask = '0;
  for (int l = 0; l < NUM_LINKS; l++)
    if (primary_link(l) && LINK_PARENT[l] == h && hubs[LINK_CHILD[l]]) mask[LINK_PARENT_PORT[l]] = 1'b1;
  return mask;
endfunction

function automatic logic [NUM_MEMBERS-1:0] take_members(int h, int count);
  logic [NUM_MEMBERS-1:0] mask = '0;
  for (int k = 0; k < count; k++) begin
    int m;
    int tries = 0;
    do begin
      m = $urandom_range(NUM_MEMBERS - 1, 0);
      tries++;
    end while (used_members[h][m] && tries < 1000);
    if (used_members[h][m]) break;
    used_members[h][m] = 1'b1;
    mask[m] = 1'b1;
  end
  return mask;
endfunction

// program one group over the hubs of a subtree, with members at every hub of it
task automatic tree_group(int g, op_e op, logic [TENANT_W-1:0] tenant, logic [NUM_HUBS-1:0] hubs, int max_members,
                          int root_timeout_sel = 0, logic [NUM_HUBS-1:0] member_hubs = '1);
  tree_groups.push_back(g);
  tree_hubs[g] = hubs;
  for (int h = 0; h < hub_count; h++) begin
    gcfg_t cfg = '0;
    tree_members[g][h] = '0;
    if (!hubs[h]) continue;
    if (member_hubs[h] || child_mask_of(h, hubs) == '0) begin
      tree_members[g][h] = take_members(h, $urandom_range(max_members, 1));
      env.check(tree_members[g][h] != '0, $sformatf("hub %0d: no free member for group %0d", h, g));
    end
    cfg.member_mask = tree_members[g][h];
    cfg.child_mask = child_mask_of(h, hubs);
    cfg.root = (h == 0);
    cfg.op = op;
    cfg.tenant = tenant;
    cfg.timeout_sel = (h == 0) ? 2'(root_timeout_sel) : 2'd0;
    env.configure(h, g, cfg);
  end
endtask

// every member of g runs its episodes, arriving at random with random waiting
task automatic spawn_group(int g, int episodes, int max_gap);
  int todo[$];
  for (int h = 0; h < hub_count; h++)
    for (int m = 0; m < member_count; m++) if (tree_members[g][h][m]) todo.push_back(h * NUM_MEMBERS + m);
  foreach (todo[i]) env.spawn_member(todo[i] / NUM_MEMBERS, todo[i] % NUM_MEMBERS, g, episodes, 0, max_gap, 2);
endtask

task automatic check_tree();
  foreach (tree_groups[i])
    for (int h = 0; h < hub_count; h++) if (tree_hubs[tree_groups[i]][h]) env.check_group(h, tree_groups[i]);
  for (int h = 0; h < hub_count; h++) begin
    env.check_wakes(h);
    env.reg_expect(h, REG_PROTO_COUNT, env.model.proto_count[h]);
  end
endtask

task automatic set_corruption(int rate);
  for (int l = 0; l < NUM_LINKS; l++) begin
    u_tree.corrupt_ab[l] = rate;
    u_tree.corrupt_ba[l] = rate;
  end
endtask

task automatic report_links();
  for (int l = 0; l < NUM_LINKS; l++) begin
    logic [31:0] crc_parent, crc_child, replays_parent, replays_child;
    if (!primary_link(l)) continue;
    env.reg_read(LINK_PARENT[l], env.link_reg(LINK_PARENT_PORT[l], REG_LINK_CRC_ERR), crc_parent);
    env.reg_read(LINK_CHILD[l], env.link_reg(LINK_CHILD_PORT[l], REG_LINK_CRC_ERR), crc_child);
    env.reg_read(LINK_PARENT[l], env.link_reg(LINK_PARENT_PORT[l], REG_LINK_REPLAYS), replays_parent);
    env.reg_read(LINK_CHILD[l], env.link_reg(LINK_CHILD_PORT[l], REG_LINK_REPLAYS), replays_child);
    $display("link %0d: beats %0d/%0d, corrupted %0d/%0d, crc errors %0d/%0d, replays %0d/%0d", l, u_tree.beats_ab[l],
             u_tree.beats_ba[l], u_tree.hits_ab[l], u_tree.hits_ba[l], crc_child, crc_parent, replays_parent, replays_child);
  end
endtask

// the furthest epoch of a group, written to every hub of it and re-armed from the root down
task automatic realign(int g);
  logic [EPOCH_W-1:0] epoch = env.model.grp[0][g].epoch;
  for (int h = 0; h < hub_count; h++)
    if (tree_hubs[g][h] && 3'(env.model.grp[h][g].epoch - epoch) < 3'd4) epoch = env.model.grp[h][g].epoch;
  for (int h = 0; h < hub_count; h++) begin
    bit ok;
    gcfg_t cfg = '0;
    if (!tree_hubs[g][h]) continue;
    cfg.epoch = epoch;
    cfg.sense = 1'b0;
    env.group_command(h, g, CMD_SET_EPOCH, cfg, ok);
    env.check(ok, $sformatf("hub %0d group %0d: SET_EPOCH refused", h, g));
  end
  for (int h = 0; h < hub_count; h++) if (tree_hubs[g][h]) env.group_cmd(h, g, CMD_REARM);
endtask

task automatic tolerate_aborts(int g, bit on);
  for (int h = 0; h < hub_count; h++) env.model.abort_tolerated[h][g] = on;
endtask

