`include "ddb_assert.svh"

module ddb_result_table
  import ddb_pkg::*;
(
    input logic clk_i,
    // the assertion macros sample the reset synchronously in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // fold rows, one per member slot
    input  logic                fold_rd_valid_i,
    output logic                fold_rd_ready_o,
    input  logic [MEMBER_W-1:0] fold_rd_member_i,
    input  logic                fold_wr_valid_i,
    output logic                fold_wr_ready_o,
    input  logic [MEMBER_W-1:0] fold_wr_member_i,
    input  logic [  DATA_W-1:0] fold_wr_data_i,

    // result rows
    input  logic                res_rd_valid_i,
    output logic                res_rd_ready_o,
    input  logic [MEMBER_W-1:0] res_rd_row_i,
    input  logic                res_wr_valid_i,
    output logic                res_wr_ready_o,
    input  logic [MEMBER_W-1:0] res_wr_row_i,
    input  logic [  DATA_W-1:0] res_wr_data_i,

    // data of the read granted in the previous cycle
    output logic [DATA_W-1:0] rd_data_o
);

  localparam int unsigned ROW_W = $clog2(TABLE_ROWS);
  localparam int unsigned WAIT_W = $clog2(TABLE_WAIT_MAX + 1);

  // result rows first, then fold rows
  function automatic logic [ROW_W-1:0] fold_row(logic [MEMBER_W-1:0] member);
    fold_row = ROW_W'(NUM_MEMBERS) + ROW_W'(member);
  endfunction

  // port arbitration
  // The fold goes first because it is on the latency path. A result access refused for
  // TABLE_WAIT_MAX cycles in a row takes the port on the next cycle, so neither side waits long.
  logic [WAIT_W-1:0] rd_wait_q;
  logic [WAIT_W-1:0] wr_wait_q;
  logic rd_turn;
  logic wr_turn;

  assign rd_turn = 32'(rd_wait_q) == TABLE_WAIT_MAX;
  assign wr_turn = 32'(wr_wait_q) == TABLE_WAIT_MAX;
  assign res_rd_ready_o = !fold_rd_valid_i || rd_turn;
  assign fold_rd_ready_o = !(res_rd_valid_i && rd_turn);
  assign res_wr_ready_o = !fold_wr_valid_i || wr_turn;
  assign fold_wr_ready_o = !(res_wr_valid_i && wr_turn);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_wait_q <= '0;
      wr_wait_q <= '0;
    end else begin
      rd_wait_q <= (res_rd_valid_i && !res_rd_ready_o) ? rd_wait_q + 1'b1 : '0;
      wr_wait_q <= (res_wr_valid_i && !res_wr_ready_o) ? wr_wait_q + 1'b1 : '0;
    end
  end

  // table ports
  logic fold_rd_fire;
  logic res_rd_fire;
  logic fold_wr_fire;
  logic res_wr_fire;
  logic re;
  logic we;
  logic [ROW_W-1:0] raddr;
  logic [ROW_W-1:0] waddr;
  logic [DATA_W-1:0] wdata;
  logic [DATA_W-1:0] rdata;

  assign fold_rd_fire = fold_rd_valid_i && fold_rd_ready_o;
  assign res_rd_fire = res_rd_valid_i && res_rd_ready_o;
  assign fold_wr_fire = fold_wr_valid_i && fold_wr_ready_o;
  assign res_wr_fire = res_wr_valid_i && res_wr_ready_o;
  assign re = fold_rd_fire || res_rd_fire;
  assign we = fold_wr_fire || res_wr_fire;
  assign raddr = fold_rd_fire ? fold_row(fold_rd_member_i) : ROW_W'(res_rd_row_i);
  assign waddr = fold_wr_fire ? fold_row(fold_wr_member_i) : ROW_W'(res_wr_row_i);
  assign wdata = fold_wr_fire ? fold_wr_data_i : res_wr_data_i;

  ddb_regfile #(
      .DEPTH(TABLE_ROWS),
      .WIDTH(DATA_W)
  ) u_table (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (re),
      .raddr_i(raddr),
      .rdata_o(rdata),
      .we_i   (we),
      .waddr_i(waddr),
      .wdata_i(wdata)
  );

  // a read of the row written in the same cycle returns the new value
  logic forward_q;
  logic [DATA_W-1:0] forward_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      forward_q <= 1'b0;
    end else begin
      forward_q <= re && we && (raddr == waddr);
    end
  end

  always_ff @(posedge clk_i) begin
    if (re && we) begin
      forward_data_q <= wdata;
    end
  end

  assign rd_data_o = forward_q ? forward_data_q : rdata;

  `DDB_ASSERT(a_one_read, !(fold_rd_fire && res_rd_fire))
  `DDB_ASSERT(a_one_write, !(fold_wr_fire && res_wr_fire))
  `DDB_ASSERT(a_read_wait_bound, 32'(rd_wait_q) <= TABLE_WAIT_MAX)
  `DDB_ASSERT(a_write_wait_bound, 32'(wr_wait_q) <= TABLE_WAIT_MAX)
  `DDB_ASSERT(a_fold_read_range, fold_rd_valid_i |-> 32'(fold_rd_member_i) < NUM_MEMBERS)
  `DDB_ASSERT(a_fold_write_range, fold_wr_valid_i |-> 32'(fold_wr_member_i) < NUM_MEMBERS)
  `DDB_ASSERT(a_res_read_range, res_rd_valid_i |-> 32'(res_rd_row_i) < NUM_MEMBERS)
  `DDB_ASSERT(a_res_write_range, res_wr_valid_i |-> 32'(res_wr_row_i) < NUM_MEMBERS)
  `DDB_ASSERT_KNOWN(a_known_request, {fold_rd_valid_i, fold_wr_valid_i, res_rd_valid_i,
                                      res_wr_valid_i})

endmodule
