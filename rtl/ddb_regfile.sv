`include "ddb_assert.svh"

module ddb_regfile #(
    parameter  int unsigned DEPTH  = 128,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic clk_i,
    // the assertion macros sample the reset synchronously in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input  logic              re_i,
    input  logic [ADDR_W-1:0] raddr_i,
    output logic [ WIDTH-1:0] rdata_o,

    input logic              we_i,
    input logic [ADDR_W-1:0] waddr_i,
    input logic [ WIDTH-1:0] wdata_i
);

  // arrays above this size map to a macro in the ASAP7 flow
  localparam int unsigned FLOP_BITS_MAX = 4096;

  if (DEPTH * WIDTH > FLOP_BITS_MAX) begin : g_macro
`ifdef DDB_ASAP7
    if (DEPTH == 128 && WIDTH == 64) begin : g_128x64
      fakeregfile_128x64 u_macro (
          .rclk     (clk_i),
          .wclk     (clk_i),
          .ren_in   (re_i),
          .raddr_in (raddr_i),
          .rdata_out(rdata_o),
          .wen_in   (we_i),
          .waddr_in (waddr_i),
          .wdata_in (wdata_i),
          .wmask_in ({WIDTH{1'b1}})
      );
    end else begin : g_no_macro
      $error("ddb_regfile: no ASAP7 register file for this depth and width");
    end
`else
    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    // behavioural array; a read of the row being written is undefined on the macro and forwarded above it
    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem_q[waddr_i] <= wdata_i;
      end
      if (re_i) begin
        rdata_q <= mem_q[raddr_i];
      end
    end

    assign rdata_o = rdata_q;
`endif
  end else begin : g_flops
    logic [DEPTH-1:0] row_clk;
    logic [DEPTH-1:0][WIDTH-1:0] rows;
    logic [WIDTH-1:0] rdata_q;

    // one gated clock per row instead of a write-enable multiplexer per bit
    for (genvar row = 0; row < DEPTH; row++) begin : g_row
      ddb_clock_gate u_gate (
          .clk_i    (clk_i),
          .en_i     (we_i && (waddr_i == ADDR_W'(row))),
          .test_en_i(1'b0),
          .clk_o    (row_clk[row])
      );

      logic [WIDTH-1:0] data_q;

      always_ff @(posedge row_clk[row]) begin
        data_q <= wdata_i;
      end

      assign rows[row] = data_q;
    end

    // read data registered like the macro
    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rdata_q <= rows[raddr_i];
      end
    end

    assign rdata_o = rdata_q;
  end

  `DDB_ASSERT_KNOWN(a_known_enable, {re_i, we_i})
  `DDB_ASSERT(a_read_range, re_i |-> !$isunknown(raddr_i) && (32'(raddr_i) < DEPTH))
  `DDB_ASSERT(a_write_range, we_i |-> !$isunknown(waddr_i) && (32'(waddr_i) < DEPTH))

endmodule
