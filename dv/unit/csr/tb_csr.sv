module tb_csr;
  import ddb_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 1_000_000;
  localparam int unsigned RANDOM_OPS = 400;
  localparam int unsigned FAULT_CLEAR_EDGES = 5;
  localparam logic [LITE_DATA_W-1:0] FAULT_DEFINED = 32'h0000_0F3F;
  localparam logic [LITE_DATA_W-1:0] GCFG_DEFINED = 32'h00F3_FF1F;
  localparam logic [2*LITE_DATA_W-1:0] MEMBERS_ALL = (NUM_MEMBERS == 64) ? '1 :
      ((64'd1 << NUM_MEMBERS) - 1);

  logic clk;
  logic rst_n;
  longint unsigned edge_count;

  // configuration slave
  logic cfg_awvalid;
  logic cfg_awready;
  logic [LITE_ADDR_W-1:0] cfg_awaddr;
  logic cfg_wvalid;
  logic cfg_wready;
  logic [LITE_DATA_W-1:0] cfg_wdata;
  logic [LITE_DATA_W/8-1:0] cfg_wstrb;
  logic cfg_bvalid;
  logic cfg_bready;
  axi_resp_e cfg_bresp;
  logic cfg_arvalid;
  logic cfg_arready;
  logic [LITE_ADDR_W-1:0] cfg_araddr;
  logic cfg_rvalid;
  logic cfg_rready;
  logic [LITE_DATA_W-1:0] cfg_rdata;
  axi_resp_e cfg_rresp;
  logic irq;

  // engine side
  logic cmd_valid;
  event_t cmd_event;
  logic cmd_pop;
  logic cmd_resp_valid;
  cmd_resp_t cmd_resp;
  logic stale;
  logic proto_err;
  logic timeout_abort;
  logic init_done;

  // links
  link_cfg_t [NUM_PORTS-1:0] link_cfg;
  link_timing_t link_timing;
  logic [NUM_PORTS-1:0] link_retrain;
  link_status_t [NUM_PORTS-1:0] link_status;
  logic [NUM_PORTS-1:0] link_down;
  logic route;
  logic route_write;
  logic route_value;
  logic failover;
  logic route_lost;
  logic route_hold;
  int unsigned route_writes;
  logic [PRESCALE_W-1:0] prescale;
  logic [NUM_TIMEOUTS-1:0][TICK_W-1:0] timeout;

  // timeout unit
  logic [TICK_W-1:0] tick;
  logic check_valid;
  logic [GROUP_W-1:0] check_group;
  logic check_pop;
  logic check_pop_enable;
  logic sweep_valid;
  logic [GROUP_W-1:0] sweep_group;
  logic sweep_pop;
  logic sweep_pop_enable;
  logic [NUM_PORTS-1:0] port_fault;
  logic sweep_busy;
  logic drain_busy;
  logic quiesce_full;

  assign check_pop = check_valid && check_pop_enable;
  assign sweep_pop = sweep_valid && sweep_pop_enable;

  ddb_csr u_csr (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .cfg_awvalid_i   (cfg_awvalid),
      .cfg_awready_o   (cfg_awready),
      .cfg_awaddr_i    (cfg_awaddr),
      .cfg_wvalid_i    (cfg_wvalid),
      .cfg_wready_o    (cfg_wready),
      .cfg_wdata_i     (cfg_wdata),
      .cfg_wstrb_i     (cfg_wstrb),
      .cfg_bvalid_o    (cfg_bvalid),
      .cfg_bready_i    (cfg_bready),
      .cfg_bresp_o     (cfg_bresp),
      .cfg_arvalid_i   (cfg_arvalid),
      .cfg_arready_o   (cfg_arready),
      .cfg_araddr_i    (cfg_araddr),
      .cfg_rvalid_o    (cfg_rvalid),
      .cfg_rready_i    (cfg_rready),
      .cfg_rdata_o     (cfg_rdata),
      .cfg_rresp_o     (cfg_rresp),
      .irq_o           (irq),
      .cmd_valid_o     (cmd_valid),
      .cmd_event_o     (cmd_event),
      .cmd_pop_i       (cmd_pop),
      .cmd_resp_valid_i(cmd_resp_valid),
      .cmd_resp_i      (cmd_resp),
      .link_cfg_o      (link_cfg),
      .link_timing_o   (link_timing),
      .link_retrain_o  (link_retrain),
      .link_status_i   (link_status),
      .link_down_i     (link_down),
      .route_write_o   (route_write),
      .route_value_o   (route_value),
      .route_i         (route),
      .failover_i      (failover),
      .route_lost_i    (route_lost),
      .prescale_o      (prescale),
      .timeout_o       (timeout),
      .stale_i         (stale),
      .proto_err_i     (proto_err),
      .timeout_abort_i (timeout_abort),
      .init_done_i     (init_done),
      .sweep_busy_i    (sweep_busy),
      .drain_busy_i    (drain_busy),
      .quiesce_full_i  (quiesce_full)
  );

  ddb_timeout u_timeout (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .init_done_i  (init_done),
      .prescale_i   (prescale),
      .tick_o       (tick),
      .check_valid_o(check_valid),
      .check_group_o(check_group),
      .check_pop_i  (check_pop),
      .link_down_i  (link_down),
      .sweep_valid_o(sweep_valid),
      .sweep_group_o(sweep_group),
      .sweep_pop_i  (sweep_pop),
      .port_fault_o (port_fault),
      .sweep_busy_o (sweep_busy)
  );

  // stand-in for the failover unit, which keeps the route the CSR forwards
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      route <= 1'b0;
    end else if (route_write && !route_hold) begin
      route <= route_value;
    end
  end

  initial route_writes = 0;
  always @(posedge clk) begin
    if (rst_n && route_write) begin
      route_writes++;
      if (!BACKUP_EN) fail("route write forwarded in a build without the backup port");
    end
  end

  // clock and watchdog
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial edge_count = 0;
  always @(posedge clk) begin
    edge_count <= edge_count + 1;
    if (edge_count > WATCHDOG_CYCLES) $fatal(1, "watchdog: tb_csr hung at cycle %0d", edge_count);
  end

  function automatic void fail(string message);
    $fatal(1, "cycle %0d: %s", edge_count, message);
  endfunction

  // register model
  logic m_route;
  logic [FAULT_W-1:0] m_fault;
  logic [FAULT_W-1:0] m_irq_en;
  logic [PRESCALE_W-1:0] m_prescale;
  logic [TICK_W-1:0] m_timeout[NUM_TIMEOUTS];
  logic [15:0] m_replay_timer;
  logic [7:0] m_retry_limit;
  logic [15:0] m_keepalive;
  logic [15:0] m_idle_down;
  int unsigned m_stale;
  int unsigned m_proto;
  int unsigned m_timeouts;
  logic [NUM_PORTS-1:0] m_link_enable;
  int unsigned m_retrains[NUM_PORTS];
  logic [LITE_DATA_W-1:0] m_gcmd;
  logic [2*LITE_DATA_W-1:0] m_gmask;
  logic [LITE_DATA_W-1:0] m_gcfg;
  logic [2*LITE_DATA_W-1:0] m_grd_mask;
  logic [LITE_DATA_W-1:0] m_grd_cfg;
  logic [LITE_DATA_W-1:0] m_grd_state;
  logic [DATA_W-1:0] m_grd_acc;
  int unsigned retrains_seen[NUM_PORTS];

  function automatic void model_reset();
    m_route = 1'b0;
    m_fault = '0;
    m_irq_en = '0;
    m_prescale = PRESCALE_RESET;
    foreach (m_timeout[i]) m_timeout[i] = TIMEOUT_RESET;
    m_replay_timer = REPLAY_TIMER_RESET;
    m_retry_limit = RETRY_LIMIT_RESET;
    m_keepalive = KEEPALIVE_RESET;
    m_idle_down = IDLE_DOWN_RESET;
    m_stale = 0;
    m_proto = 0;
    m_timeouts = 0;
    m_link_enable = '0;
    m_gcmd = '0;
    m_gmask = '0;
    m_gcfg = '0;
    m_grd_mask = '0;
    m_grd_cfg = '0;
    m_grd_state = '0;
    m_grd_acc = '0;
  endfunction

  function automatic int link_port(logic [LITE_ADDR_W-1:0] addr);
    if (addr < 12'h080 || addr >= 12'h080 + 12'h010 * NUM_PORTS) return -1;
    return int'((addr - 12'h080) >> 4);
  endfunction

  function automatic logic [LITE_DATA_W-1:0] saturate16(int unsigned count);
    return (count > 16'hFFFF) ? 32'h0000_FFFF : count;
  endfunction

  // expected read data; returns 0 for an address that must be refused
  function automatic bit model_read(logic [LITE_ADDR_W-1:0] addr,
                                    output logic [LITE_DATA_W-1:0] data);
    int port;
    data = '0;
    port = link_port(addr);
    if (port >= 0) begin
      unique case (addr & 12'h00F)
        12'h000: data = 32'(m_link_enable[port]);
        12'h004:
        data = 32'(link_status[port].state) | 32'(link_status[port].aligned) << 2
            | 32'(link_status[port].link_up) << 3 | 32'(link_status[port].held) << 4;
        12'h008: data = 32'(link_status[port].crc_errors);
        12'h00C: data = 32'(link_status[port].replays);
        default: return 1'b0;
      endcase
      return 1'b1;
    end
    case (addr)
      12'h000: data = 32'hDDB0_0001;
      12'h004:
      data = 32'(NUM_GROUPS) | 32'(NUM_MEMBERS) << 16 | 32'(FP32_EN) << 24 | 32'(BACKUP_EN) << 25;
      12'h008:
      data = 32'(init_done) | 32'(m_route) << 1 | 32'(sweep_busy) << 2 | 32'(drain_busy) << 3
          | 32'(quiesce_full) << 4;
      12'h00C: data = 32'(m_route);
      12'h010: data = 32'(m_fault);
      12'h014: data = 32'(m_irq_en);
      12'h020: data = 32'(m_prescale);
      12'h024: data = 32'(m_timeout[0]);
      12'h028: data = 32'(m_timeout[1]);
      12'h02C: data = 32'(m_timeout[2]);
      12'h030: data = 32'(m_replay_timer);
      12'h034: data = 32'(m_retry_limit);
      12'h038: data = 32'(m_keepalive);
      12'h03C: data = 32'(m_idle_down);
      12'h040: data = saturate16(m_stale);
      12'h044: data = saturate16(m_proto);
      12'h048: data = saturate16(m_timeouts);
      12'h100: data = m_gcmd;
      12'h104: data = m_gmask[31:0];
      12'h108: data = m_gmask[63:32];
      12'h10C: data = m_gcfg;
      12'h110: data = m_grd_mask[31:0];
      12'h114: data = m_grd_mask[63:32];
      12'h118: data = m_grd_cfg;
      12'h11C: data = m_grd_state;
      12'h120: data = m_grd_acc[31:0];
      12'h124: data = m_grd_acc[63:32];
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

  // expected response of a register write, and its effect; group commands are not modelled here
  function automatic axi_resp_e model_write(logic [LITE_ADDR_W-1:0] addr,
                                            logic [LITE_DATA_W-1:0] data, logic [3:0] strb);
    int port;
    logic [PRESCALE_W-1:0] prescale_value;
    logic [TICK_W-1:0] timeout_value;
    if (strb != 4'hF) return AXI_SLVERR;
    port = link_port(addr);
    if (port >= 0) begin
      if ((addr & 12'h00F) != 12'h000) return AXI_SLVERR;
      m_link_enable[port] = data[0];
      if (data[1]) m_retrains[port]++;
      return AXI_OKAY;
    end
    prescale_value = data[23:0];
    timeout_value  = data[11:0];
    case (addr)
      12'h00C: m_route = BACKUP_EN ? data[0] : 1'b0;
      12'h010: m_fault = m_fault & ~data[FAULT_W-1:0];
      12'h014: m_irq_en = data[FAULT_W-1:0] & FAULT_DEFINED[FAULT_W-1:0];
      12'h020: begin
        if (prescale_value != 0 && prescale_value < PRESCALE_MIN) return AXI_SLVERR;
        m_prescale = prescale_value;
      end
      12'h024, 12'h028, 12'h02C: begin
        if (timeout_value < 1 || timeout_value > 2047) return AXI_SLVERR;
        m_timeout[(addr-12'h024)>>2] = timeout_value;
      end
      12'h030: m_replay_timer = data[15:0];
      12'h034: m_retry_limit = data[7:0];
      12'h038: m_keepalive = data[15:0];
      12'h03C: m_idle_down = data[15:0];
      12'h040: m_stale = 0;
      12'h044: m_proto = 0;
      12'h048: m_timeouts = 0;
      12'h104: m_gmask = {m_gmask[63:32], data} & MEMBERS_ALL;
      12'h108: m_gmask = {data, m_gmask[31:0]} & MEMBERS_ALL;
      12'h10C: m_gcfg = data & GCFG_DEFINED;
      default: return AXI_SLVERR;
    endcase
    return AXI_OKAY;
  endfunction

  // AXI4-Lite master with random valid and ready timing
  task automatic axi_write(input logic [LITE_ADDR_W-1:0] addr, input logic [LITE_DATA_W-1:0] data,
                           input logic [3:0] strb, output axi_resp_e resp);
    fork
      begin
        repeat ($urandom_range(0, 3)) @(posedge clk);
        cfg_awvalid <= 1'b1;
        cfg_awaddr  <= addr;
        do @(posedge clk); while (!cfg_awready);
        cfg_awvalid <= 1'b0;
        cfg_awaddr  <= LITE_ADDR_W'($urandom);
      end
      begin
        repeat ($urandom_range(0, 3)) @(posedge clk);
        cfg_wvalid <= 1'b1;
        cfg_wdata  <= data;
        cfg_wstrb  <= strb;
        do @(posedge clk); while (!cfg_wready);
        cfg_wvalid <= 1'b0;
        cfg_wdata  <= $urandom;
      end
    join
    forever begin
      cfg_bready <= ($urandom_range(0, 2) != 0);
      @(posedge clk);
      if (cfg_bvalid && cfg_bready) break;
    end
    resp = cfg_bresp;
    cfg_bready <= 1'b0;
  endtask

  task automatic axi_read(input logic [LITE_ADDR_W-1:0] addr, output logic [LITE_DATA_W-1:0] data,
                          output axi_resp_e resp);
    repeat ($urandom_range(0, 3)) @(posedge clk);
    cfg_arvalid <= 1'b1;
    cfg_araddr  <= addr;
    do @(posedge clk); while (!cfg_arready);
    cfg_arvalid <= 1'b0;
    cfg_araddr  <= LITE_ADDR_W'($urandom);
    forever begin
      cfg_rready <= ($urandom_range(0, 2) != 0);
      @(posedge clk);
      if (cfg_rvalid && cfg_rready) break;
    end
    data = cfg_rdata;
    resp = cfg_rresp;
    cfg_rready <= 1'b0;
  endtask

  task automatic write_expect(input logic [LITE_ADDR_W-1:0] addr,
                              input logic [LITE_DATA_W-1:0] data, input logic [3:0] strb = 4'hF);
    axi_resp_e resp;
    axi_resp_e expected;
    axi_write(addr, data, strb, resp);
    expected = model_write(addr, data, strb);
    if (resp !== expected) begin
      fail($sformatf(
           "write 0x%03h = 0x%08h strb %b: resp %s, expected %s",
           addr,
           data,
           strb,
           resp.name(),
           expected.name()
           ));
    end
  endtask

  task automatic read_expect(input logic [LITE_ADDR_W-1:0] addr);
    logic [LITE_DATA_W-1:0] data;
    logic [LITE_DATA_W-1:0] expected;
    axi_resp_e resp;
    bit known;
    axi_read(addr, data, resp);
    known = model_read(addr, expected);
    if (resp !== (known ? AXI_OKAY : AXI_SLVERR) || data !== expected) begin
      fail($sformatf(
           "read 0x%03h: 0x%08h %s, expected 0x%08h %s",
           addr,
           data,
           resp.name(),
           expected,
           known ? "OKAY" : "SLVERR"
           ));
    end
  endtask

  // outputs that follow the registers
  task automatic check_outputs();
    repeat (2) @(posedge clk);
    if (irq !== |(m_fault & m_irq_en)) fail("irq_o does not match FAULT & IRQ_EN");
    if (route !== m_route) fail("route_o does not match ROUTE");
    if (prescale !== m_prescale) fail("prescale_o does not match PRESCALE");
    for (int i = 0; i < NUM_TIMEOUTS; i++) begin
      if (timeout[i] !== m_timeout[i]) fail($sformatf("timeout_o[%0d] mismatch", i));
    end
    if (link_timing.replay_timer !== m_replay_timer) fail("replay_timer mismatch");
    if (link_timing.retry_limit !== m_retry_limit) fail("retry_limit mismatch");
    if (link_timing.keepalive !== m_keepalive) fail("keepalive mismatch");
    if (link_timing.idle_down !== m_idle_down) fail("idle_down mismatch");
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (link_cfg[port].enable !== m_link_enable[port]) fail($sformatf("port %0d enable", port));
      if (link_cfg[port].hold_down !== 1'b0) fail($sformatf("port %0d hold_down", port));
      if (retrains_seen[port] != m_retrains[port]) begin
        fail($sformatf(
             "port %0d: %0d retrain pulses, expected %0d",
             port,
             retrains_seen[port],
             m_retrains[port]
             ));
      end
    end
  endtask

  // engine events
  // Every pulse starts on a fresh edge. Verilator loses the second of two nonblocking writes to
  // one variable in a time step, so a clear and the next set must not meet.
  task automatic pulse_events(input logic [NUM_PORTS-1:0] down, input logic stale_pulse,
                              input logic proto_pulse, input logic timeout_pulse,
                              input logic failover_pulse = 1'b0, input logic lost_pulse = 1'b0);
    @(posedge clk);
    link_down <= down;
    stale <= stale_pulse;
    proto_err <= proto_pulse;
    timeout_abort <= timeout_pulse;
    failover <= failover_pulse;
    route_lost <= lost_pulse;
    @(posedge clk);
    link_down <= '0;
    stale <= 1'b0;
    proto_err <= 1'b0;
    timeout_abort <= 1'b0;
    failover <= 1'b0;
    route_lost <= 1'b0;
    m_fault = m_fault | FAULT_W'(down) | FAULT_W'(timeout_pulse) << 8 | FAULT_W'(proto_pulse) << 9;
    if (BACKUP_EN) m_fault = m_fault | FAULT_W'(failover_pulse) << 10 | FAULT_W'(lost_pulse) << 11;
    m_stale += 32'(stale_pulse);
    m_proto += 32'(proto_pulse);
    m_timeouts += 32'(timeout_pulse);
  endtask

  function automatic link_status_t random_link_status();
    link_status_t status;
    status.state = link_state_e'($urandom_range(0, 2));
    status.aligned = 1'($urandom);
    status.link_up = 1'($urandom);
    status.held = 1'($urandom);
    status.crc_errors = 16'($urandom);
    status.replays = 16'($urandom);
    return status;
  endfunction

  // group command stand-in for the scheduler and engine
  task automatic engine_serve(input bit ok, input entry_t entry, input int pop_delay,
                              input int resp_delay, output event_t event_seen,
                              output longint unsigned resp_edge);
    do @(posedge clk); while (!cmd_valid);
    repeat (pop_delay) begin
      @(posedge clk);
      if (!cmd_valid) fail("cmd_valid_o dropped before the pop");
    end
    cmd_pop <= 1'b1;
    @(posedge clk);
    event_seen = cmd_event;
    cmd_pop <= 1'b0;
    repeat (resp_delay) @(posedge clk);
    cmd_resp_valid <= 1'b1;
    cmd_resp <= '{ok: ok, entry: entry};
    @(posedge clk);
    resp_edge = edge_count;
    cmd_resp_valid <= 1'b0;
    cmd_resp <= '0;
  endtask

  function automatic event_t expected_event(logic [FLIT_GROUP_W-1:0] group, cmd_e cmd);
    event_t expected;
    ev_cmd_t fields;
    fields = '0;
    fields.cmd = cmd;
    fields.child_mask = m_gcfg[3:0];
    fields.root = m_gcfg[4];
    fields.op = op_e'(m_gcfg[11:8]);
    fields.tenant = m_gcfg[15:12];
    fields.timeout_sel = m_gcfg[17:16];
    fields.epoch = m_gcfg[22:20];
    fields.sense = m_gcfg[23];
    expected = '0;
    expected.kind = EV_CMD;
    expected.group = GROUP_W'(group);
    expected.ctrl = EV_CTRL_W'(fields);
    expected.payload = DATA_W'(m_gmask[NUM_MEMBERS-1:0]);
    return expected;
  endfunction

  function automatic entry_t random_entry();
    logic [SRAM_W-1:0] bits;
    for (int i = 0; i < SRAM_W; i += 32) bits[i+:32] = $urandom;
    return entry_t'(bits[$bits(entry_t)-1:0]);
  endfunction

  // one group command that reaches the engine, with a register read completing meanwhile
  task automatic group_command(input logic [FLIT_GROUP_W-1:0] group, input cmd_e cmd, input bit ok,
                               input entry_t entry);
    axi_resp_e resp;
    event_t event_seen;
    event_t expected;
    longint unsigned b_edge;
    longint unsigned r_edge;
    longint unsigned resp_edge;
    logic [LITE_DATA_W-1:0] data;
    axi_resp_e read_resp;
    logic [LITE_DATA_W-1:0] read_expected;

    expected = expected_event(group, cmd);
    fork
      begin
        axi_write(REG_GCMD, 32'(group) | 32'(cmd) << 8, 4'hF, resp);
        b_edge = edge_count;
      end
      engine_serve(ok, entry, $urandom_range(0, 6), 30 + $urandom_range(0, 10), event_seen,
                   resp_edge);
      begin
        do @(posedge clk); while (!cmd_valid);
        axi_read(REG_PRESCALE, data, read_resp);
        r_edge = edge_count;
        void'(model_read(REG_PRESCALE, read_expected));
        if (read_resp !== AXI_OKAY || data !== read_expected) fail("read during a group command");
      end
    join
    if (event_seen !== expected) begin
      fail($sformatf("command event 0x%0h, expected 0x%0h", event_seen, expected));
    end
    if (resp !== (ok ? AXI_OKAY : AXI_SLVERR)) fail($sformatf("GCMD response %s", resp.name()));
    if (!(r_edge < resp_edge && resp_edge < b_edge)) begin
      fail($sformatf("read at %0d, engine response at %0d, B at %0d", r_edge, resp_edge, b_edge));
    end
    m_gcmd = 32'(group) | 32'(cmd) << 8;
    if (cmd == CMD_READ) begin
      m_grd_mask = 64'(entry.member_mask);
      m_grd_cfg = 32'(entry.child_mask) | 32'(entry.root) << 4 | 32'(entry.op) << 8
          | 32'(entry.tenant) << 12 | 32'(entry.timeout_sel) << 16 | 32'(entry.epoch) << 20
          | 32'(entry.sense) << 23;
      m_grd_state = 32'(entry.state) | 32'(entry.cause) << 4 | 32'(entry.counter) << 6
          | 32'(entry.child_arrived) << 13 | 32'(entry.armed) << 17 | 32'(entry.deadline) << 18;
      m_grd_acc = entry.acc;
    end
  endtask

  // a group command answered without the engine
  task automatic local_command(input logic [FLIT_GROUP_W-1:0] group, input logic [3:0] cmd,
                               input logic [3:0] strb, input axi_resp_e expected);
    axi_resp_e resp;
    longint unsigned issued;
    issued = cmd_valid_edges;
    axi_write(REG_GCMD, 32'(group) | 32'(cmd) << 8, strb, resp);
    repeat (4) @(posedge clk);
    if (resp !== expected) fail($sformatf("GCMD 0x%0h/%0d: %s", group, cmd, resp.name()));
    if (issued != cmd_valid_edges) fail("a command answered locally reached the engine");
    if (expected == AXI_OKAY) m_gcmd = 32'(group) | 32'(cmd) << 8;
  endtask

  // monitors
  longint unsigned cmd_valid_edges;
  initial cmd_valid_edges = 0;
  always @(posedge clk) begin
    if (rst_n && cmd_valid) cmd_valid_edges <= cmd_valid_edges + 1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (retrains_seen[port]) retrains_seen[port] <= 0;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (link_retrain[port]) retrains_seen[port] <= retrains_seen[port] + 1;
      end
    end
  end

  logic [TICK_W-1:0] tick_last;
  always @(posedge clk) begin
    if (rst_n && tick !== tick_last && tick !== tick_last + 1'b1) fail("tick_o skipped a value");
    tick_last <= tick;
  end

  // reference for the scan walk, the sweep walk and port_fault_o
  int unsigned check_next;
  int unsigned sweep_next;
  bit sweep_active;
  bit [NUM_GROUPS-1:0] covered;
  bit [NUM_PORTS-1:0] faulted;
  longint unsigned clear_edge[NUM_PORTS];
  int unsigned sweeps_done;
  int unsigned checks_popped;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_next = 0;
      sweep_next = 0;
      sweep_active = 1'b0;
      covered = '0;
      faulted = '0;
      foreach (clear_edge[port]) clear_edge[port] = 0;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (faulted[port] && clear_edge[port] == edge_count) faulted[port] = 1'b0;
      end
      if (port_fault !== faulted) begin
        fail($sformatf("port_fault_o %b, expected %b", port_fault, faulted));
      end
      if (check_valid !== init_done) fail("check_valid_o does not follow init_done");
      if (sweep_valid !== (init_done && sweep_active)) begin
        fail($sformatf("sweep_valid_o %b, expected %b", sweep_valid, init_done && sweep_active));
      end

      if (check_pop) begin
        if (check_group != GROUP_W'(check_next)) begin
          fail($sformatf("scan issued group %0d, expected %0d", check_group, check_next));
        end
        check_next = (check_next + 1) % NUM_GROUPS;
        checks_popped++;
      end

      if (link_down != '0) begin
        if (!sweep_active) sweep_next = 0;
        sweep_active = 1'b1;
        covered = '0;
        for (int port = 0; port < NUM_PORTS; port++) begin
          if (link_down[port]) begin
            faulted[port] = 1'b1;
            clear_edge[port] = 0;
          end
        end
      end
      if (sweep_pop) begin
        if (sweep_group != GROUP_W'(sweep_next)) begin
          fail($sformatf("sweep issued group %0d, expected %0d", sweep_group, sweep_next));
        end
        sweep_next = (sweep_next + 1) % NUM_GROUPS;
        if (link_down == '0) begin
          covered[sweep_group] = 1'b1;
          if (&covered) begin
            sweep_active = 1'b0;
            covered = '0;
            sweeps_done++;
            for (int port = 0; port < NUM_PORTS; port++) begin
              if (faulted[port]) clear_edge[port] = edge_count + FAULT_CLEAR_EDGES;
            end
          end
        end
      end
    end
  end

  // tests
  task automatic test_reset_values();
    for (int addr = 0; addr < 12'h140; addr += 4) read_expect(LITE_ADDR_W'(addr));
    read_expect(12'h001);
    read_expect(12'h0E0);
    read_expect(12'h200);
    read_expect(12'hFFC);
    $display("reset_values done");
  endtask

  task automatic test_random_registers();
    logic [LITE_ADDR_W-1:0] writable[$];
    logic [LITE_ADDR_W-1:0] addr;
    logic [LITE_DATA_W-1:0] data;
    writable = '{
        12'h00C,
        12'h010,
        12'h014,
        12'h020,
        12'h024,
        12'h028,
        12'h02C,
        12'h030,
        12'h034,
        12'h038,
        12'h03C,
        12'h040,
        12'h044,
        12'h048,
        12'h104,
        12'h108,
        12'h10C,
        12'h000,
        12'h004,
        12'h008,
        12'h118,
        12'h050,
        12'h0FC
    };
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int reg_offset = 0; reg_offset < 16; reg_offset += 4) begin
        writable.push_back(LITE_ADDR_W'(12'h080 + 16 * port + reg_offset));
      end
    end
    for (int op = 0; op < RANDOM_OPS; op++) begin
      unique case ($urandom_range(
          0, 9
      ))
        0, 1, 2, 3: begin
          addr = writable[$urandom_range(0, writable.size()-1)];
          data = $urandom;
          if ($urandom_range(0, 3) == 0) data = data & 32'h0000_0FFF;
          write_expect(addr, data, ($urandom_range(0, 9) == 0) ? 4'($urandom) : 4'hF);
        end
        4, 5, 6: read_expect(writable[$urandom_range(0, writable.size()-1)]);
        7: begin
          pulse_events(NUM_PORTS'($urandom_range(0, 3) == 0 ? $urandom : 0), 1'($urandom),
                       1'($urandom), 1'($urandom), 1'($urandom % 4 == 0), 1'($urandom % 4 == 0));
        end
        8: begin
          link_status[$urandom_range(0, NUM_PORTS-1)] = random_link_status();
          @(posedge clk);
        end
        default: read_expect(LITE_ADDR_W'($urandom) & 12'hFFC);
      endcase
      if (op % 16 == 0) check_outputs();
    end
    check_outputs();
    $display("random_registers done");
  endtask

  task automatic test_fault_irq();
    write_expect(REG_IRQ_EN, 32'hFFFF_FFFF);
    write_expect(REG_FAULT, 32'hFFFF_FFFF);
    check_outputs();
    if (irq !== 1'b0) fail("irq_o set with no fault");
    for (int port = 0; port < NUM_PORTS; port++) begin
      pulse_events(NUM_PORTS'(1) << port, 1'b0, 1'b0, 1'b0);
      check_outputs();
      read_expect(REG_FAULT);
    end
    pulse_events('0, 1'b0, 1'b1, 1'b1);
    read_expect(REG_FAULT);

    // clear one bit at a time; irq stays up while any enabled bit remains
    write_expect(REG_IRQ_EN, 32'h0000_0100);
    check_outputs();
    write_expect(REG_FAULT, 32'h0000_0100);
    check_outputs();
    if (irq !== 1'b0) fail("irq_o set after its only enabled bit was cleared");
    read_expect(REG_FAULT);
    write_expect(REG_FAULT, 32'h0000_0005);
    read_expect(REG_FAULT);
    write_expect(REG_IRQ_EN, 32'h0000_0002);
    check_outputs();
    if (irq !== 1'b1) fail("irq_o clear with an enabled fault");
    write_expect(REG_FAULT, 32'hFFFF_FFFF);
    check_outputs();
    read_expect(REG_FAULT);

    // counters saturate and any write clears them
    for (int i = 0; i < 65540; i++) begin
      stale <= 1'b1;
      @(posedge clk);
    end
    stale <= 1'b0;
    m_stale += 65540;
    read_expect(REG_STALE_COUNT);
    write_expect(REG_STALE_COUNT, 32'h0);
    read_expect(REG_STALE_COUNT);
    pulse_events('0, 1'b1, 1'b1, 1'b1);
    read_expect(REG_STALE_COUNT);
    read_expect(REG_PROTO_COUNT);
    read_expect(REG_TIMEOUT_COUNT);
    write_expect(REG_PROTO_COUNT, 32'h1234_5678);
    write_expect(REG_TIMEOUT_COUNT, 32'h0);
    read_expect(REG_PROTO_COUNT);
    read_expect(REG_TIMEOUT_COUNT);
    $display("fault_irq done");
  endtask

  // failover reports and the forwarded route
  task automatic test_route_reports();
    int unsigned writes;
    write_expect(REG_FAULT, 32'hFFFF_FFFF);
    write_expect(REG_IRQ_EN, 32'(1) << FAULT_FAILOVER);
    pulse_events('0, 1'b0, 1'b0, 1'b0, 1'b1, 1'b0);
    check_outputs();
    read_expect(REG_FAULT);
    if (irq !== BACKUP_EN) fail("irq_o does not follow failover done");
    drain_busy = 1'b1;
    read_expect(REG_STATUS);
    quiesce_full = 1'b1;
    read_expect(REG_STATUS);
    drain_busy = 1'b0;
    read_expect(REG_STATUS);
    quiesce_full = 1'b0;
    read_expect(REG_STATUS);
    pulse_events('0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b1);
    read_expect(REG_FAULT);
    write_expect(REG_FAULT, 32'(1) << FAULT_FAILOVER);
    check_outputs();
    read_expect(REG_FAULT);
    write_expect(REG_IRQ_EN, 32'(1) << FAULT_ROUTE_LOST);
    check_outputs();
    if (irq !== BACKUP_EN) fail("irq_o does not follow route lost");

    // a report in the cycle of its clearing write stays set
    fork
      axi_write(REG_FAULT, 32'hFFFF_FFFF, 4'hF, resp_unused);
      begin
        do @(posedge clk); while (!(u_csr.write_fire && u_csr.aw_addr_q == REG_FAULT));
        route_lost <= 1'b1;
        @(posedge clk);
        route_lost <= 1'b0;
      end
    join
    m_fault = BACKUP_EN ? FAULT_W'(1) << FAULT_ROUTE_LOST : '0;
    read_expect(REG_FAULT);
    write_expect(REG_FAULT, 32'hFFFF_FFFF);

    // every accepted write of REG_ROUTE is forwarded once; a refused one never
    writes = route_writes;
    write_expect(REG_ROUTE, 32'h3);
    write_expect(REG_ROUTE, 32'h1, 4'b0001);
    write_expect(REG_ROUTE, 32'h2);
    check_outputs();
    if (route_writes != writes + (BACKUP_EN ? 2 : 0)) fail("route writes not forwarded once each");

    // the register and the status bit read the route held outside the CSR
    route_hold = 1'b1;
    write_expect(REG_ROUTE, 32'h1);
    m_route = 1'b0;
    read_expect(REG_ROUTE);
    read_expect(REG_STATUS);
    route_hold = 1'b0;
    write_expect(REG_ROUTE, 32'h1);
    read_expect(REG_ROUTE);
    read_expect(REG_STATUS);
    write_expect(REG_ROUTE, 32'h0);
    write_expect(REG_IRQ_EN, 32'h0);
    check_outputs();
    $display("route_reports done");
  endtask

  axi_resp_e resp_unused;

  task automatic test_reg_limits();
    logic [LITE_DATA_W-1:0] values[$];
    write_expect(REG_PRESCALE, 32'(PRESCALE_MIN - 1));
    read_expect(REG_PRESCALE);
    write_expect(REG_PRESCALE, 32'(PRESCALE_MIN));
    read_expect(REG_PRESCALE);
    write_expect(REG_PRESCALE, 32'h0);
    read_expect(REG_PRESCALE);
    write_expect(REG_PRESCALE, 32'h00FF_FFFF);
    read_expect(REG_PRESCALE);
    for (int i = 0; i < NUM_TIMEOUTS; i++) begin
      values = '{0, 2048, 1, 2047, 4095, 1000};
      foreach (values[v]) begin
        write_expect(LITE_ADDR_W'(REG_TIMEOUT0 + 4 * i), values[v]);
        read_expect(LITE_ADDR_W'(REG_TIMEOUT0 + 4 * i));
      end
    end
    check_outputs();
    $display("reg_limits done");
  endtask

  task automatic test_link_registers();
    for (int port = 0; port < NUM_PORTS; port++) link_status[port] = random_link_status();
    @(posedge clk);
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int reg_offset = 0; reg_offset < 16; reg_offset += 4) begin
        read_expect(LITE_ADDR_W'(12'h080 + 16 * port + reg_offset));
      end
    end
    for (int round = 0; round < 3; round++) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        write_expect(LITE_ADDR_W'(REG_LINK_BASE + 16 * port), 32'($urandom_range(0, 3)));
        check_outputs();
        read_expect(LITE_ADDR_W'(REG_LINK_BASE + 16 * port));
      end
    end

    // a refused write neither retrains nor enables
    for (int port = 0; port < NUM_PORTS; port++) begin
      write_expect(LITE_ADDR_W'(REG_LINK_BASE + 16 * port), 32'h3, 4'b1110);
      check_outputs();
    end
    write_expect(REG_ROUTE, 32'h1);
    check_outputs();
    read_expect(REG_ROUTE);
    read_expect(REG_STATUS);
    write_expect(REG_ROUTE, 32'h0);
    check_outputs();
    read_expect(REG_STATUS);
    $display("link_registers done");
  endtask

  // an offset inside a port's block that is not a multiple of 4 is outside the map
  task automatic test_link_offsets();
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int reg_offset = 1; reg_offset < 16; reg_offset++) begin
        if (reg_offset % 4 == 0) continue;
        read_expect(LITE_ADDR_W'(REG_LINK_BASE + 16 * port + reg_offset));
        write_expect(LITE_ADDR_W'(REG_LINK_BASE + 16 * port + reg_offset), 32'h3);
      end
      check_outputs();
      read_expect(LITE_ADDR_W'(REG_LINK_BASE + 16 * port));
    end
    $display("link_offsets done");
  endtask

  task automatic test_group_commands();
    entry_t entry;
    write_expect(REG_GCFG_MASK_LO, $urandom);
    write_expect(REG_GCFG_MASK_HI, $urandom);
    write_expect(REG_GCFG, $urandom);
    read_expect(REG_GCFG_MASK_LO);
    read_expect(REG_GCFG_MASK_HI);
    read_expect(REG_GCFG);

    group_command(FLIT_GROUP_W'(NUM_GROUPS - 1), CMD_WRITE, 1'b1, random_entry());
    read_expect(REG_GCMD);
    group_command(8'd3, CMD_ENABLE, 1'b0, random_entry());
    read_expect(REG_GCMD);

    for (int i = 0; i < 6; i++) begin
      write_expect(REG_GCFG_MASK_LO, $urandom);
      write_expect(REG_GCFG_MASK_HI, $urandom);
      write_expect(REG_GCFG, $urandom);
      entry = random_entry();
      group_command(FLIT_GROUP_W'($urandom_range(0, NUM_GROUPS - 1)), CMD_READ, 1'b1, entry);
      for (int addr = REG_GRD_MASK_LO; addr <= REG_GRD_ACC_HI; addr += 4) begin
        read_expect(LITE_ADDR_W'(addr));
      end
      group_command(FLIT_GROUP_W'($urandom_range(0, NUM_GROUPS - 1)), cmd_e'($urandom_range(
                    CMD_WRITE, CMD_SET_EPOCH)), 1'($urandom), random_entry());
      for (int addr = REG_GRD_MASK_LO; addr <= REG_GRD_ACC_HI; addr += 4) begin
        read_expect(LITE_ADDR_W'(addr));
      end
    end

    local_command(8'd7, 4'(CMD_NOP), 4'hF, AXI_OKAY);
    read_expect(REG_GCMD);
    local_command(8'd7, 4'hC, 4'hF, AXI_SLVERR);
    local_command(8'd7, 4'h9, 4'hF, AXI_SLVERR);
    read_expect(REG_GCMD);
    if (NUM_GROUPS < 256) begin
      local_command(FLIT_GROUP_W'(NUM_GROUPS), 4'(CMD_READ), 4'hF, AXI_SLVERR);
      local_command(8'hFF, 4'(CMD_ENABLE), 4'hF, AXI_SLVERR);
      local_command(FLIT_GROUP_W'(NUM_GROUPS), 4'(CMD_NOP), 4'hF, AXI_SLVERR);
      read_expect(REG_GCMD);
    end
    local_command(8'd2, 4'(CMD_READ), 4'h7, AXI_SLVERR);
    read_expect(REG_GCMD);
    $display("group_commands done");
  endtask

  task automatic measure_tick(input int unsigned cycles_per_tick);
    logic [TICK_W-1:0] start;
    int unsigned cycles;
    start = tick;
    do @(posedge clk); while (tick == start);
    for (int i = 0; i < 5; i++) begin
      start  = tick;
      cycles = 0;
      do begin
        @(posedge clk);
        cycles++;
      end while (tick == start && cycles < 4 * cycles_per_tick);
      if (cycles != cycles_per_tick) begin
        fail($sformatf("%0d cycles per tick, expected %0d", cycles, cycles_per_tick));
      end
    end
  endtask

  task automatic test_tick();
    logic [TICK_W-1:0] start;
    write_expect(REG_PRESCALE, 32'(PRESCALE_MIN + 3));
    repeat (3) @(posedge clk);
    measure_tick(PRESCALE_MIN + 3);
    write_expect(REG_PRESCALE, 32'd100);
    repeat (3) @(posedge clk);
    measure_tick(100);

    write_expect(REG_PRESCALE, 32'h0);
    repeat (3) @(posedge clk);
    start = tick;
    repeat (500) @(posedge clk);
    if (tick !== start) fail("tick_o moved with PRESCALE 0");

    // the count wraps after 4096 ticks
    write_expect(REG_PRESCALE, 32'(PRESCALE_MIN));
    do @(posedge clk); while (tick != '1);
    do @(posedge clk); while (tick == '1);
    if (tick !== '0) fail("tick_o did not wrap to 0");
    measure_tick(PRESCALE_MIN);
    $display("tick done");
  endtask

  task automatic test_scan();
    int unsigned start;
    start = checks_popped;
    check_pop_enable <= 1'b1;
    repeat (10) @(posedge clk);
    if (checks_popped != start) fail("scan issued a check before init_done");
    init_done <= 1'b1;
    while (checks_popped < start + 2 * NUM_GROUPS + 17) begin
      check_pop_enable <= 1'($urandom);
      @(posedge clk);
    end
    check_pop_enable <= 1'b0;
    $display("scan done");
  endtask

  task automatic wait_sweeps(input int unsigned count);
    while (sweeps_done < count) begin
      sweep_pop_enable <= ($urandom_range(0, 2) != 0);
      @(posedge clk);
    end
    sweep_pop_enable <= 1'b0;
    repeat (8) @(posedge clk);
    if (port_fault != '0 || sweep_busy) fail("sweep did not finish");
  endtask

  task automatic test_sweep();
    int unsigned done;
    int unsigned pops;

    // a single link_down; the scan keeps running alongside
    done = sweeps_done;
    fork
      begin
        while (sweeps_done < done + 3) begin
          check_pop_enable <= 1'($urandom);
          @(posedge clk);
        end
        check_pop_enable <= 1'b0;
      end
      begin
        pulse_events(NUM_PORTS'(1) << 2, 1'b0, 1'b0, 1'b0);
        if (!sweep_busy) begin
          @(posedge clk);
          if (!sweep_busy) fail("sweep_busy_o not set");
        end
        read_expect(REG_STATUS);
        wait_sweeps(done + 1);

        // a second link_down part way through the sweep
        pulse_events(NUM_PORTS'(1) << 0, 1'b0, 1'b0, 1'b0);
        pops = 0;
        while (pops < NUM_GROUPS / 3) begin
          sweep_pop_enable <= 1'b1;
          @(posedge clk);
          if (sweep_pop) pops++;
        end
        sweep_pop_enable <= 1'b0;
        link_down <= NUM_PORTS'(1) << 4;
        @(posedge clk);
        link_down <= '0;
        wait_sweeps(done + 2);

        // link_down in the same cycle as a pop, and again just after the sweep ends
        pulse_events(NUM_PORTS'(1) << 1, 1'b0, 1'b0, 1'b0);
        sweep_pop_enable <= 1'b1;
        repeat (5) @(posedge clk);
        link_down <= NUM_PORTS'(1) << 3;
        @(posedge clk);
        link_down <= '0;
        while (sweeps_done < done + 3) begin
          sweep_pop_enable <= 1'b1;
          @(posedge clk);
        end
        sweep_pop_enable <= 1'b0;
        repeat (2) @(posedge clk);
        link_down <= NUM_PORTS'(1) << 5 | NUM_PORTS'(1) << 3;
        @(posedge clk);
        link_down <= '0;
        wait_sweeps(done + 4);
      end
    join
    m_fault = m_fault | FAULT_W'(6'b111111);
    read_expect(REG_FAULT);
    write_expect(REG_FAULT, 32'hFFFF_FFFF);
    $display("sweep done");
  endtask

  task automatic test_reset();
    logic [LITE_DATA_W-1:0] data;
    axi_resp_e resp;

    // a command waits for the engine and a sweep runs when the reset arrives
    write_expect(REG_IRQ_EN, 32'hFFF);
    pulse_events(NUM_PORTS'(1), 1'b0, 1'b0, 1'b0);
    fork : pending_command
      begin
        axi_write(REG_GCMD, 32'(CMD_ENABLE) << 8, 4'hF, resp);
        fail("B returned for a command that the engine never took");
      end
    join_none
    do @(posedge clk); while (!cmd_valid);
    repeat (3) @(posedge clk);
    @(negedge clk);
    disable pending_command;
    rst_n = 1'b0;
    init_done = 1'b0;
    drain_busy = 1'b0;
    quiesce_full = 1'b0;
    cfg_bready = 1'b0;
    cfg_awvalid = 1'b1;
    cfg_awaddr = REG_IRQ_EN;
    cfg_wvalid = 1'b1;
    cfg_wdata = 32'h0000_0300;
    cfg_wstrb = 4'hF;
    cfg_arvalid = 1'b1;
    cfg_araddr = REG_PRESCALE;
    repeat (4) begin
      @(posedge clk);
      if (cfg_awready || cfg_wready || cfg_arready) fail("a channel was ready during reset");
      if (cfg_bvalid || cfg_rvalid || cmd_valid) fail("a valid was set during reset");
      if (port_fault != '0 || sweep_busy || tick != '0) fail("timeout unit not reset");
    end
    @(negedge clk);
    rst_n = 1'b1;
    model_reset();
    for (int port = 0; port < NUM_PORTS; port++) m_retrains[port] = 0;

    // the held transfers are taken in the first cycle after the reset
    @(posedge clk);
    if (!(cfg_awready && cfg_wready && cfg_arready)) fail("access refused after reset");
    cfg_awvalid <= 1'b0;
    cfg_wvalid  <= 1'b0;
    cfg_arvalid <= 1'b0;
    cfg_rready  <= 1'b1;
    cfg_bready  <= 1'b1;
    do @(posedge clk); while (!cfg_rvalid);
    data = cfg_rdata;
    resp = cfg_rresp;
    if (resp !== AXI_OKAY || data !== 32'(PRESCALE_RESET)) fail("first read after reset");
    if (!cfg_bvalid) @(posedge clk);
    if (!cfg_bvalid || cfg_bresp !== AXI_OKAY) fail("first write after reset");
    cfg_rready <= 1'b0;
    cfg_bready <= 1'b0;
    @(posedge clk);
    void'(model_write(REG_IRQ_EN, 32'h0000_0300, 4'hF));
    test_reset_values();
    repeat (5) @(posedge clk);
    if (check_valid || sweep_valid) fail("the timeout unit issued before init_done");
    init_done <= 1'b1;
    @(posedge clk);
    read_expect(REG_STATUS);
    check_outputs();
    $display("reset done");
  endtask

  initial begin
    rst_n = 1'b0;
    cfg_awvalid = 1'b0;
    cfg_awaddr = '0;
    cfg_wvalid = 1'b0;
    cfg_wdata = '0;
    cfg_wstrb = '0;
    cfg_bready = 1'b0;
    cfg_arvalid = 1'b0;
    cfg_araddr = '0;
    cfg_rready = 1'b0;
    cmd_pop = 1'b0;
    cmd_resp_valid = 1'b0;
    cmd_resp = '0;
    stale = 1'b0;
    proto_err = 1'b0;
    timeout_abort = 1'b0;
    failover = 1'b0;
    route_lost = 1'b0;
    route_hold = 1'b0;
    init_done = 1'b0;
    drain_busy = 1'b0;
    quiesce_full = 1'b0;
    link_down = '0;
    check_pop_enable = 1'b0;
    sweep_pop_enable = 1'b0;
    sweeps_done = 0;
    checks_popped = 0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      link_status[port] = random_link_status();
      m_retrains[port]  = 0;
    end
    model_reset();
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    test_reset_values();
    test_scan();
    test_link_registers();
    test_link_offsets();
    test_random_registers();
    test_fault_irq();
    test_route_reports();
    test_reg_limits();
    test_group_commands();
    test_tick();
    test_sweep();
    test_reset();
    $display("PASS tb_csr");
    $finish;
  end

endmodule
