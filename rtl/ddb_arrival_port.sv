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
    input logic            rel_valid_i,
    input member_release_t rel_i,

    // fold sequencer access to the result registers
    input  logic                fold_read_valid_i,
    input  logic [MEMBER_W-1:0] fold_read_member_i,
    output logic [    FP_W-1:0] fold_read_result_o,
    input  logic                fold_write_valid_i,
    input  logic [MEMBER_W-1:0] fold_write_member_i,
    input  logic [  DATA_W-1:0] fold_write_result_i
);

  localparam int unsigned BEAT_SIZE = $clog2(AXI_STRB_W);
  localparam logic [AXI_BURST_W-1:0] BURST_FIXED = 2'b00;
  localparam logic [AXI_BURST_W-1:0] BURST_INCR = 2'b01;
  localparam int unsigned WINDOW_W = FLIT_GROUP_W + BEAT_SIZE;
  localparam int unsigned PTR_W = ARR_TAG_W + 1;
  localparam int unsigned QUEUE_W = $clog2(ARR_WAITING_MAX + 1);
  localparam int unsigned READ_DEPTH = 2;
  localparam int unsigned READ_COUNT_W = $clog2(READ_DEPTH + 1);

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
  logic read_valid;
  logic [MEMBER_W-1:0] read_member;
  logic [MEMBER_W-1:0] ar_member;
  logic [DATA_W-1:0] read_result;
  member_status_t read_status;
  logic [NUM_MEMBERS-1:0] member_pending;
  logic [NUM_MEMBERS-1:0] member_counted;
  logic [NUM_MEMBERS-1:0][GROUP_W-1:0] member_group;

  write_slot_t [ARR_OUTSTANDING-1:0] slot_q;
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

  assign w_slot = slot_q[w_index];
  assign s_axi_wready_o = live_q && (w_ptr_q != aw_ptr_q) && (32'(queue_count_q) < ARR_WAITING_MAX);
  assign w_fire = s_axi_wvalid_i && s_axi_wready_o;
  assign w_end = w_fire && s_axi_wlast_i;
  assign w_busy = member_pending[w_slot.member];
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

  always_ff @(posedge clk_i) begin
    if (aw_fire) begin
      slot_q[aw_index] <= aw_slot;
    end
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
        b_id_q <= slot_q[b_index].id;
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
    queue_entry.arrival.operand = s_axi_wdata_i;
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

  always_comb begin
    ev_o = '0;
    ev_o.kind = EV_ARRIVE;
    ev_o.group = queue_q[0].group;
    ev_o.arrival = queue_q[0].arrival;
    ev_o.cmd = CMD_NOP;
  end

  assign ev_valid_o = queue_count_q != '0;

  // read address decode
  axi_user_t ar_user;
  logic ar_fire;
  logic ar_result;
  logic ar_status;
  logic ar_ok;
  logic [AXI_DATA_W-1:0] ar_data;

  assign ar_user = axi_user_t'(s_axi_aruser_i);
  assign ar_result = s_axi_araddr_i == ADDR_RESULT;
  assign ar_status = s_axi_araddr_i == ADDR_STATUS;
  assign ar_ok = (ar_result || ar_status) && (s_axi_arlen_i == '0) &&
      (32'(s_axi_arsize_i) == BEAT_SIZE) && (32'(ar_user.member) < NUM_MEMBERS);
  assign ar_member = MEMBER_W'(ar_user.member);
  assign read_member = fold_read_valid_i ? fold_read_member_i : ar_member;
  assign fold_read_result_o = read_result[FP_W-1:0];
  assign ar_data = ar_result ? read_result : AXI_DATA_W'(read_status);

  assign read_valid = ar_fire && ar_ok;

  // read beats
  // The fold sequencer reads through the same multiplexer, so the read address waits in those
  // cycles. A read is sampled when its address is taken, which keeps the order against releases.
  read_beat_t [READ_DEPTH-1:0] read_d;
  read_beat_t [READ_DEPTH-1:0] read_q;
  logic [READ_COUNT_W-1:0] read_count_d;
  logic [READ_COUNT_W-1:0] read_count_q;
  logic [READ_COUNT_W-1:0] read_level;
  logic burst_active_q;
  logic [AXI_ID_W-1:0] burst_id_q;
  logic [AXI_LEN_W-1:0] burst_left_q;
  logic read_room;
  logic read_push;
  logic read_pop;
  read_beat_t read_beat;

  assign read_room = 32'(read_count_q) < READ_DEPTH;
  assign s_axi_arready_o = live_q && !burst_active_q && read_room && !fold_read_valid_i;
  assign ar_fire = s_axi_arvalid_i && s_axi_arready_o;
  assign read_pop = s_axi_rvalid_o && s_axi_rready_i;

  always_comb begin
    read_beat = '0;
    if (burst_active_q) begin
      read_push = read_room;
      read_beat.id = burst_id_q;
      read_beat.error = 1'b1;
      read_beat.last = burst_left_q == AXI_LEN_W'(1);
    end else begin
      read_push = ar_fire;
      read_beat.id = s_axi_arid_i;
      read_beat.data = ar_ok ? ar_data : '0;
      read_beat.error = !ar_ok;
      read_beat.last = s_axi_arlen_i == '0;
    end
  end

  always_comb begin
    read_d = read_q;
    if (read_pop) begin
      for (int unsigned i = 0; i + 1 < READ_DEPTH; i++) begin
        read_d[i] = read_q[i+1];
      end
    end

    read_level = read_count_q - READ_COUNT_W'(read_pop);
    for (int unsigned i = 0; i < READ_DEPTH; i++) begin
      if (read_push && (read_level == READ_COUNT_W'(i))) begin
        read_d[i] = read_beat;
      end
    end

    read_count_d = read_level + READ_COUNT_W'(read_push);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_count_q <= '0;
      burst_active_q <= 1'b0;
      burst_id_q <= '0;
      burst_left_q <= '0;
    end else begin
      read_count_q <= read_count_d;
      if (burst_active_q) begin
        if (read_push) begin
          burst_left_q   <= burst_left_q - 1'b1;
          burst_active_q <= burst_left_q != AXI_LEN_W'(1);
        end
      end else if (ar_fire && (s_axi_arlen_i != '0)) begin
        burst_active_q <= 1'b1;
        burst_id_q <= s_axi_arid_i;
        burst_left_q <= s_axi_arlen_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    read_q <= read_d;
  end

  assign s_axi_rvalid_o = read_count_q != '0;
  assign s_axi_rid_o = read_q[0].id;
  assign s_axi_rdata_o = read_q[0].data;
  assign s_axi_rresp_o = read_q[0].error ? AXI_SLVERR : AXI_OKAY;
  assign s_axi_rlast_o = read_q[0].last;

  // reads carry no tenant check and every read burst type is taken
  logic unused_read_fields;
  assign unused_read_fields = ^{s_axi_arburst_i, ar_user.tenant};

  // the response id is read from the slot when the response leaves
  logic unused_w_id;
  assign unused_w_id = ^w_slot.id;

  ddb_member_regs u_members (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .park_valid_i       (park_valid),
      .park_member_i      (w_slot.member),
      .park_group_i       (w_slot.group),
      .park_tenant_i      (w_slot.tenant),
      .park_waiting_i     (w_slot.waiting),
      .park_operand_i     (s_axi_wdata_i),
      .dec_valid_i        (dec_valid_i),
      .dec_i              (dec_i),
      .rel_valid_i        (rel_valid_i),
      .rel_i              (rel_i),
      .fold_write_valid_i (fold_write_valid_i),
      .fold_write_member_i(fold_write_member_i),
      .fold_write_result_i(fold_write_result_i),
      .read_valid_i       (read_valid),
      .read_member_i      (read_member),
      .read_result_o      (read_result),
      .read_status_o      (read_status),
      .pending_o          (member_pending),
      .counted_o          (member_counted),
      .group_o            (member_group),
      .wake_o             (wake_o)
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
  assign dec_slot_member = MEMBER_IDX_W'(slot_q[dec_i.tag].member) == dec_i.member;

  `DDB_ASSERT(a_slots_bound, 32'(outstanding) <= ARR_OUTSTANDING)
  `DDB_ASSERT(a_w_behind_aw, w_count <= slots_used)
  `DDB_ASSERT(a_dec_slot, dec_valid_i |-> dec_slot_open && dec_slot_member)

  // arrival queue
  `DDB_ASSERT(a_queue_room, w_accept |-> 32'(queue_count_q) < ARR_WAITING_MAX)
  `DDB_ASSERT(a_queue_bound, 32'(queue_count_q) <= ARR_WAITING_MAX)
  `DDB_ASSERT(a_pop_valid, ev_pop_i |-> ev_valid_o)
  `DDB_ASSERT(a_read_bound, 32'(read_count_q) <= READ_DEPTH)
  `DDB_ASSERT(a_fold_read_alone, fold_read_valid_i |-> !ar_fire)

  for (genvar i = 0; i < ARR_WAITING_MAX; i++) begin : g_queue_check
    logic [MEMBER_W-1:0] member;
    assign member = queue_q[i].arrival.member[MEMBER_W-1:0];

    `DDB_ASSERT(a_queued_pending,
                32'(queue_count_q) > i |-> member_pending[member] && !member_counted[member] &&
                (member_group[member] == queue_q[i].group))
    `DDB_ASSERT(a_queued_undecided,
                32'(queue_count_q) > i && dec_valid_i |-> dec_i.tag != queue_q[i].arrival.tag)

    for (genvar j = i + 1; j < ARR_WAITING_MAX; j++) begin : g_unique
      `DDB_ASSERT(a_queued_unique,
                  32'(queue_count_q) > j |-> queue_q[i].arrival.member != queue_q[j].arrival.member)
    end
  end

endmodule
