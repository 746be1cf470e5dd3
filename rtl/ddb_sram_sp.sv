`include "ddb_assert.svh"

module ddb_sram_sp #(
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned WIDTH  = 256,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              req_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    output logic [ WIDTH-1:0] rdata_o
);

`ifdef DDB_ASAP7
  if (DEPTH == 256 && WIDTH == 256) begin : g_macro_256
    fakeram7_256x256 u_macro (
        .clk    (clk_i),
        .ce_in  (req_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
    );
  end else if (DEPTH == 64 && WIDTH == 256) begin : g_macro_64
    fakeram7_64x256 u_macro (
        .clk    (clk_i),
        .ce_in  (req_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
    );
  end else begin : g_no_macro
    $error("ddb_sram_sp: no ASAP7 macro for this depth and width");
  end
`else
  logic [WIDTH-1:0] mem_q[DEPTH];
  logic [WIDTH-1:0] rdata_q;

  // behavioural array, read data registered like the macro
  always_ff @(posedge clk_i) begin
    if (req_i && we_i) begin
      mem_q[addr_i] <= wdata_i;
    end
    if (req_i && !we_i) begin
      rdata_q <= mem_q[addr_i];
    end
  end

  assign rdata_o = rdata_q;
`endif

  // the wrapper has no reset, so these checks are written out rather than through the macros
`ifndef SYNTHESIS
  a_known_request :
  assert property (@(posedge clk_i) !$isunknown(req_i))
  else $error("%m: a_known_request");
  a_address_in_range :
  assert property (@(posedge clk_i) req_i |-> (!$isunknown(addr_i) && (32'(addr_i) < DEPTH)))
  else $error("%m: a_address_in_range");
`endif

endmodule
