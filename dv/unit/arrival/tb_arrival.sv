module tb_arrival;
  import ddb_pkg::*;

  localparam int unsigned CYCLE_LIMIT = 200_000;
  localparam int unsigned WAIT_LIMIT = 5_000;
  localparam logic [1:0] BURST_FIXED = 2'b00;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [1:0] BURST_WRAP = 2'b10;

  // cycles from AR acceptance to R valid for a read with none ahead of it: the request cycle,
  // TABLE_WAIT_MAX refusals, the grant, the table data and the read buffer
  localparam int unsigned READ_LATENCY_MIN = 3;
  localparam int unsigned READ_LATENCY_MAX = READ_LATENCY_MIN + TABLE_WAIT_MAX;

  logic                               clk;
  logic                               rst_n;
  int unsigned                        cycle;

  // axi master
  logic                               awvalid;
  logic                               awready;
  logic            [    AXI_ID_W-1:0] awid;
  logic            [  AXI_ADDR_W-1:0] awaddr;
  logic            [             7:0] awlen;
  logic            [             2:0] awsize;
  logic            [             1:0] awburst;
  logic            [  AXI_USER_W-1:0] awuser;
  logic                               wvalid;
  logic                               wready;
  logic            [  AXI_DATA_W-1:0] wdata;
  logic            [  AXI_STRB_W-1:0] wstrb;
  logic                               wlast;
  logic                               bvalid;
  logic                               bready;
  logic            [    AXI_ID_W-1:0] bid;
  logic            [             1:0] bresp;
  logic                               arvalid;
  logic                               arready;
  logic            [    AXI_ID_W-1:0] arid;
  logic            [  AXI_ADDR_W-1:0] araddr;
  logic            [             7:0] arlen;
  logic            [             2:0] arsize;
  logic            [             1:0] arburst;
  logic            [  AXI_USER_W-1:0] aruser;
  logic                               rvalid;
  logic                               rready;
  logic            [    AXI_ID_W-1:0] rid;
  logic            [  AXI_DATA_W-1:0] rdata;
  logic            [             1:0] rresp;
  logic                               rlast;
  logic            [ NUM_MEMBERS-1:0] wake;

  // engine side
  logic                               ev_valid;
  event_t                             ev;
  ev_arrival_t                        ev_fields;

  assign ev_fields = ev_arrival_t'(ev.ctrl[EV_ARRIVAL_W-1:0]);
  logic                               ev_pop;
  logic                               dec_valid;
  arr_decision_t                      dec;
  logic                               mark_valid;
  logic            [     GROUP_W-1:0] mark_group;
  logic                               rel_valid;
  logic                               rel_ready;
  member_release_t                    rel;
  logic                               dj_valid;
  down_job_t                          dj;
  logic            [   DJ_FREE_W-1:0] dj_free;
  logic            [NUM_CHILDREN-1:0] child_valid;
  msg_t            [NUM_CHILDREN-1:0] child_msg;
  logic            [NUM_CHILDREN-1:0] child_ready;

  // result and fold table
  logic                               res_rd_valid;
  logic                               res_rd_ready;
  logic            [RESULT_ROW_W-1:0] res_rd_row;
  logic                               res_wr_valid;
  logic                               res_wr_ready;
  logic            [RESULT_ROW_W-1:0] res_wr_row;
  logic            [      DATA_W-1:0] res_wr_data;
  logic            [      DATA_W-1:0] table_rd_data;

  // fold traffic takes the table ports at random, ahead of result accesses
  logic                               fold_rd_valid;
  logic                               fold_rd_ready;
  logic            [    MEMBER_W-1:0] fold_rd_member;
  logic                               fold_wr_valid;
  logic                               fold_wr_ready;
  logic            [    MEMBER_W-1:0] fold_wr_member;
  logic            [      DATA_W-1:0] fold_wr_data;
  int unsigned                        fold_rd_pct;
  int unsigned                        fold_wr_pct;
  int unsigned                        fold_reads;
  int unsigned                        result_read_refusals;
  int unsigned                        release_write_refusals;
  int unsigned                        release_refusal_meetings;

  ddb_arrival_port u_port (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .s_axi_awvalid_i(awvalid),
      .s_axi_awready_o(awready),
      .s_axi_awid_i   (awid),
      .s_axi_awaddr_i (awaddr),
      .s_axi_awlen_i  (awlen),
      .s_axi_awsize_i (awsize),
      .s_axi_awburst_i(awburst),
      .s_axi_awuser_i (awuser),
      .s_axi_wvalid_i (wvalid),
      .s_axi_wready_o (wready),
      .s_axi_wdata_i  (wdata),
      .s_axi_wstrb_i  (wstrb),
      .s_axi_wlast_i  (wlast),
      .s_axi_bvalid_o (bvalid),
      .s_axi_bready_i (bready),
      .s_axi_bid_o    (bid),
      .s_axi_bresp_o  (bresp),
      .s_axi_arvalid_i(arvalid),
      .s_axi_arready_o(arready),
      .s_axi_arid_i   (arid),
      .s_axi_araddr_i (araddr),
      .s_axi_arlen_i  (arlen),
      .s_axi_arsize_i (arsize),
      .s_axi_arburst_i(arburst),
      .s_axi_aruser_i (aruser),
      .s_axi_rvalid_o (rvalid),
      .s_axi_rready_i (rready),
      .s_axi_rid_o    (rid),
      .s_axi_rdata_o  (rdata),
      .s_axi_rresp_o  (rresp),
      .s_axi_rlast_o  (rlast),
      .wake_o         (wake),
      .ev_valid_o     (ev_valid),
      .ev_o           (ev),
      .ev_pop_i       (ev_pop),
      .dec_valid_i    (dec_valid),
      .dec_i          (dec),
      .mark_valid_i   (mark_valid),
      .mark_group_i   (mark_group),
      .rel_valid_i    (rel_valid),
      .rel_ready_o    (rel_ready),
      .rel_i          (rel),
      .res_rd_valid_o (res_rd_valid),
      .res_rd_ready_i (res_rd_ready),
      .res_rd_row_o   (res_rd_row),
      .table_rd_data_i(table_rd_data),
      .res_wr_valid_o (res_wr_valid),
      .res_wr_ready_i (res_wr_ready),
      .res_wr_row_o   (res_wr_row)
  );

  assign res_wr_data = rel.result;

  ddb_result_table u_table (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .fold_rd_valid_i (fold_rd_valid),
      .fold_rd_ready_o (fold_rd_ready),
      .fold_rd_member_i(fold_rd_member),
      .fold_wr_valid_i (fold_wr_valid),
      .fold_wr_ready_o (fold_wr_ready),
      .fold_wr_member_i(fold_wr_member),
      .fold_wr_data_i  (fold_wr_data),
      .res_rd_valid_i  (res_rd_valid),
      .res_rd_ready_o  (res_rd_ready),
      .res_rd_row_i    (res_rd_row),
      .res_wr_valid_i  (res_wr_valid),
      .res_wr_ready_o  (res_wr_ready),
      .res_wr_row_i    (res_wr_row),
      .res_wr_data_i   (res_wr_data),
      .rd_data_o       (table_rd_data)
  );

  // fold requests from flops on the clock, so gated rows see them change on the edge
  always @(posedge clk) begin
    fold_rd_valid  <= rst_n && ($urandom_range(99) < fold_rd_pct);
    fold_rd_member <= MEMBER_W'($urandom);
    fold_wr_valid  <= rst_n && ($urandom_range(99) < fold_wr_pct);
    fold_wr_member <= MEMBER_W'($urandom);
    fold_wr_data   <= {$urandom, $urandom};
  end

  // no fold work is outstanding in this bench
  logic [GROUP_W-1:0] fold_group;

  ddb_release_fanout u_fanout (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .dj_valid_i      (dj_valid),
      .dj_i            (dj),
      .dj_free_o       (dj_free),
      .rel_valid_o     (rel_valid),
      .rel_o           (rel),
      .rel_ready_i     (rel_ready),
      .fold_group_o    (fold_group),
      .fold_busy_i     (1'b0),
      .child_tx_valid_o(child_valid),
      .child_tx_msg_o  (child_msg),
      .child_tx_ready_i(child_ready)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // stimulus requests
  typedef struct {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    logic [7:0]            len;
    logic [2:0]            size;
    logic [1:0]            burst;
    logic [AXI_USER_W-1:0] user;
  } addr_req_t;

  typedef struct {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic                  last;
  } beat_req_t;

  addr_req_t aw_queue[$];
  beat_req_t w_queue[$];
  addr_req_t ar_queue[$];
  logic [GROUP_W-1:0] mark_queue[$];
  down_job_t job_queue[$];

  int unsigned bready_pct = 100;
  int unsigned rready_pct = 100;
  int unsigned pop_pct = 100;
  bit engine_on = 1'b1;
  int unsigned dec_delay_min = 3;
  int unsigned dec_delay_max = 3;
  bit mark_on_w = 1'b0;
  logic [GROUP_W-1:0] mark_on_w_group;

  // engine policy per group: OUT_NONE counts the arrival, anything else refuses with it
  outcome_e group_refuse[NUM_GROUPS];
  logic [EPOCH_W-1:0] group_epoch[NUM_GROUPS];
  logic group_sense[NUM_GROUPS];

  typedef struct {
    event_t      ev;
    int unsigned due;
  } engine_item_t;
  engine_item_t engine_queue[$];
  int unsigned last_due;

  // handshakes of the current cycle, seen by the monitor and used by the drivers next cycle
  bit hs_aw;
  bit hs_w;
  bit hs_ar;

  // model: members
  typedef struct {
    bit                  pending;
    bit                  counted;
    bit                  waiting;
    bit                  wake;
    logic [TENANT_W-1:0] tenant;
    outcome_e            outcome;
    logic [GROUP_W-1:0]  group;
    logic [EPOCH_W-1:0]  epoch;
    logic                sense;
    bit                  row_valid;
    int                  row;
    logic [DATA_W-1:0]   result;
  } member_model_t;
  member_model_t member[NUM_MEMBERS];

  // model: result rows, counted independently of the port's free mask
  logic [NUM_MEMBERS-1:0] free_model;
  int held_rows;

  // model: fold rows and the fold read granted in the previous cycle
  logic [DATA_W-1:0] fold_rows[NUM_MEMBERS];
  logic [NUM_MEMBERS-1:0] fold_known;
  bit fold_expect;
  logic [DATA_W-1:0] fold_expect_data;

  // model: write responses in write order
  typedef struct {
    logic [AXI_ID_W-1:0] id;
    bit                  decided;
    logic [1:0]          resp;
  } b_model_t;
  b_model_t b_model[int];
  int b_head;
  int b_tail;

  // model: arrivals waiting for a grant
  typedef struct {
    logic [GROUP_W-1:0]      group;
    logic [MEMBER_IDX_W-1:0] member;
    logic [TENANT_W-1:0]     tenant;
    bit                      waiting;
    bit                      marked;
    logic [DATA_W-1:0]       operand;
    int                      b_seq;
  } ev_model_t;
  ev_model_t ev_model[$];
  int tag_to_b[ARR_OUTSTANDING];

  // model: open writes, reads waiting to be sampled and expected read beats
  typedef struct {
    addr_req_t   req;
    int unsigned beats;
  } aw_model_t;
  aw_model_t aw_model[$];

  typedef struct {
    addr_req_t   req;
    bit          ok;
    int unsigned beats;
    int unsigned ar_cycle;
  } ar_model_t;
  ar_model_t ar_model[$];

  typedef struct {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_DATA_W-1:0] data;
    logic [1:0]            resp;
    bit                    last;
    int unsigned           ar_cycle;
    bit                    seen;
  } r_model_t;
  r_model_t r_model[$];

  // model: fan-out
  down_job_t job_model[$];
  bit job_written;
  // the head's flits left when its job arrived at an empty queue
  bit job_sent;

  // logs for directed checks
  typedef struct {
    logic [AXI_ID_W-1:0]   id;
    logic [1:0]            resp;
    logic [AXI_DATA_W-1:0] data;
    bit                    last;
  } resp_log_t;
  resp_log_t b_log[$];
  resp_log_t r_log[$];
  int unsigned ev_push_cycle[$];
  int unsigned child_flits[NUM_CHILDREN];
  int unsigned child_cycle[NUM_CHILDREN];
  int unsigned rel_cycle;
  int unsigned rel_valid_cycle;
  int unsigned rel_wait_max;
  int unsigned dec_cycle[NUM_MEMBERS];
  int unsigned sample_cycle[NUM_MEMBERS];
  int unsigned read_latency;
  int unsigned read_latency_max;
  int unsigned read_wait;
  bit rel_valid_prev;
  int unsigned writes_open;
  int unsigned ar_cycle;
  int unsigned dj_cycle;
  int unsigned w_accept_cycle;
  int unsigned ev_rise_cycle;
  int unsigned wake_rise_cycle;
  logic ev_valid_prev;
  logic [NUM_MEMBERS-1:0] wake_prev;
  // a read clears the wake line one cycle after it is sampled
  bit clear_lag;
  int clear_lag_member;
  bit clear_lag_wake;

  function automatic void fail(string msg);
    $fatal(1, "cycle %0d: %s", cycle, msg);
  endfunction

  function automatic void model_reset();
    for (int m = 0; m < NUM_MEMBERS; m++) begin
      member[m] = '{default: '0, outcome: OUT_NONE};
    end
    free_model  = '1;
    held_rows   = 0;
    fold_known  = '0;
    fold_expect = 1'b0;
    ar_model.delete();
    read_wait = 0;
    b_model.delete();
    b_head = 0;
    b_tail = 0;
    ev_model.delete();
    aw_model.delete();
    r_model.delete();
    job_model.delete();
    job_written = 1'b0;
    job_sent = 1'b0;
    clear_lag = 1'b0;
    writes_open = 0;
    engine_queue.delete();
    last_due = 0;
  endfunction

  function automatic int mi(int m);
    return m % NUM_MEMBERS;
  endfunction

  function automatic logic [AXI_USER_W-1:0] user(int m, int tenant = 0);
    axi_user_t u;
    u.member = MEMBER_IDX_W'(m);
    u.tenant = TENANT_W'(tenant);
    return u;
  endfunction

  function automatic member_status_t status_of(int m);
    member_status_t s;
    s = '0;
    s.tenant = member[m].tenant;
    s.wake = member[m].wake;
    s.waiting = member[m].waiting;
    s.counted = member[m].counted;
    s.pending = member[m].pending;
    s.outcome = member[m].outcome;
    s.sense = member[m].sense;
    s.epoch = member[m].epoch;
    s.group = FLIT_GROUP_W'(member[m].group);
    return s;
  endfunction

  // write decode as the interface defines it
  function automatic bit write_is_arrival(addr_req_t a, logic [AXI_STRB_W-1:0] strb,
                                          output bit waiting, output int group);
    axi_user_t u;
    int offset;
    bit in_window;
    u = axi_user_t'(a.user);
    in_window = 1'b0;
    waiting = 1'b0;
    offset = 0;
    if (a.addr >= ADDR_ARRIVE && a.addr < ADDR_ARRIVE + 16'h0800) begin
      in_window = 1'b1;
      offset = int'(a.addr) - int'(ADDR_ARRIVE);
    end else if (a.addr >= ADDR_WAIT && a.addr < ADDR_WAIT + 16'h0800) begin
      in_window = 1'b1;
      waiting = 1'b1;
      offset = int'(a.addr) - int'(ADDR_WAIT);
    end
    group = offset / 8;
    return in_window && (offset % 8 == 0) && (group < NUM_GROUPS) && (int'(u.member) < NUM_MEMBERS) &&
        (a.len == 0) && (a.size == 3) && (a.burst == BURST_INCR || a.burst == BURST_FIXED) &&
        (strb == '1);
  endfunction

  // rows held by members of the model
  function automatic bit row_held(int row);
    for (int m = 0; m < NUM_MEMBERS; m++) begin
      if (member[m].row_valid && member[m].row == row) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic int distinct_rows();
    logic [NUM_MEMBERS-1:0] rows;
    rows = '0;
    for (int m = 0; m < NUM_MEMBERS; m++) begin
      if (member[m].row_valid) rows[member[m].row] = 1'b1;
    end
    return $countones(rows);
  endfunction

  function automatic bit rel_matches(int m, member_release_t r);
    return member[m].counted && member[m].group == r.group && member[m].epoch == r.epoch &&
        (!r.match_sense || member[m].sense == r.sense);
  endfunction

  // monitor: compare, then advance the model by the clock edge that ends this cycle
  task automatic monitor();
    bit w_end;
    bit head_valid;
    bit children_ready;
    bit bypass;
    down_job_t flit_job;
    bit members_ok;
    down_job_t head;
    logic [NUM_CHILDREN-1:0] exp_child;
    bit exp_rel;
    bit exp_write;
    bit rel_fire;
    bit write_fire;
    logic [NUM_MEMBERS-1:0] rel_hits;
    logic [NUM_MEMBERS-1:0] free_before;
    member_release_t rel_model;
    bit read_clear;
    int read_member;
    bit take;
    bit res_grant;
    bit dec_refuse;

    hs_aw = awvalid && awready;
    hs_w  = wvalid && wready;
    hs_ar = arvalid && arready;

    // arrival queue
    if (ev_valid !== (ev_model.size() > 0))
      fail($sformatf("ev_valid %b, model holds %0d", ev_valid, ev_model.size()));
    if (ev_valid) begin
      if (ev.kind != EV_ARRIVE || ev.group != ev_model[0].group ||
          ev_fields.member != ev_model[0].member || ev_fields.tenant != ev_model[0].tenant ||
          ev_fields.waiting != ev_model[0].waiting || ev_fields.marked != ev_model[0].marked ||
          ev.payload != ev_model[0].operand || ev_fields.fold)
        fail($sformatf(
             "event mismatch: group %0d member %0d marked %b",
             ev.group,
             ev_fields.member,
             ev_fields.marked
             ));
    end
    if (hs_aw && writes_open >= ARR_OUTSTANDING) fail("AW accepted past the outstanding limit");
    if (hs_w && ev_model.size() >= ARR_WAITING_MAX)
      fail("W accepted while the waiting limit was reached");
    if (ev_pop && !ev_valid) fail("testbench popped an empty queue");

    // wake lines
    for (int m = 0; m < NUM_MEMBERS; m++) begin
      bit line;
      line = member[m].wake || (clear_lag && m == clear_lag_member && clear_lag_wake);
      if (wake[m] !== line) fail($sformatf("wake %0d is %b", m, wake[m]));
    end
    clear_lag   = 1'b0;

    // result rows: the port's free mask against the model's own count
    free_before = free_model;
    if (u_port.u_members.free_q !== free_model)
      fail($sformatf("free mask %h, model %h", u_port.u_members.free_q, free_model));
    if (held_rows != NUM_MEMBERS - $countones(free_model) || held_rows != distinct_rows())
      fail($sformatf(
           "held rows %0d, free %0d, distinct %0d",
           held_rows,
           $countones(
               free_model
           ),
           distinct_rows()
           ));

    // fold rows through the shared read port
    if (fold_expect && table_rd_data !== fold_expect_data)
      fail($sformatf("fold read %h, expected %h", table_rd_data, fold_expect_data));
    fold_expect = 1'b0;
    if (fold_rd_valid && fold_rd_ready) begin
      fold_reads++;
      if (fold_wr_valid && fold_wr_ready && fold_wr_member == fold_rd_member) begin
        fold_expect = 1'b1;
        fold_expect_data = fold_wr_data;
      end else if (fold_known[fold_rd_member]) begin
        fold_expect = 1'b1;
        fold_expect_data = fold_rows[fold_rd_member];
      end
    end
    if (fold_wr_valid && fold_wr_ready) begin
      fold_rows[fold_wr_member]  = fold_wr_data;
      fold_known[fold_wr_member] = 1'b1;
    end

    // fan-out and the release write
    head_valid = job_model.size() > 0;
    head = head_valid ? job_model[0] : '0;
    children_ready = job_sent || (&(child_ready | ~head.child_ports));
    bypass = dj_valid && (job_model.size() == 0) && (dj.kind == DJ_RELEASE) &&
        (&(child_ready | ~dj.child_ports));
    flit_job = bypass ? dj : head;
    exp_rel = head_valid && head.local_members && !job_written;
    rel_model = '0;
    rel_hits = '0;
    if (exp_rel) begin
      rel_model.group = head.group;
      rel_model.epoch = head.epoch;
      rel_model.sense = head.sense;
      rel_model.match_sense = head.kind == DJ_RELEASE;
      rel_model.outcome = head.outcome;
      rel_model.result = head.result;
      for (int m = 0; m < NUM_MEMBERS; m++) rel_hits[m] = rel_matches(m, rel_model);
    end
    // a refusal of another member in the cycle of a release
    dec_refuse = dec_valid && !dec.counted;
    if (exp_rel && dec_refuse) release_refusal_meetings++;
    exp_write = exp_rel && rel_model.outcome == OUT_RELEASED && rel_hits != '0;
    if (rel_valid !== exp_rel) fail($sformatf("rel_valid %b expected %b", rel_valid, exp_rel));
    if (exp_rel && rel !== rel_model) fail("member release mismatch");
    if (res_wr_valid !== exp_write)
      fail($sformatf("release write %b expected %b", res_wr_valid, exp_write));
    if (rel_ready !== (!exp_write || res_wr_ready)) fail("rel_ready mismatch");
    if (exp_rel && !rel_valid_prev) rel_valid_cycle = cycle;
    rel_valid_prev = exp_rel;
    rel_fire = exp_rel && rel_ready;
    write_fire = exp_write && res_wr_ready;
    if (exp_write && !res_wr_ready) release_write_refusals++;
    if (rel_fire) begin
      rel_cycle = cycle;
      if (cycle - rel_valid_cycle > rel_wait_max) rel_wait_max = cycle - rel_valid_cycle;
    end
    if (write_fire) begin
      if (res_wr_data !== head.result) fail("release write data");
      if (int'(res_wr_row) >= NUM_MEMBERS || !free_before[res_wr_row])
        fail($sformatf("release write to row %0d, which is not free", res_wr_row));
    end
    members_ok = !head.local_members || job_written || rel_fire;
    exp_child  = bypass ? dj.child_ports :
        ((head_valid && children_ready && members_ok && !job_sent) ? head.child_ports : '0);
    if (child_valid !== exp_child)
      fail($sformatf("child_valid %b expected %b", child_valid, exp_child));
    if (dj_free !== DJ_FREE_W'(DJ_DEPTH - job_model.size())) fail("dj_free mismatch");
    for (int p = 0; p < NUM_CHILDREN; p++) begin
      if (exp_child[p]) begin
        if (child_msg[p].ftype != (flit_job.kind == DJ_RELEASE ? FLIT_RELEASE : FLIT_ABORT) ||
            child_msg[p].group != FLIT_GROUP_W'(flit_job.group) ||
            child_msg[p].epoch != flit_job.epoch || child_msg[p].sense != flit_job.sense ||
            child_msg[p].op != flit_job.op || child_msg[p].operand != flit_job.result)
          fail($sformatf("child %0d flit mismatch", p));
        child_flits[p]++;
        child_cycle[p] = cycle;
      end
    end

    // read data
    if (rvalid) begin
      if (r_model.size() == 0) fail("unexpected R beat");
      if (!r_model[0].seen) begin
        r_model[0].seen = 1'b1;
        read_latency = cycle - r_model[0].ar_cycle;
        if (read_latency > read_latency_max) read_latency_max = read_latency;
      end
    end
    if (rvalid && rready) begin
      if (rid != r_model[0].id || rresp != r_model[0].resp || rlast != r_model[0].last ||
          rdata != r_model[0].data)
        fail($sformatf(
             "R mismatch id %0d resp %0d last %b data %h, expected id %0d resp %0d %h",
             rid,
             rresp,
             rlast,
             rdata,
             r_model[0].id,
             r_model[0].resp,
             r_model[0].data
             ));
      r_log.push_back('{rid, rresp, rdata, rlast});
      void'(r_model.pop_front());
    end

    // write responses
    if (bvalid && bready) begin
      if (b_head == b_tail) fail("unexpected B");
      if (!b_model[b_head].decided) fail("B before the engine decided");
      if (bid != b_model[b_head].id || bresp != b_model[b_head].resp)
        fail($sformatf(
             "B mismatch id %0d resp %0d, expected id %0d resp %0d",
             bid,
             bresp,
             b_model[b_head].id,
             b_model[b_head].resp
             ));
      b_log.push_back('{bid, bresp, '0, 1'b1});
      writes_open--;
      b_model.delete(b_head);
      b_head++;
    end

    // a result read waits only for the fold, and for at most TABLE_WAIT_MAX cycles
    res_grant = res_rd_valid && res_rd_ready;
    if (res_rd_valid && !res_rd_ready) begin
      result_read_refusals++;
      read_wait++;
      if (read_wait > TABLE_WAIT_MAX) fail("result read refused past the table's bound");
    end else begin
      read_wait = 0;
    end

    // read sampling, before any update of this cycle
    read_clear = 1'b0;
    read_member = 0;
    take = u_port.take;
    if (take) begin
      axi_user_t u;
      r_model_t  beat;
      if (ar_model.size() == 0) fail("read sampled with no read outstanding");
      u = axi_user_t'(ar_model[0].req.user);
      beat.id = ar_model[0].req.id;
      beat.ar_cycle = ar_model[0].ar_cycle;
      beat.seen = 1'b0;
      if (ar_model[0].ok) begin
        if (res_grant !== (ar_model[0].req.addr == ADDR_RESULT))
          fail("result read sampled outside its table grant");
        beat.resp = AXI_OKAY;
        beat.last = 1'b1;
        if (ar_model[0].req.addr == ADDR_RESULT) beat.data = member[u.member].result;
        else beat.data = AXI_DATA_W'(status_of(u.member));
        r_model.push_back(beat);
        read_clear = !member[u.member].pending;
        read_member = int'(u.member);
        sample_cycle[u.member] = cycle;
        void'(ar_model.pop_front());
      end else begin
        if (res_grant) fail("refused read took the table port");
        beat.resp = AXI_SLVERR;
        beat.data = '0;
        beat.last = ar_model[0].beats == int'(ar_model[0].req.len);
        r_model.push_back(beat);
        ar_model[0].beats++;
        if (beat.last) void'(ar_model.pop_front());
      end
    end else if (res_grant) begin
      fail("table grant without a sampled read");
    end
    if (hs_ar) begin
      axi_user_t u;
      bit ok;
      ar_cycle = cycle;
      u = axi_user_t'(aruser);
      ok = (araddr == ADDR_RESULT || araddr == ADDR_STATUS) && arlen == 0 && arsize == 3 &&
          int'(u.member) < NUM_MEMBERS;
      ar_model.push_back('{'{arid, araddr, arlen, arsize, arburst, aruser}, ok, 0, cycle});
    end

    // write address and data
    if (hs_aw) writes_open++;
    if (hs_aw) aw_model.push_back('{'{awid, awaddr, awlen, awsize, awburst, awuser}, 0});
    w_end = 1'b0;
    if (hs_w) begin
      if (aw_model.size() == 0) fail("W accepted before its address");
      aw_model[0].beats++;
      w_end = wlast;
      if (w_end && aw_model[0].beats != int'(aw_model[0].req.len) + 1)
        fail("testbench burst length");
    end

    // abort mark on queued arrivals
    if (mark_valid) begin
      foreach (ev_model[i]) if (ev_model[i].group == mark_group) ev_model[i].marked = 1'b1;
    end

    if (w_end) begin
      addr_req_t a;
      bit waiting;
      int group;
      axi_user_t u;
      a = aw_model[0].req;
      u = axi_user_t'(a.user);
      void'(aw_model.pop_front());
      if (write_is_arrival(a, wstrb, waiting, group) && !member[u.member].pending) begin
        member[u.member].pending = 1'b1;
        member[u.member].counted = 1'b0;
        member[u.member].waiting = waiting;
        member[u.member].wake = 1'b0;
        member[u.member].tenant = u.tenant;
        member[u.member].outcome = OUT_NONE;
        member[u.member].group = GROUP_W'(group);
        ev_model.push_back('{GROUP_W'(group), u.member, u.tenant, waiting,
                           mark_valid && (mark_group == GROUP_W'(group)), wdata, b_tail});
        b_model[b_tail] = '{a.id, 1'b0, AXI_OKAY};
        w_accept_cycle  = cycle;
      end else begin
        b_model[b_tail] = '{a.id, 1'b1, AXI_SLVERR};
      end
      b_tail++;
    end

    if (read_clear) begin
      clear_lag = 1'b1;
      clear_lag_member = read_member;
      clear_lag_wake = member[read_member].wake;
      member[read_member].wake = 1'b0;
    end

    // engine decision; a counted arrival drops the member's row
    if (dec_valid) begin
      int m;
      int seq;
      m   = int'(dec.member);
      seq = tag_to_b[dec.tag];
      if (!member[m].pending || member[m].counted) fail("decision for a member not queued");
      b_model[seq].decided = 1'b1;
      dec_cycle[m] = cycle;
      if (dec.counted) begin
        member[m].counted = 1'b1;
        member[m].group   = dec.group;
        member[m].epoch   = dec.epoch;
        member[m].sense   = dec.sense;
        member[m].result  = '0;
        b_model[seq].resp = AXI_OKAY;
        if (member[m].row_valid) begin
          member[m].row_valid = 1'b0;
          if (!row_held(member[m].row)) begin
            free_model[member[m].row] = 1'b1;
            held_rows--;
          end
        end
      end else begin
        member[m].pending = 1'b0;
        member[m].outcome = dec.outcome;
        b_model[seq].resp = AXI_SLVERR;
      end
    end

    // release or abort of the head job
    if (rel_fire) begin
      for (int m = 0; m < NUM_MEMBERS; m++) begin
        if (rel_hits[m]) begin
          if (dec_valid && int'(dec.member) == m) fail("decision for a counted member");
          member[m].pending = 1'b0;
          member[m].counted = 1'b0;
          member[m].outcome = rel_model.outcome;
          member[m].wake = member[m].waiting;
          if (rel_model.outcome == OUT_RELEASED) begin
            member[m].result = rel_model.result;
            member[m].row_valid = 1'b1;
            member[m].row = int'(res_wr_row);
          end
        end
      end
      if (write_fire) begin
        free_model[res_wr_row] = 1'b0;
        held_rows++;
      end
    end

    // grant
    if (ev_pop) begin
      tag_to_b[ev_fields.tag] = ev_model[0].b_seq;
      void'(ev_model.pop_front());
    end

    // fan-out queue
    if (head_valid) begin
      if (children_ready && members_ok) begin
        void'(job_model.pop_front());
        job_written = 1'b0;
        job_sent = 1'b0;
      end else if (rel_fire) begin
        job_written = 1'b1;
      end
    end
    if (dj_valid) begin
      if (job_model.size() >= DJ_DEPTH) fail("job pushed into a full queue");
      job_model.push_back(dj);
      dj_cycle = cycle;
      if (bypass) job_sent = 1'b1;
    end

    // edges for the latency report
    if (ev_valid && !ev_valid_prev) ev_rise_cycle = cycle;
    for (int m = 0; m < NUM_MEMBERS; m++) begin
      if (wake[m] && !wake_prev[m]) wake_rise_cycle = cycle;
    end
    ev_valid_prev = ev_valid;
    wake_prev = wake;
  endtask

  always @(negedge clk) begin
    if (rst_n) begin
      monitor();
    end else begin
      hs_aw = 1'b0;
      hs_w  = 1'b0;
      hs_ar = 1'b0;
      if (awready || wready || arready || bvalid || rvalid || ev_valid || rel_valid ||
          child_valid != '0)
        fail("port active during reset");
    end
  end

  // drivers, one step after the rising edge
  task automatic drive();
    if (!rst_n) begin
      awvalid = 1'b0;
      wvalid = 1'b0;
      arvalid = 1'b0;
      ev_pop = 1'b0;
      dec_valid = 1'b0;
      mark_valid = 1'b0;
      dj_valid = 1'b0;
      return;
    end

    if (awvalid && hs_aw) awvalid = 1'b0;
    if (!awvalid && aw_queue.size() > 0) begin
      addr_req_t a;
      a = aw_queue.pop_front();
      awvalid = 1'b1;
      awid = a.id;
      awaddr = a.addr;
      awlen = a.len;
      awsize = a.size;
      awburst = a.burst;
      awuser = a.user;
    end

    if (wvalid && hs_w) wvalid = 1'b0;
    if (!wvalid && w_queue.size() > 0) begin
      beat_req_t b;
      b = w_queue.pop_front();
      wvalid = 1'b1;
      wdata = b.data;
      wstrb = b.strb;
      wlast = b.last;
    end

    if (arvalid && hs_ar) arvalid = 1'b0;
    if (!arvalid && ar_queue.size() > 0) begin
      addr_req_t a;
      a = ar_queue.pop_front();
      arvalid = 1'b1;
      arid = a.id;
      araddr = a.addr;
      arlen = a.len;
      arsize = a.size;
      arburst = a.burst;
      aruser = a.user;
    end

    bready = $urandom_range(99) < bready_pct;
    rready = $urandom_range(99) < rready_pct;

    // engine: grant, then decide in grant order
    ev_pop = 1'b0;
    if (engine_on && ev_valid && $urandom_range(99) < pop_pct) begin
      int unsigned due;
      ev_pop = 1'b1;
      due = cycle + $urandom_range(dec_delay_max, dec_delay_min);
      if (due <= last_due) due = last_due + 1;
      last_due = due;
      engine_queue.push_back('{ev, due});
    end

    dec_valid = 1'b0;
    if (engine_queue.size() > 0 && engine_queue[0].due <= cycle) begin
      engine_item_t item;
      ev_arrival_t item_fields;
      item = engine_queue.pop_front();
      item_fields = ev_arrival_t'(item.ev.ctrl[EV_ARRIVAL_W-1:0]);
      dec_valid = 1'b1;
      dec = '0;
      dec.tag = item_fields.tag;
      dec.member = item_fields.member;
      dec.group = item.ev.group;
      if (item_fields.marked) begin
        dec.outcome = OUT_REF_MARKED;
      end else if (group_refuse[item.ev.group] != OUT_NONE) begin
        dec.outcome = group_refuse[item.ev.group];
      end else begin
        dec.counted = 1'b1;
        dec.outcome = OUT_NONE;
        dec.epoch   = group_epoch[item.ev.group];
        dec.sense   = group_sense[item.ev.group];
      end
    end

    mark_valid = 1'b0;
    if (mark_on_w && wvalid && wready) begin
      mark_valid = 1'b1;
      mark_group = mark_on_w_group;
      mark_on_w  = 1'b0;
    end else if (mark_queue.size() > 0) begin
      mark_valid = 1'b1;
      mark_group = mark_queue.pop_front();
    end

    dj_valid = 1'b0;
    if (job_queue.size() > 0 && dj_free > 0) begin
      dj_valid = 1'b1;
      dj = job_queue.pop_front();
    end
  endtask

  always @(posedge clk) begin
    cycle++;
    if (cycle > CYCLE_LIMIT) fail("watchdog");
    #1 drive();
  end

  // test steps run two steps after the rising edge, after the drivers
  task automatic step(int n = 1);
    repeat (n) @(posedge clk);
    #2;
  endtask

  task automatic write(int id, logic [AXI_ADDR_W-1:0] addr, logic [AXI_USER_W-1:0] u,
                       logic [DATA_W-1:0] data, int len = 0, int size = 3,
                       logic [1:0] burst = BURST_INCR, logic [AXI_STRB_W-1:0] strb = '1);
    aw_queue.push_back('{AXI_ID_W'(id), addr, 8'(len), 3'(size), burst, u});
    for (int i = 0; i <= len; i++) begin
      w_queue.push_back('{data + DATA_W'(i), strb, i == len});
    end
  endtask

  task automatic arrive(int m, int group, logic [DATA_W-1:0] data, bit waiting = 1'b0, int id = 0,
                        int tenant = 0);
    logic [AXI_ADDR_W-1:0] base;
    base = waiting ? ADDR_WAIT : ADDR_ARRIVE;
    write(id, base + AXI_ADDR_W'(8 * group), user(mi(m), tenant), data);
  endtask

  task automatic read(int id, logic [AXI_ADDR_W-1:0] addr, int m, int len = 0, int size = 3);
    ar_queue.push_back('{AXI_ID_W'(id), addr, 8'(len), 3'(size), BURST_INCR, user(m)});
  endtask

  task automatic push_job(dj_kind_e kind, int group, int epoch, bit sense, outcome_e outcome,
                          bit local_members, logic [NUM_CHILDREN-1:0] ports,
                          logic [DATA_W-1:0] result, op_e op = OP_ADD);
    down_job_t j;
    j = '0;
    j.kind = kind;
    j.group = GROUP_W'(group);
    j.epoch = EPOCH_W'(epoch);
    j.sense = sense;
    j.outcome = outcome;
    j.local_members = local_members;
    j.child_ports = ports;
    j.op = op;
    j.result = result;
    job_queue.push_back(j);
  endtask

  function automatic bit idle();
    return aw_queue.size() == 0 && w_queue.size() == 0 && ar_queue.size() == 0 && !awvalid &&
        !wvalid && !arvalid && ar_model.size() == 0 && r_model.size() == 0 &&
        engine_queue.size() == 0 && (ev_model.size() == 0 || !engine_on) &&
        (b_head == b_tail || !engine_on) &&
        job_queue.size() == 0 && !dj_valid && !dec_valid && job_model.size() == 0 &&
        mark_queue.size() == 0 &&
        aw_model.size() == 0;
  endfunction

  task automatic wait_idle(string what);
    int unsigned n;
    n = 0;
    while (!idle()) begin
      step();
      n++;
      if (n > WAIT_LIMIT) fail({"hung in ", what});
    end
    step(2);
  endtask

  task automatic expect_b(int count, int errors, string what);
    int seen;
    if (b_log.size() < count) fail($sformatf("%s: %0d responses", what, b_log.size()));
    seen = 0;
    for (int i = b_log.size() - count; i < b_log.size(); i++) begin
      if (b_log[i].resp == AXI_SLVERR) seen++;
    end
    if (seen != errors) fail($sformatf("%s: %0d errors, expected %0d", what, seen, errors));
  endtask

  // state reads compare against the model in the monitor
  task automatic read_members(int first, int last);
    for (int m = first; m <= last; m++) begin
      read(m % 16, ADDR_STATUS, mi(m));
      read(m % 16, ADDR_RESULT, mi(m));
    end
    wait_idle("member reads");
  endtask

  task automatic defaults();
    bready_pct = 100;
    rready_pct = 100;
    pop_pct = 100;
    engine_on = 1'b1;
    dec_delay_min = 3;
    dec_delay_max = 3;
    child_ready = '1;
    fold_rd_pct = 20;
    fold_wr_pct = 20;
  endtask

  task automatic release_members(int group, int epoch, bit sense, logic [DATA_W-1:0] result);
    push_job(DJ_RELEASE, group, epoch, sense, OUT_RELEASED, 1'b1, '0, result);
    wait_idle("release");
  endtask

  // tests
  task automatic test_decode_errors();
    int first;
    first = b_log.size();
    write(1, ADDR_RESULT, user(0), 64'h11);
    write(2, 16'h0004, user(0), 64'h12);
    write(3, 16'h2000, user(0), 64'h13);
    write(4, ADDR_ARRIVE + 16'h0008, user(0), 64'h14, 3);
    write(5, ADDR_ARRIVE + 16'h0008, user(1), 64'h15, 0, 2);
    write(6, ADDR_WAIT + 16'h0010, user(1), 64'h16, 0, 3, BURST_WRAP);
    write(7, ADDR_WAIT + 16'h0010, user(2), 64'h17, 0, 3, BURST_INCR, 8'h7F);
    write(8, ADDR_WAIT + 16'h0801, user(2), 64'h18);
    if (NUM_GROUPS < 256) write(9, ADDR_ARRIVE + AXI_ADDR_W'(8 * NUM_GROUPS), user(3), 64'h19);
    if (NUM_MEMBERS < 64) write(10, ADDR_ARRIVE, user(NUM_MEMBERS), 64'h1A);
    wait_idle("bad writes");
    expect_b(b_log.size() - first, b_log.size() - first, "bad writes");
    if (b_log.size() - first != 8 + (NUM_GROUPS < 256) + (NUM_MEMBERS < 64))
      fail("bad writes: response count");

    // a good one with FIXED burst type goes through
    arrive(3, 2, 64'h99);
    wait_idle("fixed burst arrival");
    write(11, ADDR_ARRIVE + 16'h0010, user(4), 64'h55, 0, 3, BURST_FIXED);
    wait_idle("fixed burst arrival");
    expect_b(1, 0, "fixed burst");

    first = r_log.size();
    read(1, 16'h1010, 0);
    read(2, ADDR_RESULT, 0, 3);
    read(3, ADDR_STATUS, 0, 0, 2);
    read(4, ADDR_ARRIVE, 0);
    if (NUM_MEMBERS < 64) read(5, ADDR_STATUS, NUM_MEMBERS);
    wait_idle("bad reads");
    if (r_log.size() - first != 7 + (NUM_MEMBERS < 64)) fail("bad reads: beat count");
    for (int i = first; i < r_log.size(); i++) begin
      if (r_log[i].resp != AXI_SLVERR || r_log[i].data != '0) fail("bad read returned data");
    end
    if (!r_log[first+4].last || r_log[first+3].last || !r_log[first].last) fail("RLAST placement");
    read_members(0, 4);
    release_members(2, 0, 0, 64'h0);
    $display("test decode_errors done");
  endtask

  task automatic test_busy();
    int first;
    engine_on = 1'b0;
    first = b_log.size();
    arrive(5, 3, 64'hAAAA, 1'b1, 1);
    step(4);
    arrive(5, 4, 64'hBBBB, 1'b0, 2);
    step(6);
    if (b_log.size() != first) fail("busy response overtook the pending one");
    read_members(5, 5);
    engine_on = 1'b1;
    wait_idle("busy");
    expect_b(2, 1, "busy");
    if (b_log[first].id != 1 || b_log[first+1].id != 2) fail("busy: response order");

    // busy while counted
    arrive(5, 9, 64'hCCCC, 1'b0, 3);
    wait_idle("busy counted");
    expect_b(1, 1, "busy counted");
    read_members(5, 5);
    release_members(3, 0, 0, 64'h1234);
    read_members(5, 5);
    $display("test busy done");
  endtask

  task automatic test_b_order();
    int first;
    bready_pct = 30;
    rready_pct = 40;
    pop_pct = 50;
    dec_delay_min = 2;
    dec_delay_max = 9;
    group_refuse[21] = OUT_REF_DISABLED;
    group_refuse[22] = OUT_REF_TENANT;
    first = b_log.size();
    for (int round = 0; round < 3; round++) begin
      for (int m = 16; m < 16 + 12; m++) begin
        arrive(m, 20 + m % 3, 64'(m * 100 + round), m[0], $urandom_range(15), m % 4);
        if (m % 4 == 0) write($urandom_range(15), 16'h3000, user(mi(m)), 64'h0);
        if (m % 5 == 0) read($urandom_range(15), ADDR_STATUS, mi(m));
        if (m % 3 == 0) read($urandom_range(15), ADDR_RESULT, mi(m));
      end
      wait_idle("mixed traffic");
      release_members(20, 0, 0, 64'(round));
    end
    read_members(16, 27);
    group_refuse[21] = OUT_NONE;
    group_refuse[22] = OUT_NONE;
    defaults();
    $display("test b_order done (%0d responses)", b_log.size() - first);
  endtask

  task automatic test_decisions();
    group_epoch[30]  = 3'd5;
    group_sense[30]  = 1'b1;
    group_refuse[31] = OUT_REF_QUIESCED;
    arrive(32, 30, 64'h30, 1'b1);
    arrive(33, 31, 64'h31, 1'b1);
    wait_idle("decisions");
    expect_b(2, 1, "decisions");
    read_members(32, 33);
    if (!member[mi(32)].counted || member[mi(32)].epoch != 5 || !member[mi(32)].sense)
      fail("model count");
    if (member[mi(33)].pending || member[mi(33)].outcome != OUT_REF_QUIESCED) fail("model refusal");
    release_members(30, 5, 1, 64'h3030);
    read_members(32, 33);
    group_refuse[31] = OUT_NONE;
    $display("test decisions done");
  endtask

  task automatic test_marking();
    engine_on = 1'b0;
    arrive(40, 7, 64'h40);
    arrive(41, 7, 64'h41);
    arrive(42, 8, 64'h42);
    step(12);
    if (ev_model.size() != 2) fail("marking: two arrivals should wait");
    mark_queue.push_back(GROUP_W'(7));
    step(3);
    if (!ev_fields.marked) fail("marking: head not marked");
    engine_on = 1'b1;
    wait_idle("marking");
    expect_b(3, 2, "marking");
    read_members(40, 42);
    if (member[mi(40)].outcome != OUT_REF_MARKED || member[mi(41)].outcome != OUT_REF_MARKED)
      fail("marking: outcome");

    // a mark in the cycle an arrival to the group is accepted marks it too
    engine_on = 1'b0;
    arrive(43, 9, 64'h43);
    mark_on_w_group = GROUP_W'(9);
    mark_on_w = 1'b1;
    step(8);
    if (ev_model.size() != 1 || !ev_model[0].marked) fail("marking on acceptance: model");
    engine_on = 1'b1;
    wait_idle("mark on acceptance");
    expect_b(1, 1, "mark on acceptance");
    release_members(8, 0, 0, 64'h8);
    $display("test marking done");
  endtask

  task automatic test_release_abort();
    group_epoch[10] = 3'd2;
    group_sense[10] = 1'b1;
    for (int m = 0; m < 4; m++) arrive(m, 10, 64'(m + 100), m < 2);
    group_epoch[11] = 3'd2;
    group_sense[11] = 1'b1;
    arrive(4, 11, 64'h104, 1'b1);
    wait_idle("counted");

    // member 5 is counted in the next episode of group 10
    group_sense[10] = 1'b0;
    arrive(5, 10, 64'h105, 1'b1);
    wait_idle("next episode");
    push_job(DJ_RELEASE, 10, 2, 1, OUT_RELEASED, 1'b1, '0, 64'hFEED);
    wait_idle("release");
    read_members(0, 5);
    for (int m = 0; m < 4; m++) begin
      if (member[m].result != 64'hFEED || member[m].outcome != OUT_RELEASED) fail("release");
    end
    if (!member[mi(4)].counted || !member[mi(5)].counted) fail("release touched another episode");

    // abort of group 10 epoch 2 catches member 5 whatever its sense
    push_job(DJ_ABORT, 10, 2, 0, OUT_ABORT_TIMEOUT, 1'b1, '0, 64'hDEAD);
    wait_idle("abort");
    read_members(5, 5);
    if (member[mi(
            5
        )].outcome != OUT_ABORT_TIMEOUT || member[mi(
            5
        )].result != '0 || member[mi(
            5
        )].row_valid)
      fail("abort left a result row");

    // a delayed abort of epoch 2 must not touch a member counted at epoch 3
    group_epoch[12] = 3'd3;
    group_sense[12] = 1'b0;
    arrive(6, 12, 64'h106, 1'b1);
    wait_idle("epoch 3");
    push_job(DJ_ABORT, 12, 2, 0, OUT_ABORT_LINK, 1'b1, '0, 64'h0);
    push_job(DJ_ABORT, 11, 2, 0, OUT_ABORT_REMOTE, 1'b1, '0, 64'h0);
    wait_idle("delayed abort");
    read_members(4, 6);
    if (!member[mi(6)].counted || member[mi(4)].outcome != OUT_ABORT_REMOTE) fail("delayed abort");
    release_members(12, 3, 0, 64'h12);
    read_members(6, 6);
    $display("test release_abort done");
  endtask

  task automatic test_wake();
    int first;
    member_status_t sampled;
    bit got;
    group_epoch[20] = 3'd0;
    group_sense[20] = 1'b0;
    arrive(8, 20, 64'h88, 1'b1);
    wait_idle("wake arrival");

    // status read sampled while pending, release lands before its R handshake
    rready_pct = 0;
    first = r_log.size();
    read(1, ADDR_STATUS, mi(8));
    step(3);
    push_job(DJ_RELEASE, 20, 0, 0, OUT_RELEASED, 1'b1, '0, 64'h8888);
    step(6);
    if (!wake[mi(8)]) fail("wake: not raised");
    rready_pct = 100;
    wait_idle("stalled read");
    if (r_log.size() != first + 1) fail("wake: read lost");
    sampled = member_status_t'(r_log[first].data);
    if (!sampled.pending) fail("wake: read was sampled late");
    if (!wake[mi(8)]) fail("wake: cleared by a read that showed pending");

    // a read that shows the outcome clears it
    read(1, ADDR_RESULT, mi(8));
    wait_idle("clearing read");
    if (wake[mi(8)]) fail("wake: not cleared by the result read");

    // a read sampled in the cycle of the release returns the state before it
    fold_rd_pct = 0;
    fold_wr_pct = 0;
    arrive(8, 20, 64'h89, 1'b1);
    wait_idle("second arrival");
    first = r_log.size();
    push_job(DJ_RELEASE, 20, 0, 0, OUT_RELEASED, 1'b1, '0, 64'h8989);
    read(2, ADDR_RESULT, mi(8));
    wait_idle("same-cycle read");
    if (sample_cycle[mi(8)] != rel_cycle || r_log[first].data != '0) fail("wake: same-cycle read");
    if (!wake[mi(8)]) fail("wake: cleared by a read sampled before the release");
    defaults();

    // the next accepted arrival clears it
    arrive(8, 20, 64'h8A, 1'b1);
    step(4);
    if (wake[mi(8)]) fail("wake: not cleared by the next arrival");
    wait_idle("third arrival");
    release_members(20, 0, 0, 64'h8A8A);
    got = wake[mi(8)];
    if (!got) fail("wake: third release");
    arrive(8, 20, 64'h8B, 1'b0);
    wait_idle("plain arrival");
    release_members(20, 0, 0, 64'h8B8B);
    if (wake[mi(8)]) fail("wake: raised for a plain arrival");
    $display("test wake done");
  endtask

  task automatic test_w_limit();
    int unsigned stalled;
    engine_on = 1'b0;
    for (int m = 50; m < 54; m++) arrive(m, 40, 64'(m));
    step(20);
    if (ev_model.size() != ARR_WAITING_MAX) fail("w limit: queue depth");
    if (!wvalid || wready) fail("w limit: W not held");
    stalled = w_queue.size();
    if (stalled != 1) fail("w limit: beats left");
    engine_on = 1'b1;
    wait_idle("w limit");
    release_members(40, 0, 0, 64'h40);

    // write addresses stop at the outstanding limit
    bready_pct = 0;
    for (int i = 0; i < ARR_OUTSTANDING + 2; i++) write(i % 16, 16'h4000, user(1), 64'(i));
    step(3 * ARR_OUTSTANDING + 20);
    if (writes_open != ARR_OUTSTANDING || !awvalid || awready) fail("w limit: AW not held");
    bready_pct = 100;
    wait_idle("aw limit");
    expect_b(ARR_OUTSTANDING + 2, ARR_OUTSTANDING + 2, "aw limit");
    $display("test w_limit done");
  endtask

  task automatic test_fanout();
    group_epoch[50] = 3'd1;
    group_sense[50] = 1'b1;
    arrive(60, 50, 64'h60, 1'b1);
    wait_idle("fanout arrival");
    child_ready = 4'b1101;
    for (int p = 0; p < NUM_CHILDREN; p++) child_flits[p] = 0;
    push_job(DJ_RELEASE, 50, 1, 1, OUT_RELEASED, 1'b1, 4'b1011, 64'h5050, OP_MAX_U);
    push_job(DJ_ABORT, 51, 4, 0, OUT_ABORT_LINK, 1'b1, 4'b0100, 64'h0, OP_AND);
    step(10);
    if (child_flits[0] != 0 || child_flits[3] != 0) fail("fanout: flit sent past a blocked child");
    if (member[60%NUM_MEMBERS].pending) fail("fanout: member write held by a child");
    child_ready = 4'b1111;
    wait_idle("fanout");
    if (child_flits[0] != 1 || child_flits[1] != 1 || child_flits[2] != 1 || child_flits[3] != 1)
      fail("fanout: flit count");
    if (child_cycle[0] != child_cycle[1] || child_cycle[0] != child_cycle[3])
      fail("fanout: flits of one job in different cycles");
    if (child_cycle[2] <= child_cycle[0]) fail("fanout: job order");

    // a release that reaches an empty queue sends its flits in the cycle it arrives
    push_job(DJ_RELEASE, 52, 2, 1'b0, OUT_RELEASED, 1'b0, 4'b0110, 64'h5252);
    wait_idle("fanout at an empty queue");
    if (child_cycle[1] != dj_cycle || child_cycle[2] != dj_cycle)
      fail("fanout: release at an empty queue held back");
    $display("test fanout done");
  endtask

  task automatic test_latency();
    int unsigned w_to_ev;
    int unsigned dj_to_rel;
    int unsigned rel_to_wake;
    fold_rd_pct = 0;
    fold_wr_pct = 0;
    engine_on = 1'b0;
    group_epoch[60] = 3'd0;
    group_sense[60] = 1'b0;
    arrive(7, 60, 64'h7, 1'b1);
    step(8);
    w_to_ev   = ev_rise_cycle - w_accept_cycle;
    engine_on = 1'b1;
    wait_idle("latency arrival");
    push_job(DJ_RELEASE, 60, 0, 0, OUT_RELEASED, 1'b1, 4'b0001, 64'h7777);
    wait_idle("latency release");
    step(2);
    dj_to_rel   = rel_cycle - dj_cycle;
    rel_to_wake = wake_rise_cycle - rel_cycle;
    $display(
        "latency: W accepted to ev_valid %0d, dj_valid to rel_valid %0d, rel_valid to wake %0d",
        w_to_ev, dj_to_rel, rel_to_wake);
    if (w_to_ev != 1 || dj_to_rel != 1 || rel_to_wake != 1) fail("latency");
    read_members(7, 7);
    defaults();
  endtask

  // a park and a release meet in one cycle, with reads of both members in every cycle around it
  task automatic test_park_release();
    int a;
    int b;
    int met;
    a = mi(36);
    b = mi(37);
    met = 0;
    group_epoch[44] = 3'd6;
    group_sense[44] = 1'b1;
    for (int offset = -3; offset <= 3; offset++) begin
      if (member[a].pending || member[b].pending) fail("park and release: members busy");
      arrive(a, 44, 64'(16'hA000 + offset), 1'b1);
      wait_idle("park and release: count");
      for (int i = 0; i < 16; i++) read(i, i % 4 == 3 ? ADDR_STATUS : ADDR_RESULT, i[0] ? b : a);
      if (offset < 0) step(-offset);
      arrive(b, 45, 64'(16'hB000 + offset), 1'b1);
      if (offset > 0) step(offset);
      push_job(DJ_RELEASE, 44, 6, 1, OUT_RELEASED, 1'b1, '0, 64'(16'hC000 + offset));
      wait_idle("park and release");
      if (w_accept_cycle == rel_cycle) met++;
      if (member[a].result != 64'(16'hC000 + offset) || !member[b].pending)
        fail("park and release");
      read_members(36, 37);
      release_members(45, 0, 0, 64'(16'hD000 + offset));
      read_members(36, 37);
    end
    if (met == 0) fail("park and release never met in one cycle");
    $display("test park_release done (%0d meetings)", met);
  endtask

  // single-member groups at the top of the group range, one per member
  function automatic int own_group(int m);
    return NUM_GROUPS - 1 - m;
  endfunction

  function automatic int row_holder(int row);
    for (int m = 0; m < NUM_MEMBERS; m++) begin
      if (member[m].row_valid && member[m].row == row) return m;
    end
    return -1;
  endfunction

  task automatic release_own(int m, logic [DATA_W-1:0] result);
    push_job(DJ_RELEASE, own_group(m), 0, 0, OUT_RELEASED, 1'b1, '0, result);
    wait_idle("own release");
  endtask

  // every row in use, then every member counted and released again
  task automatic test_all_rows();
    for (int m = 0; m < NUM_MEMBERS; m++) begin
      if (member[m].pending) fail("all rows: member busy");
      group_epoch[own_group(m)]  = '0;
      group_sense[own_group(m)]  = 1'b0;
      group_refuse[own_group(m)] = OUT_NONE;
    end
    for (int m = 0; m < NUM_MEMBERS; m++) begin
      arrive(m, own_group(m), 64'(m), m[0]);
      wait_idle("all rows: first arrival");
      release_own(m, 64'hA000 + 64'(m));
    end
    if (free_model != '0) fail("all rows: a row is still free");

    for (int m = 0; m < NUM_MEMBERS; m++) begin
      arrive(m, own_group(m), 64'(m), m[1]);
      wait_idle("all rows: second arrival");
      if ($countones(free_model) != 1) fail("all rows: the counted member kept its row");
      release_own(m, 64'hB000 + 64'(m));
      if (free_model != '0) fail("all rows: release left a row free");
    end
    read_members(0, NUM_MEMBERS - 1);
    $display("test all_rows done");
  endtask

  // result reads sampled in the cycle of a release, a counted arrival and a refused arrival
  task automatic test_read_events();
    int a;
    int met_release;
    int met_count;
    int met_refuse;
    a = mi(3);
    met_release = 0;
    met_count = 0;
    met_refuse = 0;
    fold_rd_pct = 0;
    fold_wr_pct = 0;
    group_refuse[6] = OUT_REF_DISABLED;
    for (int offset = -3; offset <= 3; offset++) begin
      arrive(a, 5, 64'h500 + 64'(offset), 1'b1);
      wait_idle("read events: arrival");
      if (offset < 0) begin
        read(1, ADDR_RESULT, a);
        step(-offset);
        push_job(DJ_RELEASE, 5, 0, 0, OUT_RELEASED, 1'b1, '0, 64'h5000 + 64'(offset));
      end else begin
        push_job(DJ_RELEASE, 5, 0, 0, OUT_RELEASED, 1'b1, '0, 64'h5000 + 64'(offset));
        step(offset);
        read(1, ADDR_RESULT, a);
      end
      wait_idle("read events: release");
      if (sample_cycle[a] == rel_cycle) met_release++;
    end

    for (int delay = 0; delay <= 10; delay++) begin
      arrive(a, 5, 64'h600 + 64'(delay));
      step(delay);
      read(2, ADDR_RESULT, a);
      wait_idle("read events: count");
      if (sample_cycle[a] == dec_cycle[a]) met_count++;
      push_job(DJ_RELEASE, 5, 0, 0, OUT_RELEASED, 1'b1, '0, 64'h6000 + 64'(delay));
      wait_idle("read events: count release");

      arrive(a, 6, 64'h700 + 64'(delay));
      step(delay);
      read(3, ADDR_RESULT, a);
      wait_idle("read events: refusal");
      if (sample_cycle[a] == dec_cycle[a]) met_refuse++;
      if (member[a].result != 64'h6000 + 64'(delay))
        fail("read events: refusal dropped the result");
    end
    group_refuse[6] = OUT_NONE;
    defaults();
    if (met_release == 0 || met_count == 0 || met_refuse == 0)
      fail(
          $sformatf(
          "read events: met release %0d, count %0d, refusal %0d", met_release, met_count, met_refuse
          ));
    $display("test read_events done (met release %0d, count %0d, refusal %0d)", met_release,
             met_count, met_refuse);
  endtask

  // A member's result read waits behind fold reads while the same member arrives and another
  // member's release takes the row it dropped.
  task automatic test_read_race();
    int reused;
    int runs;
    reused = 0;
    runs   = 0;
    for (int early = -2; early <= 6; early++) begin
      for (int late = -3; late <= 5; late++) begin
        int x;
        int y;
        x = row_holder(0);
        if (x < 0) fail("read race: row 0 is not held");
        y = mi(x + 1);
        if (member[x].pending || member[y].pending) fail("read race: members busy");

        arrive(y, own_group(y), 64'h900);
        wait_idle("read race: other member counted");
        fold_rd_pct = 100;
        for (int t = 0; t <= 12; t++) begin
          if (t == 6 - early) arrive(x, own_group(x), 64'h901);
          if (t == 6) read(4, ADDR_RESULT, x);
          if (t == 6 + late) begin
            push_job(DJ_RELEASE, own_group(y), 0, 0, OUT_RELEASED, 1'b1, '0, 64'hC000 + 64'(runs));
          end
          step();
        end
        wait_idle("read race");
        fold_rd_pct = 20;
        runs++;

        // the read was accepted before the drop and sampled after the row went to the other member
        if (member[y].row == 0 && dec_cycle[x] < rel_cycle && rel_cycle <= sample_cycle[x] &&
            ar_cycle < dec_cycle[x])
          reused++;
        release_own(x, 64'hD000 + 64'(runs));
        read(5, ADDR_RESULT, x);
        read(6, ADDR_RESULT, y);
        wait_idle("read race: results");
      end
    end
    defaults();
    if (reused == 0) fail("read race: no read waited while its row was reused");
    $display("test read_race done (%0d runs, %0d with the row reused under a waiting read)", runs,
             reused);
  endtask

  // result reads and release writes behind a table kept busy by the fold
  task automatic test_read_wait();
    int unsigned seen_max;
    fold_rd_pct = 100;
    fold_wr_pct = 100;
    seen_max = 0;
    for (int m = 0; m < NUM_MEMBERS; m++) begin
      read(7, ADDR_RESULT, m);
      wait_idle("read wait");
      if (read_latency != READ_LATENCY_MAX)
        fail($sformatf(
             "read wait: %0d cycles behind fold reads, expected %0d", read_latency, READ_LATENCY_MAX
             ));
    end
    // a read behind another one waits for it and its own refusals
    for (int m = 0; m < NUM_MEMBERS; m++) begin
      read(7, ADDR_RESULT, m);
      read(8, ADDR_RESULT, mi(m + 1));
      wait_idle("read wait, two reads");
      if (read_latency > READ_LATENCY_MAX + TABLE_WAIT_MAX + 1)
        fail($sformatf("read wait: second read took %0d cycles", read_latency));
    end

    arrive(9, own_group(mi(9)), 64'h99);
    wait_idle("read wait: arrival");
    release_own(mi(9), 64'h9999);
    if (rel_cycle - rel_valid_cycle != TABLE_WAIT_MAX) fail("read wait: release write wait");

    fold_rd_pct = 0;
    for (int m = 0; m < NUM_MEMBERS; m++) begin
      read(8, ADDR_RESULT, m);
      wait_idle("read wait, idle table");
      if (read_latency != READ_LATENCY_MIN) fail("read wait: idle table");
    end

    fold_rd_pct = 60;
    for (int i = 0; i < 4 * NUM_MEMBERS; i++) begin
      read(9, ADDR_RESULT, $urandom_range(NUM_MEMBERS - 1));
      wait_idle("read wait, random fold");
      if (read_latency < READ_LATENCY_MIN || read_latency > READ_LATENCY_MAX)
        fail($sformatf("read wait: %0d cycles", read_latency));
      if (read_latency > seen_max) seen_max = read_latency;
    end
    defaults();
    $display("test read_wait done (behind random fold reads at most %0d cycles)", seen_max);
  endtask

  // A release of one waiting and one plain member, with a status read of either member sampled in
  // the cycle after it. The word must show the outcome, the wait flag and the wake line that the
  // release set, never pending cleared beside an older outcome.
  task automatic test_release_status();
    int members[2];
    int hits[2];
    members[0] = mi(40);
    members[1] = mi(41);
    hits = '{0, 0};
    fold_rd_pct = 0;
    fold_wr_pct = 0;
    group_epoch[47] = 3'd5;
    group_sense[47] = 1'b1;
    for (int target = 0; target < 2; target++) begin
      for (int offset = -4; offset <= 4; offset++) begin
        int first;
        int m;
        member_status_t word;
        m = members[target];
        arrive(members[0], 47, 64'h4700 + 64'(offset), 1'b1);
        arrive(members[1], 47, 64'h4780 + 64'(offset), 1'b0);
        wait_idle("release status: arrivals");
        first = r_log.size();
        if (offset < 0) begin
          read(target, ADDR_STATUS, m);
          step(-offset);
          push_job(DJ_RELEASE, 47, 5, 1, OUT_RELEASED, 1'b1, '0, 64'h47);
        end else begin
          push_job(DJ_RELEASE, 47, 5, 1, OUT_RELEASED, 1'b1, '0, 64'h47);
          step(offset);
          read(target, ADDR_STATUS, m);
        end
        wait_idle("release status");
        if (r_log.size() != first + 1) fail("release status: read lost");
        if (sample_cycle[m] != rel_cycle + 1) continue;
        hits[target]++;
        word = member_status_t'(r_log[first].data);
        if (word.pending || word.counted || word.outcome != OUT_RELEASED ||
            word.waiting != (target == 0) || word.wake != (target == 0) ||
            word.group != FLIT_GROUP_W'(47) || word.epoch != 3'd5 || !word.sense)
          fail($sformatf("release status: member %0d read %h after the release", m, word));
        read_members(40, 41);
      end
    end
    defaults();
    if (hits[0] == 0 || hits[1] == 0)
      fail($sformatf(
           "release status: reads in the cycle after the release %0d and %0d", hits[0], hits[1]));
    $display("test release_status done (%0d and %0d reads in the cycle after the release)",
             hits[0], hits[1]);
  endtask

  // a release meets a refusal of another member, and each takes its own outcome
  task automatic test_release_refusal();
    int a;
    int c;
    int unsigned meetings;
    a = mi(42);
    c = mi(43);
    meetings = release_refusal_meetings;
    group_epoch[48] = 3'd2;
    group_sense[48] = 1'b0;
    group_refuse[49] = OUT_REF_TENANT;
    for (int offset = -4; offset <= 4; offset++) begin
      arrive(a, 48, 64'h4800 + 64'(offset), 1'b1);
      wait_idle("release refusal: arrival");
      if (offset < 0) begin
        arrive(c, 49, 64'h4900);
        step(-offset);
        push_job(DJ_RELEASE, 48, 2, 1'b0, OUT_RELEASED, 1'b1, '0, 64'h48 + 64'(offset));
      end else begin
        push_job(DJ_RELEASE, 48, 2, 1'b0, OUT_RELEASED, 1'b1, '0, 64'h48 + 64'(offset));
        step(offset);
        arrive(c, 49, 64'h4900);
      end
      wait_idle("release refusal");
      if (member[a].outcome != OUT_RELEASED || member[c].outcome != OUT_REF_TENANT)
        fail("release refusal: outcomes");
      read_members(42, 43);
    end
    group_refuse[49] = OUT_NONE;
    if (release_refusal_meetings == meetings) fail("release refusal: the two never met");
    $display("test release_refusal done (%0d meetings)", release_refusal_meetings - meetings);
  endtask

  // DR-34: an abort held in the fan-out behind another group's release, while a replaying child
  // port keeps that release at the head, reaches the members only after the group was re-armed
  // and a member was counted in the new episode. It applies to the member counted at its own
  // epoch and leaves the new episode's member counted.
  task automatic test_late_abort();
    int a;
    int b;
    int g;
    int h;
    a = mi(50);
    b = mi(51);
    g = 30;
    h = 31;
    fold_rd_pct = 0;
    fold_wr_pct = 0;
    if (member[a].pending || member[b].pending) fail("late abort: members busy");
    group_epoch[g]  = 3'd4;
    group_sense[g]  = 1'b1;
    group_refuse[g] = OUT_NONE;
    arrive(a, g, 64'hA50, 1'b1);
    wait_idle("late abort: first episode");
    if (!member[a].counted) fail("late abort: member not counted");

    // a release of another group whose flit waits for child port 0, and the abort behind it
    child_ready = 4'b1110;
    push_job(DJ_RELEASE, h, 0, 0, OUT_RELEASED, 1'b1, 4'b0001, 64'h31);
    push_job(DJ_ABORT, g, 4, 1, OUT_ABORT_TIMEOUT, 1'b1, '0, 64'h0);

    // the group is aborted, refuses the next arrival, and is re-armed at epoch 5
    group_refuse[g] = OUT_REF_ABORTED;
    arrive(b, g, 64'hB51, 1'b1);
    step(20);
    if (member[b].pending || member[b].outcome != OUT_REF_ABORTED)
      fail("late abort: arrival not refused");
    group_refuse[g] = OUT_NONE;
    group_epoch[g]  = 3'd5;
    group_sense[g]  = 1'b0;
    arrive(b, g, 64'hB52, 1'b1);
    step(20);
    if (!member[b].counted || !member[a].counted || job_model.size() != 2)
      fail("late abort: the abort did not wait");
    read(1, ADDR_STATUS, a);
    read(2, ADDR_STATUS, b);
    step(10);

    // the port comes back and the late abort applies
    child_ready = '1;
    wait_idle("late abort");
    if (member[a].counted || member[a].pending || member[a].outcome != OUT_ABORT_TIMEOUT)
      fail("late abort: the member of the aborted episode");
    if (!member[b].counted || !member[b].pending || member[b].epoch != 3'd5)
      fail("late abort: the member of the new episode was touched");
    read_members(50, 51);

    // the new episode releases its member alone
    release_members(g, 5, 0, 64'h5151);
    if (member[b].outcome != OUT_RELEASED || member[b].result != 64'h5151 || !member[b].wake)
      fail("late abort: release of the new episode");
    read_members(50, 51);
    defaults();
    $display("test late_abort done");
  endtask

  // DR-38: a result read granted in the cycle in which the engine counts the member's next
  // arrival registers the row index that the count frees, and another member's release takes that
  // row right after. The read returns the row's value from before the release, never the other
  // release's result.
  task automatic test_read_drop();
    int aligned;
    int runs;
    aligned = 0;
    runs = 0;
    fold_rd_pct = 0;
    fold_wr_pct = 0;
    for (int early = 0; early <= 8; early++) begin
      for (int late = 0; late <= 4; late++) begin
        int x;
        int y;
        logic [DATA_W-1:0] old_result;
        x = row_holder(0);
        if (x < 0) fail("read drop: row 0 is not held");
        // the next idle member after the holder, since earlier tests leave some members pending
        y = mi(x + 1);
        while (member[y].pending) y = mi(y + 1);
        if (member[x].pending || y == x) fail("read drop: members busy");
        old_result = member[x].result;

        arrive(y, own_group(y), 64'h700);
        wait_idle("read drop: other member counted");
        for (int t = 0; t <= 14; t++) begin
          if (t == 2) arrive(x, own_group(x), 64'h701);
          if (t == 2 + early) read(4, ADDR_RESULT, x);
          if (t == 4 + early + late) begin
            push_job(DJ_RELEASE, own_group(y), 0, 0, OUT_RELEASED, 1'b1, '0, 64'hE000 + 64'(runs));
          end
          step();
        end
        wait_idle("read drop");
        runs++;

        // the read was granted in the cycle of the count, and the freed row went to the other
        // member while the read's data was on its way
        if (dec_cycle[x] == sample_cycle[x] && member[y].row == 0 && rel_cycle > dec_cycle[x] &&
            rel_cycle <= dec_cycle[x] + 3) begin
          aligned++;
          if (r_log[r_log.size()-1].data != old_result)
            fail($sformatf("read drop: read returned %h, expected %h", r_log[r_log.size()-1].data,
                           old_result));
        end
        release_own(x, 64'hF000 + 64'(runs));
        read(5, ADDR_RESULT, x);
        read(6, ADDR_RESULT, y);
        wait_idle("read drop: results");
      end
    end
    defaults();
    if (aligned == 0) fail("read drop: no read was granted in the cycle of the count");
    $display("test read_drop done (%0d runs, %0d granted in the cycle of the count)", runs,
             aligned);
  endtask

  task automatic test_reset();
    engine_on = 1'b0;
    for (int m = 10; m < 14; m++) arrive(m, 61, 64'(m), 1'b1, m);
    read(3, ADDR_STATUS, mi(10));
    step(5);
    rst_n = 1'b0;
    aw_queue.delete();
    w_queue.delete();
    ar_queue.delete();
    job_queue.delete();
    mark_queue.delete();
    step(1);
    model_reset();
    step(3);
    rst_n = 1'b1;

    // an access in the first cycle after reset
    engine_on = 1'b1;
    arrive(10, 61, 64'hA10, 1'b1, 5);
    read(6, ADDR_STATUS, mi(11));
    wait_idle("after reset");
    expect_b(1, 0, "after reset");
    release_members(61, 0, 0, 64'h61);
    read_members(10, 11);
    $display("test reset done");
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("verilator+seed+%d", seed)) seed = 1;
    void'($urandom(seed));
    for (int g = 0; g < NUM_GROUPS; g++) begin
      group_refuse[g] = OUT_NONE;
      group_epoch[g]  = '0;
      group_sense[g]  = 1'b0;
    end
    awvalid = 1'b0;
    wvalid = 1'b0;
    arvalid = 1'b0;
    bready = 1'b0;
    rready = 1'b0;
    ev_pop = 1'b0;
    dec_valid = 1'b0;
    mark_valid = 1'b0;
    dj_valid = 1'b0;
    dec = '0;
    dj = '0;
    awid = '0;
    awaddr = '0;
    awlen = '0;
    awsize = '0;
    awburst = '0;
    awuser = '0;
    wdata = '0;
    wstrb = '0;
    wlast = 1'b0;
    arid = '0;
    araddr = '0;
    arlen = '0;
    arsize = '0;
    arburst = '0;
    aruser = '0;
    mark_group = '0;
    ev_valid_prev = 1'b0;
    rel_valid_prev = 1'b0;
    wake_prev = '0;
    read_latency_max = 0;
    rel_wait_max = 0;
    defaults();
    model_reset();
    rst_n = 1'b0;
    step(4);
    rst_n = 1'b1;
    step(2);

    test_decode_errors();
    test_busy();
    test_b_order();
    test_decisions();
    test_marking();
    test_release_abort();
    test_wake();
    test_w_limit();
    test_fanout();
    test_latency();
    test_park_release();
    test_all_rows();
    test_read_events();
    test_read_race();
    test_read_wait();
    test_release_status();
    test_release_refusal();
    test_late_abort();
    test_read_drop();
    test_reset();
    $display(
        "fold reads %0d, result reads refused %0d times, release writes %0d times, releases beside a refusal %0d times",
        fold_reads, result_read_refusals, release_write_refusals, release_refusal_meetings);
    $display("longest read from AR to R valid %0d cycles, longest release wait %0d cycles",
             read_latency_max, rel_wait_max);
    if (result_read_refusals == 0) fail("no result read ever waited for a fold read");
    if (release_write_refusals == 0) fail("no release write ever waited for a fold write");
    $display("PASS tb_arrival");
    $finish;
  end

endmodule
