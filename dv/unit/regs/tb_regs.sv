`define EXPECT_ENUM(T)                                     \
  begin                                                    \
    T code;                                                \
    code = code.first();                                   \
    forever begin                                          \
      expect_value({"DDB_", code.name()}, longint'(code)); \
      if (code == code.last()) break;                      \
      code = code.next();                                  \
    end                                                    \
  end

module tb_regs;
  import ddb_pkg::*;

  import "DPI-C" function int ddb_regs_count();
  import "DPI-C" function string ddb_regs_name(input int index);
  import "DPI-C" function longint ddb_regs_value(input int index);

  localparam int unsigned WATCHDOG_CYCLES = 1000;

  logic clk;
  longint header[string];
  bit checked[string];
  int errors;

  function automatic void expect_value(string name, longint value);
    if (!header.exists(name)) begin
      $display("ERROR %s is missing from the header", name);
      errors++;
    end else if (header[name] != value) begin
      $display("ERROR %s is 0x%0h in the header, expected 0x%0h", name, header[name], value);
      errors++;
    end
    checked[name] = 1'b1;
  endfunction

  function automatic void expect_field(string prefix, int shift, int width);
    expect_value({prefix, "_SHIFT"}, longint'(shift));
    expect_value({prefix, "_MASK"}, ((longint'(1) << width) - 1) << shift);
  endfunction

  function automatic void expect_mask(string prefix, longint mask);
    int shift;
    shift = 0;
    while (shift < 63 && !mask[shift]) shift++;
    expect_value({prefix, "_SHIFT"}, longint'(shift));
    expect_value({prefix, "_MASK"}, mask);
  endfunction

  function automatic longint prescale_min(longint num_groups);
    return (num_groups * SCAN_GAP_MAX + 1023) / 1024;
  endfunction

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin : watchdog
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: tb_regs did not finish");
  end

  initial begin : check_header
    member_status_t status;
    axi_user_t user;
    link_timing_t link_timing;
    int unsigned count;

    errors = 0;
    count  = ddb_regs_count();
    for (int index = 0; index < int'(count); index++) begin
      string name;
      name = ddb_regs_name(index);
      if (header.exists(name)) begin
        $display("ERROR %s appears twice in the table", name);
        errors++;
      end
      header[name] = ddb_regs_value(index);
    end

    // register offsets
    expect_value("DDB_REG_ID", longint'(REG_ID));
    expect_value("DDB_REG_BUILD", longint'(REG_BUILD));
    expect_value("DDB_REG_STATUS", longint'(REG_STATUS));
    expect_value("DDB_REG_ROUTE", longint'(REG_ROUTE));
    expect_value("DDB_REG_FAULT", longint'(REG_FAULT));
    expect_value("DDB_REG_IRQ_EN", longint'(REG_IRQ_EN));
    expect_value("DDB_REG_PRESCALE", longint'(REG_PRESCALE));
    expect_value("DDB_REG_TIMEOUT0", longint'(REG_TIMEOUT0));
    expect_value("DDB_REG_TIMEOUT1", longint'(REG_TIMEOUT1));
    expect_value("DDB_REG_TIMEOUT2", longint'(REG_TIMEOUT2));
    expect_value("DDB_REG_REPLAY_TIMER", longint'(REG_REPLAY_TIMER));
    expect_value("DDB_REG_RETRY_LIMIT", longint'(REG_RETRY_LIMIT));
    expect_value("DDB_REG_KEEPALIVE", longint'(REG_KEEPALIVE));
    expect_value("DDB_REG_IDLE_DOWN", longint'(REG_IDLE_DOWN));
    expect_value("DDB_REG_STALE_COUNT", longint'(REG_STALE_COUNT));
    expect_value("DDB_REG_PROTO_COUNT", longint'(REG_PROTO_COUNT));
    expect_value("DDB_REG_TIMEOUT_COUNT", longint'(REG_TIMEOUT_COUNT));
    expect_value("DDB_REG_GCMD", longint'(REG_GCMD));
    expect_value("DDB_REG_GCFG_MASK_LO", longint'(REG_GCFG_MASK_LO));
    expect_value("DDB_REG_GCFG_MASK_HI", longint'(REG_GCFG_MASK_HI));
    expect_value("DDB_REG_GCFG", longint'(REG_GCFG));
    expect_value("DDB_REG_GRD_MASK_LO", longint'(REG_GRD_MASK_LO));
    expect_value("DDB_REG_GRD_MASK_HI", longint'(REG_GRD_MASK_HI));
    expect_value("DDB_REG_GRD_CFG", longint'(REG_GRD_CFG));
    expect_value("DDB_REG_GRD_STATE", longint'(REG_GRD_STATE));
    expect_value("DDB_REG_GRD_ACC_LO", longint'(REG_GRD_ACC_LO));
    expect_value("DDB_REG_GRD_ACC_HI", longint'(REG_GRD_ACC_HI));
    expect_value("DDB_REG_TIMEOUT(1)", longint'(REG_TIMEOUT1));
    expect_value("DDB_REG_TIMEOUT(2)", longint'(REG_TIMEOUT2));

    // link registers
    expect_value("DDB_REG_LINK_BASE", longint'(REG_LINK_BASE));
    expect_value("DDB_REG_LINK_STRIDE", longint'(REG_LINK_STRIDE));
    expect_value("DDB_REG_LINK_CTRL", longint'(REG_LINK_CTRL));
    expect_value("DDB_REG_LINK_STATUS", longint'(REG_LINK_STATUS));
    expect_value("DDB_REG_LINK_CRC_ERR", longint'(REG_LINK_CRC_ERR));
    expect_value("DDB_REG_LINK_REPLAYS", longint'(REG_LINK_REPLAYS));
    expect_value("DDB_REG_LINK(0, DDB_REG_LINK_CTRL)", longint'(REG_LINK_BASE + REG_LINK_CTRL));
    expect_value(
        "DDB_REG_LINK(3, DDB_REG_LINK_STATUS)",
        longint'(REG_LINK_BASE) + 3 * longint'(REG_LINK_STRIDE) + longint'(REG_LINK_STATUS));
    expect_value(
        "DDB_REG_LINK(5, DDB_REG_LINK_REPLAYS)",
        longint'(REG_LINK_BASE) + 5 * longint'(REG_LINK_STRIDE) + longint'(REG_LINK_REPLAYS));

    // ports
    expect_value("DDB_NUM_PORTS", longint'(NUM_PORTS));
    expect_value("DDB_NUM_CHILDREN", longint'(NUM_CHILDREN));
    expect_value("DDB_PORT_PARENT", longint'(PORT_PARENT));
    expect_value("DDB_PORT_BACKUP", longint'(PORT_BACKUP));

    // identification and status
    expect_value("DDB_HUB_ID", longint'(HUB_ID));
    expect_field("DDB_BUILD_NUM_GROUPS", 0, 16);
    expect_field("DDB_BUILD_NUM_MEMBERS", 16, 8);
    expect_field("DDB_BUILD_FP32_EN", 24, 1);
    expect_field("DDB_BUILD_BACKUP_EN", 25, 1);
    expect_field("DDB_STATUS_INIT_DONE", 0, 1);
    expect_field("DDB_STATUS_ROUTE", 1, 1);
    expect_field("DDB_STATUS_SWEEP", 2, 1);
    expect_field("DDB_STATUS_DRAIN", 3, 1);
    expect_field("DDB_ROUTE", 0, 1);
    expect_value("DDB_ROUTE_PRIMARY", 0);
    expect_value("DDB_ROUTE_BACKUP", 1);

    // fault bits
    expect_field("DDB_FAULT_LINK", FAULT_LINK_LSB, NUM_PORTS);
    expect_field("DDB_FAULT_TIMEOUT", FAULT_TIMEOUT, 1);
    expect_field("DDB_FAULT_PROTOCOL", FAULT_PROTOCOL, 1);
    expect_field("DDB_FAULT_FAILOVER", FAULT_FAILOVER, 1);
    expect_field("DDB_FAULT_ROUTE_LOST", FAULT_ROUTE_LOST, 1);
    expect_value("DDB_FAULT_LINK(0)", longint'(1) << FAULT_LINK_LSB);
    expect_value("DDB_FAULT_LINK(5)", longint'(1) << (FAULT_LINK_LSB + 5));

    // tick and timeouts
    expect_field("DDB_PRESCALE", 0, PRESCALE_W);
    expect_value("DDB_PRESCALE_RESET", longint'(PRESCALE_RESET));
    expect_value("DDB_SCAN_FORCE_CYCLES", longint'(SCAN_FORCE_CYCLES));
    expect_value("DDB_SCAN_GAP_MAX", longint'(SCAN_GAP_MAX));
    expect_value("DDB_PRESCALE_MIN(4)", prescale_min(4));
    expect_value("DDB_PRESCALE_MIN(64)", prescale_min(64));
    expect_value("DDB_PRESCALE_MIN(256)", prescale_min(256));
    if (prescale_min(longint'(NUM_GROUPS)) != longint'(PRESCALE_MIN)) begin
      $display("ERROR PRESCALE_MIN does not follow the header formula");
      errors++;
    end
    expect_field("DDB_TIMEOUT", 0, TICK_W);
    expect_value("DDB_TIMEOUT_RESET", longint'(TIMEOUT_RESET));
    expect_value("DDB_TIMEOUT_MIN", longint'(TIMEOUT_MIN));
    expect_value("DDB_TIMEOUT_MAX", longint'(TIMEOUT_MAX));

    // link timers and counters
    link_timing = '0;
    expect_field("DDB_REPLAY_TIMER", 0, $bits(link_timing.replay_timer));
    expect_value("DDB_REPLAY_TIMER_RESET", longint'(REPLAY_TIMER_RESET));
    expect_field("DDB_RETRY_LIMIT", 0, $bits(link_timing.retry_limit));
    expect_value("DDB_RETRY_LIMIT_RESET", longint'(RETRY_LIMIT_RESET));
    expect_field("DDB_KEEPALIVE", 0, $bits(link_timing.keepalive));
    expect_value("DDB_KEEPALIVE_RESET", longint'(KEEPALIVE_RESET));
    expect_field("DDB_IDLE_DOWN", 0, $bits(link_timing.idle_down));
    expect_value("DDB_IDLE_DOWN_RESET", longint'(IDLE_DOWN_RESET));
    expect_field("DDB_COUNT", 0, 16);
    expect_field("DDB_LINK_CTRL_ENABLE", 0, 1);
    expect_field("DDB_LINK_CTRL_RETRAIN", 1, 1);
    expect_field("DDB_LINK_STATUS_STATE", 0, $bits(link_state_e));
    expect_field("DDB_LINK_STATUS_ALIGNED", 2, 1);
    expect_field("DDB_LINK_STATUS_LINK_UP", 3, 1);
    expect_field("DDB_LINK_STATUS_HELD", 4, 1);
    expect_field("DDB_LINK_COUNT", 0, LINK_COUNT_W);
    `EXPECT_ENUM(link_state_e)

    // group commands
    expect_field("DDB_GCMD_GROUP", 0, FLIT_GROUP_W);
    expect_field("DDB_GCMD_CMD", 8, $bits(cmd_e));
    expect_value("DDB_GCMD(3, DDB_CMD_READ)", 3 | (longint'(CMD_READ) << 8));
    expect_value("DDB_GCMD(255, DDB_CMD_SET_EPOCH)", 255 | (longint'(CMD_SET_EPOCH) << 8));
    `EXPECT_ENUM(cmd_e)

    expect_field("DDB_GCFG_CHILD_MASK", 0, NUM_CHILDREN);
    expect_field("DDB_GCFG_ROOT", 4, 1);
    expect_field("DDB_GCFG_OP", 8, OP_W);
    expect_field("DDB_GCFG_TENANT", 12, TENANT_W);
    expect_field("DDB_GCFG_TIMEOUT_SEL", 16, TIMEOUT_SEL_W);
    expect_field("DDB_GCFG_EPOCH", 20, EPOCH_W);
    expect_field("DDB_GCFG_SENSE", 23, 1);
    `EXPECT_ENUM(op_e)

    // the counter field is sized for the full build
    if (COUNT_W > 7) begin
      $display("ERROR COUNT_W %0d does not fit the GRD_STATE counter field", COUNT_W);
      errors++;
    end
    expect_field("DDB_GRD_STATE_STATE", 0, $bits(gstate_e));
    expect_field("DDB_GRD_STATE_CAUSE", 4, $bits(cause_e));
    expect_field("DDB_GRD_STATE_COUNTER", 6, 7);
    expect_field("DDB_GRD_STATE_CHILD_ARRIVED", 13, NUM_CHILDREN);
    expect_field("DDB_GRD_STATE_ARMED", 17, 1);
    expect_field("DDB_GRD_STATE_DEADLINE", 18, TICK_W);
    `EXPECT_ENUM(gstate_e)
    `EXPECT_ENUM(cause_e)

    // arrival slave
    expect_value("DDB_ADDR_ARRIVE", longint'(ADDR_ARRIVE));
    expect_value("DDB_ADDR_WAIT", longint'(ADDR_WAIT));
    expect_value("DDB_ADDR_RESULT", longint'(ADDR_RESULT));
    expect_value("DDB_ADDR_STATUS", longint'(ADDR_STATUS));
    expect_value("DDB_ADDR_GROUP_STRIDE", longint'(AXI_DATA_W / 8));
    expect_value("DDB_ADDR_ARRIVE_GROUP(5)", longint'(ADDR_ARRIVE) + 5 * (AXI_DATA_W / 8));
    expect_value("DDB_ADDR_WAIT_GROUP(255)", longint'(ADDR_WAIT) + 255 * (AXI_DATA_W / 8));

    user = '0;
    user.member = '1;
    expect_mask("DDB_AXI_USER_MEMBER", longint'(user));
    user = '0;
    user.tenant = '1;
    expect_mask("DDB_AXI_USER_TENANT", longint'(user));
    user = '{tenant: 3, member: 17};
    expect_value("DDB_AXI_USER(3, 17)", longint'(user));
    user = '{tenant: 15, member: 63};
    expect_value("DDB_AXI_USER(15, 63)", longint'(user));

    // member status word
    status = '0;
    status.group = '1;
    expect_mask("DDB_MSTATUS_GROUP", longint'(status));
    status = '0;
    status.epoch = '1;
    expect_mask("DDB_MSTATUS_EPOCH", longint'(status));
    status = '0;
    status.sense = 1'b1;
    expect_mask("DDB_MSTATUS_SENSE", longint'(status));
    status = '0;
    status.outcome = outcome_e'('1);
    expect_mask("DDB_MSTATUS_OUTCOME", longint'(status));
    status = '0;
    status.pending = 1'b1;
    expect_mask("DDB_MSTATUS_PENDING", longint'(status));
    status = '0;
    status.counted = 1'b1;
    expect_mask("DDB_MSTATUS_COUNTED", longint'(status));
    status = '0;
    status.waiting = 1'b1;
    expect_mask("DDB_MSTATUS_WAITING", longint'(status));
    status = '0;
    status.wake = 1'b1;
    expect_mask("DDB_MSTATUS_WAKE", longint'(status));
    status = '0;
    status.tenant = '1;
    expect_mask("DDB_MSTATUS_TENANT", longint'(status));
    `EXPECT_ENUM(outcome_e)

    // nothing in the header goes unchecked
    foreach (header[name]) begin
      if (!checked.exists(name)) begin
        $display("ERROR %s is in the header but not checked", name);
        errors++;
      end
    end

    if (errors != 0) $fatal(1, "tb_regs: %0d mismatches", errors);
    $display("checked %0d header values", checked.num());
    $display("PASS tb_regs");
    $finish;
  end

endmodule
