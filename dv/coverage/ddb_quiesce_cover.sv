module ddb_quiesce_cover
  import ddb_pkg::*;
(
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   cfg_awvalid_i,
    input logic                   cfg_awready_i,
    input logic [LITE_ADDR_W-1:0] cfg_awaddr_i,
    input logic                   cfg_wvalid_i,
    input logic                   cfg_wready_i,
    input logic [LITE_DATA_W-1:0] cfg_wdata_i,
    input logic                   cfg_bvalid_i,
    input logic                   cfg_bready_i,
    input logic [            1:0] cfg_bresp_i,
    input logic                   cfg_arvalid_i,
    input logic                   cfg_arready_i,
    input logic [LITE_ADDR_W-1:0] cfg_araddr_i,
    input logic                   cfg_rvalid_i,
    input logic                   cfg_rready_i,
    input logic [LITE_DATA_W-1:0] cfg_rdata_i
);

  `include "ddb_assert.svh"

  // The slave serves one write and one read at a time, and the testbench master starts the next only
  // after the response, so one address register per channel is enough.
  logic [LITE_ADDR_W-1:0] write_addr_q;
  logic [LITE_DATA_W-1:0] write_data_q;
  logic [LITE_ADDR_W-1:0] read_addr_q;
  logic                   places_full_q;
  logic                   quiesce_write;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_addr_q  <= '0;
      write_data_q  <= '0;
      read_addr_q   <= '0;
      places_full_q <= 1'b0;
    end else begin
      if (cfg_awvalid_i && cfg_awready_i) write_addr_q <= cfg_awaddr_i;
      if (cfg_wvalid_i && cfg_wready_i) write_data_q <= cfg_wdata_i;
      if (cfg_arvalid_i && cfg_arready_i) read_addr_q <= cfg_araddr_i;
      if (cfg_rvalid_i && cfg_rready_i && read_addr_q == REG_STATUS)
        places_full_q <= cfg_rdata_i[4];
    end
  end

  assign quiesce_write = (write_addr_q == REG_GCMD) && (write_data_q[11:8] == 4'(CMD_QUIESCE));

  // a quiesce refused after the last REG_STATUS read showed four in progress
  `DDB_COVER(
      c_quiesce_places_full,
      cfg_bvalid_i && cfg_bready_i && cfg_bresp_i == AXI_SLVERR && quiesce_write && places_full_q)

endmodule
