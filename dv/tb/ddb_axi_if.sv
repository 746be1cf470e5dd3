interface ddb_axi_if (
  input logic clk_i,
  input logic rst_ni
);
  import ddb_pkg::*;

  logic                   awvalid;
  logic                   awready;
  logic [AXI_ID_W-1:0]    awid;
  logic [AXI_ADDR_W-1:0]  awaddr;
  logic [7:0]             awlen;
  logic [2:0]             awsize;
  logic [1:0]             awburst;
  logic [AXI_USER_W-1:0]  awuser;
  logic                   wvalid;
  logic                   wready;
  logic [AXI_DATA_W-1:0]  wdata;
  logic [AXI_STRB_W-1:0]  wstrb;
  logic                   wlast;
  logic                   bvalid;
  logic                   bready;
  logic [AXI_ID_W-1:0]    bid;
  logic [1:0]             bresp;
  logic                   arvalid;
  logic                   arready;
  logic [AXI_ID_W-1:0]    arid;
  logic [AXI_ADDR_W-1:0]  araddr;
  logic [7:0]             arlen;
  logic [2:0]             arsize;
  logic [1:0]             arburst;
  logic [AXI_USER_W-1:0]  aruser;
  logic                   rvalid;
  logic                   rready;
  logic [AXI_ID_W-1:0]    rid;
  logic [AXI_DATA_W-1:0]  rdata;
  logic [1:0]             rresp;
  logic                   rlast;
  logic [NUM_MEMBERS-1:0] wake;

  // checked from the first clock edge in reset, because flops start at random values
  logic [1:0] settle_q;
  logic       reset_seen_q = 1'b0;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) settle_q <= '0;
    else if (settle_q != 2'd3) settle_q <= settle_q + 2'd1;
  end
  always @(posedge clk_i) if (!rst_ni) reset_seen_q <= 1'b1;

  // slave side rules the testbench relies on
  ddb_axi_b_stable : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                      bvalid && !bready |=> bvalid && $stable(bid) && $stable(bresp))
    else $error("B changed before its handshake");
  ddb_axi_r_stable : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                      rvalid && !rready |=> rvalid && $stable({rid, rdata, rresp, rlast}))
    else $error("R changed before its handshake");
  ddb_axi_quiet_in_reset : assert property (@(posedge clk_i) reset_seen_q && settle_q < 2'd2 |-> !awready && !wready && !arready &&
                                            !bvalid && !rvalid && wake == '0)
    else $error("AXI4 slave active in reset: awready %b wready %b arready %b bvalid %b rvalid %b wake %h", awready, wready,
                arready, bvalid, rvalid, wake);
endinterface
