`include "ddb_assert.svh"

module ddb_arrival_port
  import ddb_pkg::*;
#(
    localparam int unsigned AXI_LEN_W   = 8,
    localparam int unsigned AXI_SIZE_W  = 3,
    localparam int unsigned AXI_BURST_W = 2,
    localparam int unsigned AXI_RESP_W  = 2
) (
    input logic clk_i,
    // the assertion macros sample the reset synchronously in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // write address
    input  logic                   s_axi_awvalid_i,
    output logic                   s_axi_awready_o,
    input  logic [   AXI_ID_W-1:0] s_axi_awid_i,
    input  logic [ AXI_ADDR_W-1:0] s_axi_awaddr_i,
    input  logic [  AXI_LEN_W-1:0] s_axi_awlen_i,
    input  logic [ AXI_SIZE_W-1:0] s_axi_awsize_i,
    input  logic [AXI_BURST_W-1:0] s_axi_awburst_i,
    input  logic [ AXI_USER_W-1:0] s_axi_awuser_i,

    // write data
    input  logic                  s_axi_wvalid_i,
    output logic                  s_axi_wready_o,
    input  logic [AXI_DATA_W-1:0] s_axi_wdata_i,
    input  logic [AXI_STRB_W-1:0] s_axi_wstrb_i,
    input  logic                  s_axi_wlast_i,

    // write response
    output logic                  s_axi_bvalid_o,
    input  logic                  s_axi_bready_i,
    output logic [  AXI_ID_W-1:0] s_axi_bid_o,
    output logic [AXI_RESP_W-1:0] s_axi_bresp_o,

    // read address
    input  logic                   s_axi_arvalid_i,
    output logic                   s_axi_arready_o,
    input  logic [   AXI_ID_W-1:0] s_axi_arid_i,
    input  logic [ AXI_ADDR_W-1:0] s_axi_araddr_i,
    input  logic [  AXI_LEN_W-1:0] s_axi_arlen_i,
    input  logic [ AXI_SIZE_W-1:0] s_axi_arsize_i,
    input  logic [AXI_BURST_W-1:0] s_axi_arburst_i,
    input  logic [ AXI_USER_W-1:0] s_axi_aruser_i,

    // read data
    output logic                  s_axi_rvalid_o,
    input  logic                  s_axi_rready_i,
    output logic [  AXI_ID_W-1:0] s_axi_rid_o,
    output logic [AXI_DATA_W-1:0] s_axi_rdata_o,
    output logic [AXI_RESP_W-1:0] s_axi_rresp_o,
    output logic                  s_axi_rlast_o,

    output logic [NUM_MEMBERS-1:0] wake_o,

    // arrivals to the scheduler
    output logic   ev_valid_o,
    output event_t ev_o,
    input  logic   ev_pop_i,

    // engine decisions and abort marks
    input logic                        dec_valid_i,
    input arr_decision_t               dec_i,
    input logic                        mark_valid_i,
    input logic          [GROUP_W-1:0] mark_group_i,

    // episode results from the fan-out
    input  logic            rel_valid_i,
    output logic            rel_ready_o,
    input  member_release_t rel_i,
    output logic [NUM_MEMBERS-1:0] rel_members_o,

    // result rows of the result and fold table
    output logic                    res_rd_valid_o,
    input  logic                    res_rd_ready_i,
    output logic [RESULT_ROW_W-1:0] res_rd_row_o,
    input  logic [      DATA_W-1:0] table_rd_data_i,
    output logic                    res_wr_valid_o,
    input  logic                    res_wr_ready_i,
    output logic [RESULT_ROW_W-1:0] res_wr_row_o
);

  localparam int unsigned BEAT_SIZE = $clog2(AXI_STRB_W);
  localparam logic [AXI_BURST_W-1:0] BURST_FIXED = 2'b00;
  localparam logic [AXI_BURST_W-1:0] BURST_INCR = 2'b01;
  localparam int unsigned WINDOW_W = FLIT_GROUP_W + BEAT_SIZE;
  localparam int unsigned PTR_W = ARR_TAG_W + 1;
  localparam int unsigned QUEUE_W = $clog2(ARR_WAITING_MAX + 1);
  localparam int unsigned READ_DEPTH = 2;
  localparam int unsigned READ_COUNT_W = $clog2(READ_DEPTH + 1);
  localparam int unsigned REQ_DEPTH = 2;
  localparam int unsigned REQ_COUNT_W = $clog2(REQ_DEPTH + 1);

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic                arrival;
    logic                waiting;
    logic [GROUP_W-1:0]  group;
    logic [MEMBER_W-1:0] member;
    logic [TENANT_W-1:0] tenant;
  } write_slot_t;

  typedef struct packed {
    logic [GROUP_W-1:0] group;
    arrival_t           arrival;
  } queued_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_DATA_W-1:0] data;
    logic                  error;
    logic                  last;
  } read_beat_t;

  typedef enum logic [1:0] {
    READ_RESULT = 2'd0,
    READ_STATUS = 2'd1,
    READ_ERROR  = 2'd2
  } read_kind_e;

  typedef struct packed {
    logic [AXI_ID_W-1:0]  id;
    read_kind_e           kind;
    logic [MEMBER_W-1:0]  member;
    logic [AXI_LEN_W-1:0] len;
  } read_req_t;

  typedef struct packed {
    logic                valid;
    logic [AXI_ID_W-1:0] id;
    read_kind_e          kind;
    logic [MEMBER_W-1:0] member;
    logic                clear;
    logic                row_valid;
    member_status_t      status;
    logic                last;
  } read_sample_t;

  // ports stay closed until the first cycle after reset
  logic live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // member state
  logic park_valid;
  logic park_busy;
  member_view_t read_view;

  write_slot_t [ARR_OUTSTANDING-1:0] slots;
  logic [ARR_OUTSTANDING-1:0] done_d;
  logic [ARR_OUTSTANDING-1:0] done_q;
  logic [ARR_OUTSTANDING-1:0] error_d;
  logic [ARR_OUTSTANDING-1:0] error_q;
  logic [PTR_W-1:0] aw_ptr_q;
  logic [PTR_W-1:0] w_ptr_q;
  logic [PTR_W-1:0] b_ptr_q;
  logic [ARR_TAG_W-1:0] aw_index;
  logic [ARR_TAG_W-1:0] w_index;
  logic [ARR_TAG_W-1:0] b_index;
  logic [PTR_W-1:0] slots_used;
  logic [PTR_W-1:0] outstanding;

  queued_t [ARR_WAITING_MAX-1:0] queue_d;
  queued_t [ARR_WAITING_MAX-1:0] queue_q;
  logic [QUEUE_W-1:0] queue_count_d;
  logic [QUEUE_W-1:0] queue_count_q;
  logic [QUEUE_W-1:0] queue_level;
  queued_t queue_entry;

  assign aw_index = aw_ptr_q[ARR_TAG_W-1:0];
  assign w_index = w_ptr_q[ARR_TAG_W-1:0];
  assign b_index = b_ptr_q[ARR_TAG_W-1:0];
  assign slots_used = aw_ptr_q - b_ptr_q;

  // write address decode
  axi_user_t aw_user;
  logic aw_fire;
  logic aw_window;
  logic aw_wait_window;
  logic [FLIT_GROUP_W-1:0] aw_group;
  logic aw_arrival;
  write_slot_t aw_slot;

  assign aw_user = axi_user_t'(s_axi_awuser_i);
  assign aw_wait_window = s_axi_awaddr_i[AXI_ADDR_W-1:WINDOW_W] == ADDR_WAIT[AXI_ADDR_W-1:WINDOW_W];
  assign aw_window = aw_wait_window ||
      (s_axi_awaddr_i[AXI_ADDR_W-1:WINDOW_W] == ADDR_ARRIVE[AXI_ADDR_W-1:WINDOW_W]);
  assign aw_group = s_axi_awaddr_i[WINDOW_W-1:BEAT_SIZE];
  assign aw_arrival = aw_window && (s_axi_awaddr_i[BEAT_SIZE-1:0] == '0) &&
      (32'(aw_group) < NUM_GROUPS) && (32'(aw_user.member) < NUM_MEMBERS) &&
      (s_axi_awlen_i == '0) && (32'(s_axi_awsize_i) == BEAT_SIZE) &&
      ((s_axi_awburst_i == BURST_INCR) || (s_axi_awburst_i == BURST_FIXED));

  always_comb begin
    aw_slot = '0;
    aw_slot.id = s_axi_awid_i;
    aw_slot.arrival = aw_arrival;
    aw_slot.waiting = aw_wait_window;
    aw_slot.group = GROUP_W'(aw_group);
    aw_slot.member = MEMBER_W'(aw_user.member);
    aw_slot.tenant = aw_user.tenant;
  end

  assign outstanding = slots_used + PTR_W'(s_axi_bvalid_o);
  assign s_axi_awready_o = live_q && (32'(outstanding) < ARR_OUTSTANDING);
  assign aw_fire = s_axi_awvalid_i && s_axi_awready_o;

  // write data
  write_slot_t w_slot;
  logic w_fire;
  logic w_end;
  logic w_busy;
  logic w_accept;

  assign w_slot = slots[w_index];
  assign s_axi_wready_o = live_q && (w_ptr_q != aw_ptr_q) && (32'(queue_count_q) < ARR_WAITING_MAX);
  assign w_fire = s_axi_wvalid_i && s_axi_wready_o;
  assign w_end = w_fire && s_axi_wlast_i;
  assign w_busy = park_busy;
  assign w_accept = w_end && w_slot.arrival && (&s_axi_wstrb_i) && !w_busy;
  assign park_valid = w_accept;

  // response slots in write order
  always_comb begin
    done_d  = done_q;
    error_d = error_q;

    if (w_end) begin
      done_d[w_index]  = !w_accept;
      error_d[w_index] = !w_accept;
    end

    if (dec_valid_i) begin
      done_d[dec_i.tag]  = 1'b1;
      error_d[dec_i.tag] = !dec_i.counted;
    end
  end

  // write slots, one gated clock per slot
  for (genvar i = 0; i < ARR_OUTSTANDING; i++) begin : g_slot
    logic slot_clk;
    write_slot_t slot_q;

    ddb_clock_gate u_gate (
        .clk_i    (clk_i),
        .en_i     (aw_fire && (aw_index == ARR_TAG_W'(i))),
        .test_en_i(1'b0),
        .clk_o    (slot_clk)
    );

    always_ff @(posedge slot_clk) begin
      slot_q <= aw_slot;
    end

    assign slots[i] = slot_q;
  end

  // write response
  logic b_load;
  logic b_valid_q;
  logic [AXI_ID_W-1:0] b_id_q;
  logic b_error_q;

  assign b_load = (b_ptr_q != w_ptr_q) && done_q[b_index] && (!b_valid_q || s_axi_bready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_ptr_q <= '0;
      w_ptr_q <= '0;
      b_ptr_q <= '0;
      done_q <= '0;
      error_q <= '0;
      b_valid_q <= 1'b0;
      b_id_q <= '0;
      b_error_q <= 1'b0;
    end else begin
      done_q  <= done_d;
      error_q <= error_d;

      if (aw_fire) begin
        aw_ptr_q <= aw_ptr_q + 1'b1;
      end

      if (w_end) begin
        w_ptr_q <= w_ptr_q + 1'b1;
      end

      if (b_load) begin
        b_ptr_q <= b_ptr_q + 1'b1;
        b_id_q <= slots[b_index].id;
        b_error_q <= error_q[b_index];
        b_valid_q <= 1'b1;
      end else if (s_axi_bready_i) begin
        b_valid_q <= 1'b0;
      end
    end
  end

  assign s_axi_bvalid_o = b_valid_q;
  assign s_axi_bid_o = b_id_q;
  assign s_axi_bresp_o = b_error_q ? AXI_SLVERR : AXI_OKAY;

  // arrivals waiting for an engine grant
  always_comb begin
    queue_entry = '0;
    queue_entry.group = w_slot.group;
    queue_entry.arrival.member = MEMBER_IDX_W'(w_slot.member);
    queue_entry.arrival.tenant = w_slot.tenant;
    queue_entry.arrival.waiting = w_slot.waiting;
    queue_entry.arrival.marked = mark_valid_i && (mark_group_i == w_slot.group);
    queue_entry.arrival.tag = w_index;
    queue_entry.arrival.operand = '0;
  end

  always_comb begin
    queue_d = queue_q;

    // an abort marks what is still queued, including the arrival entering this cycle
    for (int unsigned i = 0; i < ARR_WAITING_MAX; i++) begin
      if (mark_valid_i && (queue_q[i].group == mark_group_i)) begin
        queue_d[i].arrival.marked = 1'b1;
      end
    end

    if (ev_pop_i) begin
      for (int unsigned i = 0; i + 1 < ARR_WAITING_MAX; i++) begin
        queue_d[i] = queue_d[i+1];
      end
    end

    queue_level = queue_count_q - QUEUE_W'(ev_pop_i);
    for (int unsigned i = 0; i < ARR_WAITING_MAX; i++) begin
      if (w_accept && (queue_level == QUEUE_W'(i))) begin
        queue_d[i] = queue_entry;
      end
    end

    queue_count_d = queue_level + QUEUE_W'(w_accept);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_count_q <= '0;
    end else begin
      queue_count_q <= queue_count_d;
    end
  end

  always_ff @(posedge clk_i) begin
    queue_q <= queue_d;
  end

  // The operands wait in two entries of their own, each written through its own clock gate and
  // read in the order they were written, with one-bit pointers, so that the 64-bit operand needs
  // no shift multiplexer. The queue above carries the control fields only.
  logic operand_wr_q;
  logic operand_rd_q;
  logic [ARR_WAITING_MAX-1:0][DATA_W-1:0] operands;
  arrival_t head_arrival;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      operand_wr_q <= 1'b0;
      operand_rd_q <= 1'b0;
    end else begin
      operand_wr_q <= operand_wr_q ^ w_accept;
      operand_rd_q <= operand_rd_q ^ ev_pop_i;
    end
  end

  for (genvar i = 0; i < ARR_WAITING_MAX; i++) begin : g_operand
    logic operand_clk;
    logic [DATA_W-1:0] operand_q;

    ddb_clock_gate u_gate (
        .clk_i    (clk_i),
        .en_i     (w_accept && (operand_wr_q == 1'(i))),
        .test_en_i(1'b0),
        .clk_o    (operand_clk)
    );

    always_ff @(posedge operand_clk) begin
      operand_q <= s_axi_wdata_i;
    end

    assign operands[i] = operand_q;
  end

  always_comb begin
    head_arrival = queue_q[0].arrival;
    head_arrival.operand = operands[operand_rd_q];
  end

  // the scheduler adds the FADD bit of the group at the grant
  assign ev_o = arrival_event(queue_q[0].group, head_arrival);

  assign ev_valid_o = queue_count_q != '0;

  // read address decode
  axi_user_t ar_user;
  logic ar_fire;
  logic ar_result;
  logic ar_status;
  logic ar_ok;
  read_req_t ar_req;

  assign ar_user = axi_user_t'(s_axi_aruser_i);
  assign ar_result = s_axi_araddr_i == ADDR_RESULT;
  assign ar_status = s_axi_araddr_i == ADDR_STATUS;
  assign ar_ok = (ar_result || ar_status) && (s_axi_arlen_i == '0) &&
      (32'(s_axi_arsize_i) == BEAT_SIZE) && (32'(ar_user.member) < NUM_MEMBERS);

  always_comb begin
    ar_req = '0;
    ar_req.id = s_axi_arid_i;
    ar_req.member = MEMBER_W'(ar_user.member);
    ar_req.len = s_axi_arlen_i;
    if (!ar_ok) begin
      ar_req.kind = READ_ERROR;
    end else if (ar_result) begin
      ar_req.kind = READ_RESULT;
    end else begin
      ar_req.kind = READ_STATUS;
    end
  end

  // read requests
  read_req_t [REQ_DEPTH-1:0] req_d;
  read_req_t [REQ_DEPTH-1:0] req_q;
  logic [REQ_COUNT_W-1:0] req_count_d;
  logic [REQ_COUNT_W-1:0] req_count_q;
  logic [REQ_COUNT_W-1:0] req_level;
  logic [AXI_LEN_W-1:0] beat_q;
  read_req_t head_req;
  logic head_valid;
  logic head_last;
  logic take;
  logic take_local;
  logic granted_pop;
  logic local_pop;
  logic [REQ_COUNT_W-1:0] req_pops;

  logic granted_pop_d;
  logic [MEMBER_W-1:0] head_member_d;
  logic [MEMBER_W-1:0] head_member_q;

  read_sample_t sample_d;
  read_sample_t sample_q;
  read_beat_t [READ_DEPTH-1:0] read_q;
  logic [READ_COUNT_W-1:0] read_count_d;
  logic [READ_COUNT_W-1:0] read_count_q;
  logic read_wr_q;
  logic read_rd_q;
  logic read_room;
  logic read_push;
  logic read_pop;
  read_beat_t read_beat;

  assign s_axi_arready_o = live_q && (32'(req_count_q) < REQ_DEPTH);
  assign ar_fire = s_axi_arvalid_i && s_axi_arready_o;

  // A result read leaves the request queue in the cycle after its grant, from the sample
  // register, so the table's grant reaches only the sample register. The request behind it is
  // the head in that cycle.
  assign granted_pop = sample_q.valid && (sample_q.kind == READ_RESULT);
  assign head_req = granted_pop ? req_q[1] : req_q[0];
  assign head_valid = 32'(req_count_q) > 32'(granted_pop);
  assign head_last = (head_req.kind != READ_ERROR) || (beat_q == head_req.len);

  // Room is counted from registers only, so no R handshake reaches the table arbitration.
  assign read_room = (32'(read_count_q) + 32'(sample_q.valid)) < READ_DEPTH;

  // a result read takes the member's row and status in the cycle the table grants it
  assign res_rd_valid_o = head_valid && (head_req.kind == READ_RESULT) && read_room;
  assign res_rd_row_o = read_view.row;
  assign take_local = head_valid && read_room && (head_req.kind != READ_RESULT);
  assign take = take_local || (res_rd_valid_o && res_rd_ready_i);
  assign local_pop = take_local && head_last;
  assign req_pops = REQ_COUNT_W'(granted_pop) + REQ_COUNT_W'(local_pop);

  always_comb begin
    req_d = req_q;
    for (int unsigned i = 0; i < REQ_DEPTH; i++) begin
      if (32'(i) + 32'(req_pops) < REQ_DEPTH) begin
        req_d[i] = req_q[32'(i)+32'(req_pops)];
      end
    end

    req_level = req_count_q - req_pops;
    for (int unsigned i = 0; i < REQ_DEPTH; i++) begin
      if (ar_fire && (req_level == REQ_COUNT_W'(i))) begin
        req_d[i] = ar_req;
      end
    end

    req_count_d = req_level + REQ_COUNT_W'(ar_fire);
  end

  // sampled state
  // A read that shows the member idle clears its wake line one cycle later, from the sample
  // register, so that the table's grant never reaches the member clock gates. A read of the same
  // member in that cycle sees the line already cleared.
  logic clear_ahead;

  assign clear_ahead = sample_q.clear && (sample_q.member == head_req.member);

  always_comb begin
    sample_d = '0;
    sample_d.valid = take;
    sample_d.id = head_req.id;
    sample_d.kind = head_req.kind;
    sample_d.member = head_req.member;
    sample_d.last = head_last;
    if (head_req.kind != READ_ERROR) begin
      sample_d.clear = take && !read_view.flags.pending;
      sample_d.row_valid = read_view.flags.row_valid;
      sample_d.status.tenant = read_view.tenant;
      sample_d.status.wake = read_view.flags.wake && !clear_ahead;
      sample_d.status.waiting = read_view.entry.waiting;
      sample_d.status.counted = read_view.flags.counted;
      sample_d.status.pending = read_view.flags.pending;
      sample_d.status.outcome = read_view.outcome;
      sample_d.status.sense = read_view.episode.sense;
      sample_d.status.epoch = read_view.episode.epoch;
      sample_d.status.group = FLIT_GROUP_W'(read_view.entry.group);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_count_q <= '0;
      beat_q <= '0;
      sample_q <= '0;
    end else begin
      req_count_q <= req_count_d;
      sample_q <= sample_d;
      if (local_pop) begin
        beat_q <= '0;
      end else if (take_local) begin
        beat_q <= beat_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    req_q <= req_d;
  end

  // The member of the request at the head in the next cycle is registered, so the member state
  // decodes its one-hot read select from a flop. It equals head_req.member in every cycle.
  assign granted_pop_d = take && (head_req.kind == READ_RESULT);
  assign head_member_d = granted_pop_d ? req_d[1].member : req_d[0].member;

  always_ff @(posedge clk_i) begin
    head_member_q <= head_member_d;
  end

  // read beats, with the table data of a result read granted in the previous cycle
  assign read_push = sample_q.valid;
  assign read_pop  = s_axi_rvalid_o && s_axi_rready_i;

  always_comb begin
    read_beat = '0;
    read_beat.id = sample_q.id;
    read_beat.error = sample_q.kind == READ_ERROR;
    read_beat.last = sample_q.last;
    unique case (sample_q.kind)
      READ_RESULT: read_beat.data = sample_q.row_valid ? table_rd_data_i : '0;
      READ_STATUS: read_beat.data = AXI_DATA_W'(sample_q.status);
      default: read_beat.data = '0;
    endcase
  end

  // two entries, each written through its own clock gate and read in the order they were
  // written, with one-bit pointers
  assign read_count_d = read_count_q + READ_COUNT_W'(read_push) - READ_COUNT_W'(read_pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_count_q <= '0;
      read_wr_q <= 1'b0;
      read_rd_q <= 1'b0;
    end else begin
      read_count_q <= read_count_d;
      read_wr_q <= read_wr_q ^ read_push;
      read_rd_q <= read_rd_q ^ read_pop;
    end
  end

  for (genvar i = 0; i < READ_DEPTH; i++) begin : g_read
    logic read_clk;
    read_beat_t entry_q;

    ddb_clock_gate u_gate (
        .clk_i    (clk_i),
        .en_i     (read_push && (read_wr_q == 1'(i))),
        .test_en_i(1'b0),
        .clk_o    (read_clk)
    );

    always_ff @(posedge read_clk) begin
      entry_q <= read_beat;
    end

    assign read_q[i] = entry_q;
  end

  assign s_axi_rvalid_o = read_count_q != '0;
  assign s_axi_rid_o = read_q[read_rd_q].id;
  assign s_axi_rdata_o = read_q[read_rd_q].data;
  assign s_axi_rresp_o = read_q[read_rd_q].error ? AXI_SLVERR : AXI_OKAY;
  assign s_axi_rlast_o = read_q[read_rd_q].last;

  // reads carry no tenant check and every read burst type is taken
  logic unused_read_fields;
  assign unused_read_fields = ^{s_axi_arburst_i, ar_user.tenant};

  // the response id is read from the slot when the response leaves
  logic unused_w_id;
  assign unused_w_id = ^w_slot.id;

  ddb_member_regs u_members (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .park_valid_i  (park_valid),
      .park_member_i (w_slot.member),
      .park_group_i  (w_slot.group),
      .park_tenant_i (w_slot.tenant),
      .park_waiting_i(w_slot.waiting),
      .park_busy_o   (park_busy),
      .dec_valid_i   (dec_valid_i),
      .dec_i         (dec_i),
      .rel_valid_i   (rel_valid_i),
      .rel_ready_o   (rel_ready_o),
      .rel_i         (rel_i),
      .rel_members_o (rel_members_o),
      .res_wr_valid_o(res_wr_valid_o),
      .res_wr_ready_i(res_wr_ready_i),
      .res_wr_row_o  (res_wr_row_o),
      .read_member_i (head_member_q),
      .read_view_o   (read_view),
      .clear_valid_i (sample_q.clear),
      .clear_member_i(sample_q.member),
      .wake_o        (wake_o)
  );

  // axi handshakes
  logic [AXI_ID_W+AXI_RESP_W-1:0] b_payload;
  logic [AXI_ID_W+AXI_DATA_W+AXI_RESP_W:0] r_payload;
  logic b_stall;
  logic r_stall;

  assign b_stall   = s_axi_bvalid_o && !s_axi_bready_i;
  assign r_stall   = s_axi_rvalid_o && !s_axi_rready_i;
  assign b_payload = {s_axi_bid_o, s_axi_bresp_o};
  assign r_payload = {s_axi_rid_o, s_axi_rdata_o, s_axi_rresp_o, s_axi_rlast_o};

  `DDB_ASSERT(a_b_stable, b_stall |=> s_axi_bvalid_o && $stable(b_payload))
  `DDB_ASSERT(a_r_stable, r_stall |=> s_axi_rvalid_o && $stable(r_payload))
  `DDB_ASSERT_KNOWN(a_known_valid, {s_axi_bvalid_o, s_axi_rvalid_o, ev_valid_o})
  `DDB_ASSERT_KNOWN(a_known_ready, {s_axi_awready_o, s_axi_wready_o, s_axi_arready_o})

  // response slots
  logic [ARR_TAG_W-1:0] dec_offset;
  logic [PTR_W-1:0] w_count;
  logic dec_slot_open;
  logic dec_slot_member;

  assign dec_offset = dec_i.tag - b_index;
  assign w_count = w_ptr_q - b_ptr_q;
  assign dec_slot_open = (PTR_W'(dec_offset) < w_count) && !done_q[dec_i.tag];
  assign dec_slot_member = MEMBER_IDX_W'(slots[dec_i.tag].member) == dec_i.member;

  `DDB_ASSERT(a_slots_bound, 32'(outstanding) <= ARR_OUTSTANDING)
  `DDB_ASSERT(a_w_behind_aw, w_count <= slots_used)
  `DDB_ASSERT(a_dec_slot, dec_valid_i |-> dec_slot_open && dec_slot_member)

  // arrival queue
  `DDB_ASSERT(a_queue_room, w_accept |-> 32'(queue_count_q) < ARR_WAITING_MAX)
  `DDB_ASSERT(a_queue_bound, 32'(queue_count_q) <= ARR_WAITING_MAX)
  `DDB_ASSERT(a_pop_valid, ev_pop_i |-> ev_valid_o)
  `DDB_ASSERT(a_operand_pointers, (operand_wr_q ^ operand_rd_q) == queue_count_q[0])
  // read path
  `DDB_ASSERT(a_read_bound, 32'(read_count_q) <= READ_DEPTH)
  `DDB_ASSERT(a_req_bound, 32'(req_count_q) <= REQ_DEPTH)
  `DDB_ASSERT(a_push_room, read_push |-> (32'(read_count_q) < READ_DEPTH) || read_pop)
  `DDB_ASSERT(a_res_read_held, res_rd_valid_o && !res_rd_ready_i |=> res_rd_valid_o)
  `DDB_ASSERT(a_beat_bound, head_valid |-> beat_q <= head_req.len)
  `DDB_ASSERT(a_granted_queued, granted_pop |-> req_count_q != '0)
  `DDB_ASSERT(a_head_member, head_valid |-> head_member_q == head_req.member)
  `DDB_ASSERT(a_read_pointers, (read_wr_q ^ read_rd_q) == read_count_q[0])

  for (genvar i = 0; i < ARR_WAITING_MAX; i++) begin : g_queue_check
    `DDB_ASSERT(a_queued_undecided,
                32'(queue_count_q) > i && dec_valid_i |-> dec_i.tag != queue_q[i].arrival.tag)

    for (genvar j = i + 1; j < ARR_WAITING_MAX; j++) begin : g_unique
      `DDB_ASSERT(a_queued_unique,
                  32'(queue_count_q) > j |-> queue_q[i].arrival.member != queue_q[j].arrival.member)
    end
  end

endmodule
