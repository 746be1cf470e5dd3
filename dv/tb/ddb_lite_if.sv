interface ddb_lite_if (
  input logic clk_i,
  input logic rst_ni
);
  import ddb_pkg::*;

  logic                   awvalid;
  logic                   awready;
  logic [LITE_ADDR_W-1:0] awaddr;
  logic                   wvalid;
  logic                   wready;
  logic [LITE_DATA_W-1:0] wdata;
  logic [3:0]             wstrb;
  logic                   bvalid;
  logic                   bready;
  logic [1:0]             bresp;
  logic                   arvalid;
  logic                   arready;
  logic [LITE_ADDR_W-1:0] araddr;
  logic                   rvalid;
  logic                   rready;
  logic [LITE_DATA_W-1:0] rdata;
  logic [1:0]             rresp;
  logic                   irq;

  // checked from the first clock edge in reset, because flops start at random values
  logic [1:0] settle_q;
  logic       reset_seen_q = 1'b0;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) settle_q <= '0;
    else if (settle_q != 2'd3) settle_q <= settle_q + 2'd1;
  end
  always @(posedge clk_i) if (!rst_ni) reset_seen_q <= 1'b1;

  ddb_lite_b_stable : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                       bvalid && !bready |=> bvalid && $stable(bresp))
    else $error("configuration B changed before its handshake");
  ddb_lite_r_stable : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                       rvalid && !rready |=> rvalid && $stable({rdata, rresp}))
    else $error("configuration R changed before its handshake");
  ddb_lite_quiet_in_reset : assert property (@(posedge clk_i) reset_seen_q && settle_q < 2'd2 |-> !awready && !wready && !arready &&
                                             !bvalid && !rvalid && !irq)
    else $error("configuration slave active in reset: awready %b wready %b arready %b bvalid %b rvalid %b irq %b", awready, wready,
                arready, bvalid, rvalid, irq);
endinterface
