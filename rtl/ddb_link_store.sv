module ddb_link_store
  import ddb_pkg::*;
#(
    parameter  int unsigned             DEPTH      = REPLAY_DEPTH,
    parameter  int unsigned             LANES      = FLIT_BEATS - 1,
    // lanes that a read in the cycle after their write must already see
    parameter  logic        [LANES-1:0] FORWARD    = '0,
    // every lane is written from one received beat, carried in the low operand word
    parameter  bit                      BEAT_WRITE = 1'b0,
    localparam int unsigned             INDEX_W    = $clog2(DEPTH)
) (
    input  logic               clk_i,
    // disable iff in the assertion macros reads the reset as a plain signal
    /* verilator lint_off SYNCASYNCNET */
    input  logic               rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic [  LANES-1:0] wr_lane_i,
    input  logic [INDEX_W-1:0] wr_index_i,
    // a beat store takes only the low operand word
    /* verilator lint_off UNUSEDSIGNAL */
    input  msg_t               wr_msg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [  DEPTH-1:0] rd_row_i,
    output msg_t               rd_msg_o
);

  `include "ddb_assert.svh"

  localparam int unsigned LANE_LOW = 0;
  localparam int unsigned LANE_HIGH = 1;
  localparam int unsigned LANE_HEADER = 2;
  localparam int unsigned KIND_W = 2;

  // only sequenced flits are kept, so type bits 2 and 0 are enough
  typedef struct packed {
    logic [KIND_W-1:0]       kind;
    logic [FLIT_GROUP_W-1:0] group;
    logic                    sense;
    logic [EPOCH_W-1:0]      epoch;
    op_e                     op;
  } header_t;

  typedef struct packed {
    logic [PHY_W-1:0] low;
    logic [PHY_W-1:0] high;
    header_t          header;
  } slot_t;

  localparam int unsigned HEADER_W = $bits(header_t);
  localparam int unsigned STORED_W = $bits(slot_t);

  function automatic flit_type_e unpack_kind(logic [KIND_W-1:0] kind);
    return flit_type_e'({1'b0, kind[1], !kind[1], kind[0]});
  endfunction

  // write selects
  logic [DEPTH-1:0][LANES-1:0] write_d, write_q;
  logic [DEPTH-1:0][LANES-1:0] keep_q;

  always_comb begin
    for (int unsigned row = 0; row < DEPTH; row++) begin
      write_d[row] = (wr_index_i == INDEX_W'(row)) ? wr_lane_i : '0;
    end
  end

  // the selects are registered, and each has its own inverse flop, so that every stored bit
  // takes one and-or cell; the write lands one cycle after it is requested
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= '0;
      keep_q  <= '1;
    end else begin
      write_q <= write_d;
      keep_q  <= ~write_d;
    end
  end

  // write data
  slot_t data;

  if (BEAT_WRITE) begin : g_beat_data
    logic [PHY_W-1:0] beat_q;
    // sequence, ack and credit stay with the link
    /* verilator lint_off UNUSEDSIGNAL */
    flit_hdr_t header;
    /* verilator lint_on UNUSEDSIGNAL */

    always_ff @(posedge clk_i) begin
      beat_q <= wr_msg_i.operand[PHY_W-1:0];
    end

    assign header = flit_hdr_t'(beat_q);

    always_comb begin
      data.low = beat_q;
      data.high = beat_q;
      data.header.kind = {header.ftype[2], header.ftype[0]};
      data.header.group = header.group;
      data.header.sense = header.sense;
      data.header.epoch = header.epoch;
      data.header.op = header.op;
    end
  end else begin : g_msg_data
    slot_t data_q;

    always_ff @(posedge clk_i) begin
      data_q.low <= wr_msg_i.operand[PHY_W-1:0];
      data_q.high <= wr_msg_i.operand[DATA_W-1:PHY_W];
      data_q.header.kind <= {wr_msg_i.ftype[2], wr_msg_i.ftype[0]};
      data_q.header.group <= wr_msg_i.group;
      data_q.header.sense <= wr_msg_i.sense;
      data_q.header.epoch <= wr_msg_i.epoch;
      data_q.header.op <= wr_msg_i.op;
    end

    assign data = data_q;
  end

  // entries, data only, so no reset: every entry is written before it is read
  slot_t slot_q[DEPTH];

  always_ff @(posedge clk_i) begin
    for (int unsigned row = 0; row < DEPTH; row++) begin
      slot_q[row].low <= (slot_q[row].low & {PHY_W{keep_q[row][LANE_LOW]}}) |
          (data.low & {PHY_W{write_q[row][LANE_LOW]}});
      slot_q[row].high <= (slot_q[row].high & {PHY_W{keep_q[row][LANE_HIGH]}}) |
          (data.high & {PHY_W{write_q[row][LANE_HIGH]}});
      slot_q[row].header <= (slot_q[row].header & {HEADER_W{keep_q[row][LANE_HEADER]}}) |
          (data.header & {HEADER_W{write_q[row][LANE_HEADER]}});
    end
  end

  // read, with a one-hot row from the caller's registers so that the multiplexer stays and-or
  logic [LANES-1:0] forward;
  slot_t stored;
  slot_t read;

  always_comb begin
    stored  = '0;
    forward = '0;
    for (int unsigned row = 0; row < DEPTH; row++) begin
      stored  = stored | (slot_q[row] & {STORED_W{rd_row_i[row]}});
      forward = forward | (write_q[row] & {LANES{rd_row_i[row]}});
    end
    forward = forward & FORWARD;
  end

  always_comb begin
    read = stored;
    if (forward[LANE_LOW]) begin
      read.low = data.low;
    end
    if (forward[LANE_HIGH]) begin
      read.high = data.high;
    end
    if (forward[LANE_HEADER]) begin
      read.header = data.header;
    end
  end

  always_comb begin
    rd_msg_o = '0;
    rd_msg_o.operand = {read.high, read.low};
    rd_msg_o.ftype = unpack_kind(read.header.kind);
    rd_msg_o.group = read.header.group;
    rd_msg_o.sense = read.header.sense;
    rd_msg_o.epoch = read.header.epoch;
    rd_msg_o.op = read.header.op;
  end

  `DDB_ASSERT_KNOWN(store_write_lanes_known, wr_lane_i)
  `DDB_ASSERT(store_write_index_known, (|wr_lane_i) |-> !$isunknown(wr_index_i))
  `DDB_ASSERT(store_selects_paired, write_q == ~keep_q)
  `DDB_ASSERT(store_read_row_onehot, $onehot(rd_row_i))

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_check
    logic [DEPTH-1:0] lane_rows;
    for (genvar row = 0; row < DEPTH; row++) begin : g_row
      assign lane_rows[row] = write_q[row][lane];
    end
    `DDB_ASSERT(store_one_row_per_lane, $onehot0(lane_rows))
  end

endmodule
