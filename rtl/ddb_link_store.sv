module ddb_link_store
  import ddb_pkg::*;
#(
    parameter  int unsigned DEPTH      = REPLAY_DEPTH,
    parameter  int unsigned LANES      = FLIT_BEATS - 1,
    // one gate per lane of a row, for lanes written one received beat at a time
    parameter  bit          BEAT_WRITE = 1'b0,
    localparam int unsigned INDEX_W    = $clog2(DEPTH)
) (
    input  logic               clk_i,
    // disable iff in the assertion macros reads the reset as a plain signal
    /* verilator lint_off SYNCASYNCNET */
    input  logic               rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic [  LANES-1:0] wr_lane_i,
    input  logic [INDEX_W-1:0] wr_index_i,
    input  msg_t               wr_msg_i,
    input  logic [  DEPTH-1:0] rd_row_i,
    output msg_t               rd_msg_o
);

  `include "ddb_assert.svh"

  localparam int unsigned LANE_HEADER = FLIT_HEADER_BEAT;
  localparam int unsigned LANE_MID = FLIT_MID_BEAT;
  localparam int unsigned LANE_TAIL = FLIT_TAIL_BEAT;
  localparam int unsigned KIND_W = 2;
  localparam int unsigned GATES = BEAT_WRITE ? LANES : 1;

  // type bits 2 and 0 tell ARRIVE, RELEASE and ABORT apart, and of the operator only the fold
  // format is kept
  typedef struct packed {
    logic [KIND_W-1:0]       kind;
    fold_fmt_e               fmt;
    logic [FLIT_GROUP_W-1:0] group;
    logic                    sense;
    logic [EPOCH_W-1:0]      epoch;
  } header_t;

  typedef struct packed {
    header_t                      header;
    logic [FLIT_OPERAND_LO_W-1:0] low;
  } head_lane_t;

  typedef struct packed {
    logic [FLIT_OPERAND_HI_W-1:0]  high;
    logic [FLIT_OPERAND_MID_W-1:0] mid;
    head_lane_t                    head;
  } slot_t;

  localparam int unsigned STORED_W = $bits(slot_t);

  function automatic flit_type_e unpack_kind(logic [KIND_W-1:0] kind);
    return flit_type_e'({1'b0, kind[1], !kind[1], kind[0]});
  endfunction

  // write data
  slot_t data;

  always_comb begin
    {data.high, data.mid, data.head.low} = wr_msg_i.operand;
    data.head.header.kind = {wr_msg_i.ftype[2], wr_msg_i.ftype[0]};
    data.head.header.fmt = op_fold_fmt(wr_msg_i.op);
    data.head.header.group = wr_msg_i.group;
    data.head.header.sense = wr_msg_i.sense;
    data.head.header.epoch = wr_msg_i.epoch;
  end

  // gate enables
  logic [DEPTH-1:0][GATES-1:0] enable;

  always_comb begin
    for (int unsigned row = 0; row < DEPTH; row++) begin
      if (BEAT_WRITE) begin
        enable[row] = (wr_index_i == INDEX_W'(row)) ? GATES'(wr_lane_i) : '0;
      end else begin
        enable[row] = GATES'((wr_index_i == INDEX_W'(row)) && (|wr_lane_i));
      end
    end
  end

  // rows hold data only and have no reset, because an entry is always written before it is read
  slot_t [DEPTH-1:0] rows;

  for (genvar row = 0; row < DEPTH; row++) begin : g_row
    logic [GATES-1:0] row_clk;

    for (genvar gate = 0; gate < GATES; gate++) begin : g_gate
      ddb_clock_gate u_gate (
          .clk_i    (clk_i),
          .en_i     (enable[row][gate]),
          .test_en_i(1'b0),
          .clk_o    (row_clk[gate])
      );
    end

    if (BEAT_WRITE) begin : g_lanes
      head_lane_t head_q;
      logic [FLIT_OPERAND_MID_W-1:0] mid_q;
      logic [FLIT_OPERAND_HI_W-1:0] high_q;

      always_ff @(posedge row_clk[LANE_HEADER]) begin
        head_q <= data.head;
      end

      always_ff @(posedge row_clk[LANE_MID]) begin
        mid_q <= data.mid;
      end

      always_ff @(posedge row_clk[LANE_TAIL]) begin
        high_q <= data.high;
      end

      assign rows[row] = '{high: high_q, mid: mid_q, head: head_q};
    end else begin : g_whole
      slot_t slot_q;

      always_ff @(posedge row_clk[0]) begin
        slot_q <= data;
      end

      assign rows[row] = slot_q;
    end
  end

  // read through and-or cells, with a one-hot row from the caller's registers
  slot_t read;

  always_comb begin
    read = '0;
    for (int unsigned row = 0; row < DEPTH; row++) begin
      read = read | (rows[row] & {STORED_W{rd_row_i[row]}});
    end
  end

  always_comb begin
    rd_msg_o = '0;
    rd_msg_o.operand = {read.high, read.mid, read.head.low};
    rd_msg_o.ftype = unpack_kind(read.head.header.kind);
    rd_msg_o.op = fold_op(read.head.header.fmt);
    rd_msg_o.group = read.head.header.group;
    rd_msg_o.sense = read.head.header.sense;
    rd_msg_o.epoch = read.head.header.epoch;
  end

  `DDB_ASSERT_KNOWN(store_write_lanes_known, wr_lane_i)
  `DDB_ASSERT(store_write_index_known, (|wr_lane_i) |-> !$isunknown(wr_index_i))
  `DDB_ASSERT(store_read_row_onehot, $onehot(rd_row_i))

  if (BEAT_WRITE) begin : g_beat_check
    `DDB_ASSERT(store_beat_writes, $onehot0(wr_lane_i))
  end else begin : g_whole_check
    `DDB_ASSERT(store_whole_writes, (wr_lane_i == '0) || (&wr_lane_i))
    `DDB_ASSERT(
        store_write_kind,
        wr_lane_i[LANE_HEADER] |-> (wr_msg_i.ftype inside {FLIT_ARRIVE, FLIT_RELEASE, FLIT_ABORT}))
  end

endmodule
