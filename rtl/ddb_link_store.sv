module ddb_link_store
  import ddb_pkg::*;
#(
    parameter  int unsigned DEPTH   = REPLAY_DEPTH,
    parameter  int unsigned LANES   = FLIT_BEATS - 1,
    localparam int unsigned INDEX_W = $clog2(DEPTH)
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic [  LANES-1:0] wr_lane_i,
    input  logic [INDEX_W-1:0] wr_index_i,
    input  msg_t               wr_msg_i,
    input  logic [INDEX_W-1:0] rd_index_i,
    output msg_t               rd_msg_o
);

  `include "ddb_assert.svh"

  localparam int unsigned LANE_LOW = 0;
  localparam int unsigned LANE_HIGH = 1;
  localparam int unsigned LANE_HEADER = 2;

  msg_t entry_q[DEPTH];

  // data only, so no reset: every entry is written before it is read
  always_ff @(posedge clk_i) begin
    for (int unsigned index = 0; index < DEPTH; index++) begin
      if (wr_index_i == INDEX_W'(index)) begin
        if (wr_lane_i[LANE_LOW]) begin
          entry_q[index].operand[PHY_W-1:0] <= wr_msg_i.operand[PHY_W-1:0];
        end
        if (wr_lane_i[LANE_HIGH]) begin
          entry_q[index].operand[DATA_W-1:PHY_W] <= wr_msg_i.operand[DATA_W-1:PHY_W];
        end
        if (wr_lane_i[LANE_HEADER]) begin
          entry_q[index].ftype <= wr_msg_i.ftype;
          entry_q[index].group <= wr_msg_i.group;
          entry_q[index].sense <= wr_msg_i.sense;
          entry_q[index].epoch <= wr_msg_i.epoch;
          entry_q[index].op <= wr_msg_i.op;
        end
      end
    end
  end

  assign rd_msg_o = entry_q[rd_index_i];

  `DDB_ASSERT_KNOWN(store_write_lanes_known, wr_lane_i)
  `DDB_ASSERT(store_write_index_known, (|wr_lane_i) |-> !$isunknown(wr_index_i))

endmodule
