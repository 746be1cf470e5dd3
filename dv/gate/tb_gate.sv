`timescale 1ns / 1ps

// A plain testbench on the top ports, because Icarus runs none of the class-based benches
module tb_gate;

  localparam int unsigned NUM_MEMBERS = 16;
  localparam int unsigned NUM_PORTS = 6;
  localparam int unsigned PHY_W = 32;
  localparam int unsigned BUILD_PNR = 32'h0310_0040;
  localparam int unsigned TIMEOUT_CYCLES = 2000;

  // register map
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_BUILD = 12'h004;
  localparam logic [11:0] REG_STATUS = 12'h008;
  localparam logic [11:0] REG_GCMD = 12'h100;
  localparam logic [11:0] REG_GCFG_MASK_LO = 12'h104;
  localparam logic [11:0] REG_GCFG_MASK_HI = 12'h108;
  localparam logic [11:0] REG_GCFG = 12'h10C;
  localparam logic [11:0] REG_GRD_STATE = 12'h11C;
  localparam logic [3:0] CMD_WRITE = 4'd1;
  localparam logic [3:0] CMD_READ = 4'd2;
  localparam logic [3:0] CMD_ENABLE = 4'd3;
  localparam logic [3:0] OP_ADD = 4'd1;
  localparam logic [3:0] OP_MIN_S = 4'd2;
  localparam logic [3:0] OP_FADD = 4'd9;
  localparam logic [3:0] OP_FMAX = 4'd10;
  localparam logic [3:0] OP_BADD = 4'd11;
  localparam logic [3:0] OP_BMAX = 4'd12;
  localparam logic [3:0] OP_HADD = 4'd13;
  localparam logic [3:0] OP_HMAX = 4'd14;
  localparam logic [15:0] ARRIVE_WAIT = 16'h0800;
  localparam logic [15:0] RESULT = 16'h1000;
  localparam logic [15:0] STATUS = 16'h1008;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic checking = 1'b0;
  int errors = 0;

  logic s_axi_awvalid = 1'b0;
  logic s_axi_awready;
  logic [3:0] s_axi_awid = '0;
  logic [15:0] s_axi_awaddr = '0;
  logic [7:0] s_axi_awlen = '0;
  logic [2:0] s_axi_awsize = 3'd3;
  logic [1:0] s_axi_awburst = 2'd1;
  logic [9:0] s_axi_awuser = '0;
  logic s_axi_wvalid = 1'b0;
  logic s_axi_wready;
  logic [63:0] s_axi_wdata = '0;
  logic [7:0] s_axi_wstrb = '1;
  logic s_axi_wlast = 1'b1;
  logic s_axi_bvalid;
  logic s_axi_bready = 1'b0;
  logic [3:0] s_axi_bid;
  logic [1:0] s_axi_bresp;
  logic s_axi_arvalid = 1'b0;
  logic s_axi_arready;
  logic [3:0] s_axi_arid = '0;
  logic [15:0] s_axi_araddr = '0;
  logic [7:0] s_axi_arlen = '0;
  logic [2:0] s_axi_arsize = 3'd3;
  logic [1:0] s_axi_arburst = 2'd1;
  logic [9:0] s_axi_aruser = '0;
  logic s_axi_rvalid;
  logic s_axi_rready = 1'b0;
  logic [3:0] s_axi_rid;
  logic [63:0] s_axi_rdata;
  logic [1:0] s_axi_rresp;
  logic s_axi_rlast;

  logic cfg_awvalid = 1'b0;
  logic cfg_awready;
  logic [11:0] cfg_awaddr = '0;
  logic cfg_wvalid = 1'b0;
  logic cfg_wready;
  logic [31:0] cfg_wdata = '0;
  logic [3:0] cfg_wstrb = '1;
  logic cfg_bvalid;
  logic cfg_bready = 1'b0;
  logic [1:0] cfg_bresp;
  logic cfg_arvalid = 1'b0;
  logic cfg_arready;
  logic [11:0] cfg_araddr = '0;
  logic cfg_rvalid;
  logic cfg_rready = 1'b0;
  logic [31:0] cfg_rdata;
  logic [1:0] cfg_rresp;

  logic [NUM_MEMBERS-1:0] wake;
  logic irq;
  logic [NUM_PORTS*PHY_W-1:0] phy_tx_data;
  logic [NUM_PORTS-1:0] phy_tx_valid;
  logic [NUM_PORTS-1:0] phy_tx_ready = '1;
  logic [NUM_PORTS*PHY_W-1:0] phy_rx_data = '0;
  logic [NUM_PORTS-1:0] phy_rx_valid = '0;
  logic [NUM_PORTS-1:0] phy_link_up = '0;

  always #1.5 clk = !clk;

  ddb_hub u_hub (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .s_axi_awvalid_i(s_axi_awvalid),
      .s_axi_awready_o(s_axi_awready),
      .s_axi_awid_i   (s_axi_awid),
      .s_axi_awaddr_i (s_axi_awaddr),
      .s_axi_awlen_i  (s_axi_awlen),
      .s_axi_awsize_i (s_axi_awsize),
      .s_axi_awburst_i(s_axi_awburst),
      .s_axi_awuser_i (s_axi_awuser),
      .s_axi_wvalid_i (s_axi_wvalid),
      .s_axi_wready_o (s_axi_wready),
      .s_axi_wdata_i  (s_axi_wdata),
      .s_axi_wstrb_i  (s_axi_wstrb),
      .s_axi_wlast_i  (s_axi_wlast),
      .s_axi_bvalid_o (s_axi_bvalid),
      .s_axi_bready_i (s_axi_bready),
      .s_axi_bid_o    (s_axi_bid),
      .s_axi_bresp_o  (s_axi_bresp),
      .s_axi_arvalid_i(s_axi_arvalid),
      .s_axi_arready_o(s_axi_arready),
      .s_axi_arid_i   (s_axi_arid),
      .s_axi_araddr_i (s_axi_araddr),
      .s_axi_arlen_i  (s_axi_arlen),
      .s_axi_arsize_i (s_axi_arsize),
      .s_axi_arburst_i(s_axi_arburst),
      .s_axi_aruser_i (s_axi_aruser),
      .s_axi_rvalid_o (s_axi_rvalid),
      .s_axi_rready_i (s_axi_rready),
      .s_axi_rid_o    (s_axi_rid),
      .s_axi_rdata_o  (s_axi_rdata),
      .s_axi_rresp_o  (s_axi_rresp),
      .s_axi_rlast_o  (s_axi_rlast),
      .cfg_awvalid_i  (cfg_awvalid),
      .cfg_awready_o  (cfg_awready),
      .cfg_awaddr_i   (cfg_awaddr),
      .cfg_wvalid_i   (cfg_wvalid),
      .cfg_wready_o   (cfg_wready),
      .cfg_wdata_i    (cfg_wdata),
      .cfg_wstrb_i    (cfg_wstrb),
      .cfg_bvalid_o   (cfg_bvalid),
      .cfg_bready_i   (cfg_bready),
      .cfg_bresp_o    (cfg_bresp),
      .cfg_arvalid_i  (cfg_arvalid),
      .cfg_arready_o  (cfg_arready),
      .cfg_araddr_i   (cfg_araddr),
      .cfg_rvalid_o   (cfg_rvalid),
      .cfg_rready_i   (cfg_rready),
      .cfg_rdata_o    (cfg_rdata),
      .cfg_rresp_o    (cfg_rresp),
      .wake_o         (wake),
      .irq_o          (irq),
      .phy_tx_data_o  (phy_tx_data),
      .phy_tx_valid_o (phy_tx_valid),
      .phy_tx_ready_i (phy_tx_ready),
      .phy_rx_data_i  (phy_rx_data),
      .phy_rx_valid_i (phy_rx_valid),
      .phy_link_up_i  (phy_link_up)
  );

  function automatic void error(input string message);
    errors++;
    $display("gate: error at %t: %s", $realtime, message);
  endfunction

  // Inputs change at the falling edge and outputs are sampled there, so the hub's
  // zero-delay outputs never race the testbench. An X or Z in a vector makes its XOR
  // reduction X, and this Icarus version gets $isunknown of a concatenation wrong.
  always @(negedge clk) begin
    if (checking) begin
      if ((^{wake, irq, phy_tx_valid}) === 1'bx)
        error($sformatf(
              "wake 0x%h, irq %b or PHY transmit valid %b unknown", wake, irq, phy_tx_valid));
      if ((^{s_axi_awready, s_axi_wready, s_axi_bvalid, s_axi_arready, s_axi_rvalid}) === 1'bx)
        error($sformatf(
              "AXI4 AW ready %b, W ready %b, B valid %b, AR ready %b or R valid %b unknown",
              s_axi_awready,
              s_axi_wready,
              s_axi_bvalid,
              s_axi_arready,
              s_axi_rvalid
              ));
      if ((^{cfg_awready, cfg_wready, cfg_bvalid, cfg_arready, cfg_rvalid}) === 1'bx)
        error($sformatf(
              "AXI4-Lite AW ready %b, W ready %b, B valid %b, AR ready %b or R valid %b unknown",
              cfg_awready,
              cfg_wready,
              cfg_bvalid,
              cfg_arready,
              cfg_rvalid
              ));
      if (s_axi_bvalid && (^{s_axi_bid, s_axi_bresp}) === 1'bx) error("AXI4 B payload unknown");
      if (s_axi_rvalid && (^{s_axi_rid, s_axi_rdata, s_axi_rresp, s_axi_rlast}) === 1'bx)
        error("AXI4 R payload unknown");
      if (cfg_bvalid && (^cfg_bresp) === 1'bx) error("AXI4-Lite B payload unknown");
      if (cfg_rvalid && (^{cfg_rdata, cfg_rresp}) === 1'bx) error("AXI4-Lite R payload unknown");
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (phy_tx_valid[port] && (^phy_tx_data[port*PHY_W+:PHY_W]) === 1'bx)
          error($sformatf("PHY %0d transmit beat unknown", port));
      end
    end
  end

  typedef enum {
    CFG_B,
    CFG_AR,
    CFG_R,
    AXI_B,
    AXI_AR,
    AXI_R
  } handshake_e;

  function automatic logic ready(input handshake_e handshake);
    case (handshake)
      CFG_B:   return cfg_bvalid;
      CFG_AR:  return cfg_arready;
      CFG_R:   return cfg_rvalid;
      AXI_B:   return s_axi_bvalid;
      AXI_AR:  return s_axi_arready;
      default: return s_axi_rvalid;
    endcase
  endfunction

  task automatic wait_for(input handshake_e handshake, input string what);
    int cycles;
    cycles = 0;
    while (ready(
        handshake
    ) !== 1'b1) begin
      @(negedge clk);
      if (++cycles == TIMEOUT_CYCLES) begin
        error({"timed out waiting for ", what});
        $finish;
      end
    end
  endtask

  // configuration slave
  task automatic lite_write(input logic [11:0] address, input logic [31:0] data,
                            output logic [1:0] resp);
    bit address_done;
    bit data_done;
    bit address_taken;
    bit data_taken;
    int cycles;
    address_done = 0;
    data_done = 0;
    cycles = 0;
    @(negedge clk);
    cfg_awvalid = 1'b1;
    cfg_awaddr  = address;
    cfg_wvalid  = 1'b1;
    cfg_wdata   = data;
    while (!(address_done && data_done)) begin
      address_taken = cfg_awvalid && cfg_awready;
      data_taken = cfg_wvalid && cfg_wready;
      @(negedge clk);
      if (address_taken) begin
        cfg_awvalid  = 1'b0;
        address_done = 1;
      end
      if (data_taken) begin
        cfg_wvalid = 1'b0;
        data_done  = 1;
      end
      if (++cycles == TIMEOUT_CYCLES) begin
        error($sformatf("configuration write 0x%03h not accepted", address));
        $finish;
      end
    end
    cfg_bready = 1'b1;
    wait_for(CFG_B, "configuration B");
    resp = cfg_bresp;
    @(negedge clk);
    cfg_bready = 1'b0;
  endtask

  task automatic lite_read(input logic [11:0] address, output logic [31:0] data,
                           output logic [1:0] resp);
    @(negedge clk);
    cfg_arvalid = 1'b1;
    cfg_araddr  = address;
    wait_for(CFG_AR, "configuration AR");
    @(negedge clk);
    cfg_arvalid = 1'b0;
    cfg_rready  = 1'b1;
    wait_for(CFG_R, "configuration R");
    data = cfg_rdata;
    resp = cfg_rresp;
    @(negedge clk);
    cfg_rready = 1'b0;
  endtask

  task automatic write_register(input logic [11:0] address, input logic [31:0] data);
    logic [1:0] resp;
    lite_write(address, data, resp);
    if (resp !== 2'b00)
      error($sformatf("write of 0x%08h to 0x%03h answered %0d", data, address, resp));
  endtask

  task automatic check_register(input logic [11:0] address, input logic [31:0] mask,
                                input logic [31:0] expected);
    logic [31:0] data;
    logic [ 1:0] resp;
    lite_read(address, data, resp);
    if (resp !== 2'b00 || (data & mask) !== expected)
      error($sformatf(
            "register 0x%03h read 0x%08h resp %0d, expected 0x%08h under mask 0x%08h",
            address,
            data,
            resp,
            expected,
            mask
            ));
  endtask

  // group set-up: member_mask, child_mask 0, root, operator, tenant 0, no timeout
  task automatic configure_group(input int group, input logic [31:0] members, input logic [3:0] op);
    int sources;
    write_register(REG_GCFG_MASK_LO, members);
    write_register(REG_GCFG_MASK_HI, 32'h0);
    write_register(REG_GCFG, {20'h0, op, 3'b000, 1'b1, 4'h0});
    write_register(REG_GCMD, {20'h0, CMD_WRITE, 8'(group)});
    write_register(REG_GCMD, {20'h0, CMD_ENABLE, 8'(group)});
    write_register(REG_GCMD, {20'h0, CMD_READ, 8'(group)});
    sources = 0;
    for (int member = 0; member < 32; member++) sources += members[member];
    check_register(REG_GRD_STATE, 32'h1FC7, {19'h0, 7'(sources), 6'd1});
  endtask

  // arrival port
  task automatic arrive_and_wait(input int group, input int member, input logic [63:0] operand);
    bit address_done;
    bit data_done;
    bit address_taken;
    bit data_taken;
    int cycles;
    address_done = 0;
    data_done = 0;
    cycles = 0;
    @(negedge clk);
    s_axi_awvalid = 1'b1;
    s_axi_awid    = 4'(member);
    s_axi_awaddr  = ARRIVE_WAIT + 16'(8 * group);
    s_axi_awuser  = 10'(member);
    s_axi_wvalid  = 1'b1;
    s_axi_wdata   = operand;
    while (!(address_done && data_done)) begin
      address_taken = s_axi_awvalid && s_axi_awready;
      data_taken = s_axi_wvalid && s_axi_wready;
      @(negedge clk);
      if (address_taken) begin
        s_axi_awvalid = 1'b0;
        address_done  = 1;
      end
      if (data_taken) begin
        s_axi_wvalid = 1'b0;
        data_done    = 1;
      end
      if (++cycles == TIMEOUT_CYCLES) begin
        error($sformatf("arrival of member %0d at group %0d not accepted", member, group));
        $finish;
      end
    end
    s_axi_bready = 1'b1;
    wait_for(AXI_B, "arrival B");
    if (s_axi_bresp !== 2'b00 || s_axi_bid !== 4'(member))
      error($sformatf(
            "arrival of member %0d at group %0d answered resp %0d id %0d",
            member,
            group,
            s_axi_bresp,
            s_axi_bid
            ));
    @(negedge clk);
    s_axi_bready = 1'b0;
  endtask

  task automatic member_read(input logic [15:0] address, input int member,
                             output logic [63:0] data);
    @(negedge clk);
    s_axi_arvalid = 1'b1;
    s_axi_arid    = 4'(member);
    s_axi_araddr  = address;
    s_axi_aruser  = 10'(member);
    wait_for(AXI_AR, "member read AR");
    @(negedge clk);
    s_axi_arvalid = 1'b0;
    s_axi_rready  = 1'b1;
    wait_for(AXI_R, "member read R");
    data = s_axi_rdata;
    if (s_axi_rresp !== 2'b00 || s_axi_rlast !== 1'b1 || s_axi_rid !== 4'(member))
      error($sformatf(
            "read 0x%04h of member %0d answered resp %0d last %b id %0d",
            address,
            member,
            s_axi_rresp,
            s_axi_rlast,
            s_axi_rid
            ));
    @(negedge clk);
    s_axi_rready = 1'b0;
  endtask

  task automatic check_result(input int member, input logic [63:0] expected);
    logic [63:0] data;
    member_read(RESULT, member, data);
    if (data !== expected)
      error($sformatf("result of member %0d read 0x%016h, expected 0x%016h", member, data, expected
            ));
    else $display("gate: result of member %0d is 0x%016h as expected", member, data);
  endtask

  // floating-point formats
  typedef enum {
    F32,
    BF16,
    F16
  } format_e;

  function automatic int fraction_bits(input format_e format);
    case (format)
      F32:     return 23;
      BF16:    return 7;
      default: return 10;
    endcase
  endfunction

  function automatic int exponent_bits(input format_e format);
    return format == F16 ? 5 : 8;
  endfunction

  function automatic logic [63:0] format_mask(input format_e format);
    return format == F32 ? 64'hFFFF_FFFF : 64'hFFFF;
  endfunction

  function automatic bit negative(input real value);
    logic [63:0] bits;
    bits = $realtobits(value);
    return bits[63];
  endfunction

  // encoding of a zero or of a normal number that the format holds exactly
  function automatic logic [31:0] encode(input format_e format, input real value);
    logic [31:0] sign;
    real magnitude;
    real fraction;
    int exponent;
    int fraction_width;
    int biased;
    fraction_width = fraction_bits(format);
    sign = 32'(negative(value)) << (exponent_bits(format) + fraction_width);
    magnitude = negative(value) ? -value : value;
    if (magnitude == 0.0) return sign;
    exponent = 0;
    while (magnitude >= 2.0) begin
      magnitude = magnitude / 2.0;
      exponent++;
    end
    while (magnitude < 1.0) begin
      magnitude = magnitude * 2.0;
      exponent--;
    end
    fraction = (magnitude - 1.0) * 2.0 ** fraction_width;
    biased   = exponent + 2 ** (exponent_bits(format) - 1) - 1;
    if (fraction != $floor(fraction) || biased < 1 || biased > 2 ** exponent_bits(format) - 2)
      error($sformatf("%g is not a normal %s value", value, format.name()));
    return sign | (32'(biased) << fraction_width) | 32'($rtoi(fraction));
  endfunction

  real value[NUM_MEMBERS];
  integer seed = 32'h0DDB_6A7E;

  // Every partial sum of the fold is exact when the operands are multiples of 1/2 whose
  // magnitudes add up to less than 2^fraction_bits, so the sum of the reals is the result.
  function automatic logic [31:0] exact_sum(input format_e format,
                                            input logic [NUM_MEMBERS-1:0] members);
    real sum;
    real magnitudes;
    sum = 0.0;
    magnitudes = 0.0;
    for (int member = 0; member < NUM_MEMBERS; member++) begin
      if (members[member]) begin
        if (2.0 * value[member] != $floor(2.0 * value[member]))
          error($sformatf("operand %g of member %0d is not a multiple of 1/2", value[member], member
                ));
        sum += value[member];
        magnitudes += negative(value[member]) ? -value[member] : value[member];
      end
    end
    if (magnitudes >= 2.0 ** fraction_bits(format))
      error($sformatf(
            "operands of mask 0x%04h are too large for an exact %s sum", members, format.name()));
    return encode(format, sum);
  endfunction

  // largest value, with +0 above -0
  function automatic logic [31:0] maximum(input format_e format,
                                          input logic [NUM_MEMBERS-1:0] members);
    real largest;
    bit  found;
    bit  above;
    found = 0;
    for (int member = 0; member < NUM_MEMBERS; member++) begin
      if (members[member]) begin
        above = value[member] > largest;
        if (value[member] == largest) above = negative(largest) && !negative(value[member]);
        if (!found || above) largest = value[member];
        found = 1;
      end
    end
    return encode(format, largest);
  endfunction

  // one episode of a floating-point group, every member waits for the wake line
  task automatic fp_episode(input string name, input int group, input format_e format,
                            input logic [NUM_MEMBERS-1:0] members, input logic [31:0] expected);
    logic [63:0] upper;
    logic [63:0] data;
    int cycles;
    int errors_before;
    errors_before = errors;

    // arrivals from the highest slot down, so the arrival order is not the fold order
    for (int member = NUM_MEMBERS - 1; member >= 0; member--) begin
      if (members[member]) begin
        if (wake !== '0) error($sformatf("%s: wake lines 0x%04h before the release", name, wake));
        upper = {$random(seed), $random(seed)} & ~format_mask(format);
        arrive_and_wait(group, member, upper | 64'(encode(format, value[member])));
      end
    end

    // the release sets every wake line of the group in one cycle
    cycles = 0;
    while (wake === '0) begin
      @(negedge clk);
      if (++cycles == TIMEOUT_CYCLES) begin
        error($sformatf("%s: no release", name));
        $finish;
      end
    end
    if (wake !== members)
      error($sformatf(
            "%s: wake lines 0x%04h after the release, expected 0x%04h", name, wake, members));

    for (int member = 0; member < NUM_MEMBERS; member++) begin
      if (members[member]) begin
        member_read(RESULT, member, data);
        if ((data & ~format_mask(format)) !== '0)
          error($sformatf(
                "%s: result of member %0d read 0x%016h, bits above the format not 0",
                name,
                member,
                data
                ));
        else if (data !== 64'(expected))
          error($sformatf(
                "%s: result of member %0d read 0x%0h, expected 0x%0h", name, member, data, expected
                ));
      end
    end
    if (wake !== '0) error($sformatf("%s: wake lines 0x%04h after every read", name, wake));
    if (errors == errors_before) $display("gate: %s result 0x%0h as expected", name, expected);
  endtask

  // operands of the tie episodes, u is half an ulp of 1
  task automatic load_ties(input format_e format, input int a, input int b, input int c,
                           input int d, input int e, input int f);
    real u;
    u = 2.0 ** -(fraction_bits(format) + 1);
    value[a] = 1.0;
    value[b] = u;
    value[c] = 1.0 + 2.0 * u;
    value[d] = u;
    value[e] = 2.0 * u;
    value[f] = -2.0;
  endtask

  localparam int GROUP_SUM = 5;
  localparam int GROUP_MIN = 40;
  localparam logic [31:0] MEMBERS_SUM = 32'h0000_0007;
  localparam logic [31:0] MEMBERS_MIN = 32'h0000_0038;
  localparam int GROUP_FADD = 12;
  localparam int GROUP_BADD = 27;
  localparam int GROUP_HADD = 63;
  localparam int GROUP_FMAX = 0;
  localparam int GROUP_BMAX = 33;
  localparam int GROUP_HMAX = 50;
  localparam logic [31:0] MEMBERS_FADD = 32'h0000_024F;
  localparam logic [31:0] MEMBERS_BADD = 32'h0000_20F2;
  localparam logic [31:0] MEMBERS_HADD = 32'h0000_4F08;
  localparam logic [31:0] MEMBERS_FMAX = 32'h0000_8421;
  localparam logic [31:0] MEMBERS_BMAX = 32'h0000_5084;
  localparam logic [31:0] MEMBERS_HMAX = 32'h0000_2842;

  logic [63:0] operand[6];
  logic [63:0] expected_sum;
  logic [63:0] expected_min;
  logic [63:0] status;
  real minus_zero;

  initial begin
    $timeformat(-9, 1, " ns", 10);
    if ($test$plusargs("dump")) begin
      $dumpfile("tb_gate.vcd");
      $dumpvars(1, tb_gate);
    end

    // operands from a fixed seed, and the reductions worked out here
    for (int member = 0; member < 6; member++) operand[member] = {$random(seed), $random(seed)};
    operand[4][63] = 1'b1;
    expected_sum   = operand[0] + operand[1] + operand[2];
    expected_min   = operand[3];
    for (int member = 4; member < 6; member++) begin
      if ($signed(operand[member]) < $signed(expected_min)) expected_min = operand[member];
    end

    // the hub starts from X, reset is asserted at time 0
    repeat (10) @(negedge clk);
    rst_n = 1'b1;
    checking = 1'b1;

    check_register(REG_ID, 32'hFFFF_FFFF, 32'hDDB0_0001);
    check_register(REG_BUILD, 32'hFFFF_FFFF, BUILD_PNR);
    begin : init_sweep
      logic [31:0] data;
      logic [1:0] resp;
      int polls;
      polls = 0;
      do begin
        lite_read(REG_STATUS, data, resp);
        if (++polls == 200) begin
          error("init sweep did not end");
          $finish;
        end
      end while (data[0] !== 1'b1);
    end

    configure_group(GROUP_SUM, MEMBERS_SUM, OP_ADD);
    configure_group(GROUP_MIN, MEMBERS_MIN, OP_MIN_S);

    // arrivals interleaved over the two groups, the sum group completes first
    arrive_and_wait(GROUP_SUM, 0, operand[0]);
    arrive_and_wait(GROUP_MIN, 3, operand[3]);
    arrive_and_wait(GROUP_SUM, 1, operand[1]);
    arrive_and_wait(GROUP_MIN, 4, operand[4]);
    if (wake !== '0) error($sformatf("wake lines 0x%04h before any release", wake));
    arrive_and_wait(GROUP_SUM, 2, operand[2]);
    repeat (20) @(negedge clk);
    if (wake !== 16'h0007)
      error($sformatf("wake lines 0x%04h after the sum release, expected 0x0007", wake));

    check_result(1, expected_sum);
    if (wake !== 16'h0005)
      error($sformatf("wake lines 0x%04h after member 1 read, expected 0x0005", wake));
    member_read(STATUS, 0, status);
    if (status[15:12] !== 4'd1 || status[16] !== 1'b0 || status[7:0] !== 8'(GROUP_SUM))
      error($sformatf("status of member 0 is 0x%016h", status));
    if (wake !== 16'h0004)
      error($sformatf("wake lines 0x%04h after member 0 status read, expected 0x0004", wake));

    arrive_and_wait(GROUP_MIN, 5, operand[5]);
    repeat (20) @(negedge clk);
    if (wake !== 16'h003C)
      error($sformatf("wake lines 0x%04h after the minimum release, expected 0x003C", wake));
    check_result(0, expected_sum);
    check_result(2, expected_sum);
    check_result(3, expected_min);
    check_result(4, expected_min);
    check_result(5, expected_min);
    if (wake !== 16'h0000) error($sformatf("wake lines 0x%04h after every read, expected 0", wake));

    configure_group(GROUP_FADD, MEMBERS_FADD, OP_FADD);
    configure_group(GROUP_BADD, MEMBERS_BADD, OP_BADD);
    configure_group(GROUP_HADD, MEMBERS_HADD, OP_HADD);
    configure_group(GROUP_FMAX, MEMBERS_FMAX, OP_FMAX);
    configure_group(GROUP_BMAX, MEMBERS_BMAX, OP_BMAX);
    configure_group(GROUP_HMAX, MEMBERS_HMAX, OP_HMAX);

    // sums of small halves, exact at every add
    value[0] = 3.0;
    value[1] = -1.5;
    value[2] = 12.5;
    value[3] = 0.5;
    value[6] = -7.0;
    value[9] = 100.0;
    fp_episode("FADD", GROUP_FADD, F32, MEMBERS_FADD, exact_sum(F32, MEMBERS_FADD));

    // slots 4 and 5 cancel to +0
    value[1]  = -2.5;
    value[4]  = 6.5;
    value[5]  = -6.5;
    value[6]  = 20.0;
    value[7]  = 0.5;
    value[13] = 33.0;
    fp_episode("BADD", GROUP_BADD, BF16, MEMBERS_BADD, exact_sum(BF16, MEMBERS_BADD));

    value[3]  = 250.0;
    value[8]  = -0.5;
    value[9]  = -3.0;
    value[10] = 17.5;
    value[11] = -64.0;
    value[14] = 1.5;
    fp_episode("HADD", GROUP_HADD, F16, MEMBERS_HADD, exact_sum(F16, MEMBERS_HADD));

    // The level 1 adds 1 + u and (1 + 2u) + u tie and round to 1 and 1 + 4u, the level 2 add
    // gives 2 + 4u exactly, the level 3 add (2 + 4u) + 2u ties and rounds up to 2 + 8u, and the
    // last add with -2 leaves 8u. The exact sum of the operands is 6u, so a sum rounded once, or
    // an adder that truncates or rounds ties away from zero, gives another result.
    load_ties(F32, 0, 1, 2, 3, 6, 9);
    fp_episode("FADD ties", GROUP_FADD, F32, MEMBERS_FADD, 32'h3500_0000);  // 2^-21
    load_ties(BF16, 4, 5, 6, 7, 1, 13);
    fp_episode("BADD ties", GROUP_BADD, BF16, MEMBERS_BADD, 32'h0000_3D00);  // 2^-5
    load_ties(F16, 8, 9, 10, 11, 14, 3);
    fp_episode("HADD ties", GROUP_HADD, F16, MEMBERS_HADD, 32'h0000_1C00);  // 2^-8

    // FMAX over negative values only, so an integer compare of the encodings picks another value
    value[0]  = -1.5;
    value[5]  = -0.5;
    value[10] = -4.0;
    value[15] = -0.75;
    fp_episode("FMAX", GROUP_FMAX, F32, MEMBERS_FMAX, maximum(F32, MEMBERS_FMAX));

    // Icarus drops the sign of a literal or negated zero, so -0 is made from its bits.
    // The zeros arrive as -0, +0, -0 to catch an equal compare that keeps either operand.
    minus_zero = $bitstoreal(64'h8000_0000_0000_0000);
    value[14]  = -3.0;
    value[12]  = minus_zero;
    value[7]   = 0.0;
    value[2]   = minus_zero;
    fp_episode("BMAX", GROUP_BMAX, BF16, MEMBERS_BMAX, maximum(BF16, MEMBERS_BMAX));

    value[1]  = 0.25;
    value[6]  = -100.0;
    value[11] = 1000.0;
    value[13] = 999.5;
    fp_episode("HMAX", GROUP_HMAX, F16, MEMBERS_HMAX, maximum(F16, MEMBERS_HMAX));

    if (irq !== 1'b0) error("fault interrupt raised");

    repeat (10) @(negedge clk);
    if (errors == 0) $display("gate: passed");
    else $display("gate: failed with %0d errors", errors);
    $finish;
  end

endmodule
