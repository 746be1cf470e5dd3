module ddb_tb_hub (
  input  logic                                clk_i,
  input  logic                                rst_ni,
  output logic [ddb_pkg::NUM_PORTS-1:0][31:0] phy_tx_data_o,
  output logic [ddb_pkg::NUM_PORTS-1:0]       phy_tx_valid_o,
  input  logic [ddb_pkg::NUM_PORTS-1:0]       phy_tx_ready_i,
  input  logic [ddb_pkg::NUM_PORTS-1:0][31:0] phy_rx_data_i,
  input  logic [ddb_pkg::NUM_PORTS-1:0]       phy_rx_valid_i,
  input  logic [ddb_pkg::NUM_PORTS-1:0]       phy_link_up_i
);
  import ddb_pkg::*;

  ddb_axi_if axi (
    .clk_i (clk_i),
    .rst_ni(rst_ni)
  );

  ddb_lite_if lite (
    .clk_i (clk_i),
    .rst_ni(rst_ni)
  );

  ddb_hub u_hub (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .s_axi_awvalid_i  (axi.awvalid),
    .s_axi_awready_o  (axi.awready),
    .s_axi_awid_i     (axi.awid),
    .s_axi_awaddr_i   (axi.awaddr),
    .s_axi_awlen_i    (axi.awlen),
    .s_axi_awsize_i   (axi.awsize),
    .s_axi_awburst_i  (axi.awburst),
    .s_axi_awuser_i   (axi.awuser),
    .s_axi_wvalid_i   (axi.wvalid),
    .s_axi_wready_o   (axi.wready),
    .s_axi_wdata_i    (axi.wdata),
    .s_axi_wstrb_i    (axi.wstrb),
    .s_axi_wlast_i    (axi.wlast),
    .s_axi_bvalid_o   (axi.bvalid),
    .s_axi_bready_i   (axi.bready),
    .s_axi_bid_o      (axi.bid),
    .s_axi_bresp_o    (axi.bresp),
    .s_axi_arvalid_i  (axi.arvalid),
    .s_axi_arready_o  (axi.arready),
    .s_axi_arid_i     (axi.arid),
    .s_axi_araddr_i   (axi.araddr),
    .s_axi_arlen_i    (axi.arlen),
    .s_axi_arsize_i   (axi.arsize),
    .s_axi_arburst_i  (axi.arburst),
    .s_axi_aruser_i   (axi.aruser),
    .s_axi_rvalid_o   (axi.rvalid),
    .s_axi_rready_i   (axi.rready),
    .s_axi_rid_o      (axi.rid),
    .s_axi_rdata_o    (axi.rdata),
    .s_axi_rresp_o    (axi.rresp),
    .s_axi_rlast_o    (axi.rlast),
    .cfg_awvalid_i    (lite.awvalid),
    .cfg_awready_o    (lite.awready),
    .cfg_awaddr_i     (lite.awaddr),
    .cfg_wvalid_i     (lite.wvalid),
    .cfg_wready_o     (lite.wready),
    .cfg_wdata_i      (lite.wdata),
    .cfg_wstrb_i      (lite.wstrb),
    .cfg_bvalid_o     (lite.bvalid),
    .cfg_bready_i     (lite.bready),
    .cfg_bresp_o      (lite.bresp),
    .cfg_arvalid_i    (lite.arvalid),
    .cfg_arready_o    (lite.arready),
    .cfg_araddr_i     (lite.araddr),
    .cfg_rvalid_o     (lite.rvalid),
    .cfg_rready_i     (lite.rready),
    .cfg_rdata_o      (lite.rdata),
    .cfg_rresp_o      (lite.rresp),
    .wake_o           (axi.wake),
    .irq_o            (lite.irq),
    .phy_tx_data_o    (phy_tx_data_o),
    .phy_tx_valid_o   (phy_tx_valid_o),
    .phy_tx_ready_i   (phy_tx_ready_i),
    .phy_rx_data_i    (phy_rx_data_i),
    .phy_rx_valid_i   (phy_rx_valid_i),
    .phy_link_up_i    (phy_link_up_i)
  );

endmodule
