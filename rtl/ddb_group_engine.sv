`include "ddb_assert.svh"

module ddb_group_engine
  import ddb_pkg::*;
(
    input logic clk_i,
    // disable iff in the assertion macros reads the reset as a plain signal
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // scheduler
    input  logic   ev_valid_i,
    input  event_t ev_i,
    input  logic   ev_up_i,
    input  logic   ev_dj_i,
    // the scheduler knows that the event cannot complete its group
    input  logic   ev_open_i,
    output logic   retire_up_o,
    output logic   retire_dj_o,

    // group and count of the latest event that wrote the table, for the scheduler's holds
    output logic [  GROUP_W-1:0] report_group_o,
    output logic [MISSING_W-1:0] report_missing_o,
    // count read by the event at s1, for the scheduler's next slot
    output logic [MISSING_W-1:0] read_missing_o,

    // link heads, for the operand and decision of an early message
    input logic [NUM_PORTS-1:0][DATA_W-1:0] rx_operand_i,
    input logic [NUM_PORTS-1:0]             rx_commit_i,

    // hub state
    input logic [      TICK_W-1:0]             tick_i,
    input logic [NUM_TIMEOUTS-1:0][TICK_W-1:0] timeout_i,
    input logic                                route_i,
    input logic [   NUM_PORTS-1:0]             link_active_i,
    input logic [   NUM_PORTS-1:0]             port_fault_i,

    // results
    output logic                        init_done_o,
    output logic                        arr_dec_valid_o,
    output arr_decision_t               arr_dec_o,
    output logic                        mark_valid_o,
    output logic          [GROUP_W-1:0] mark_group_o,
    output logic                        up_valid_o,
    output msg_t                        up_msg_o,
    output logic                        dj_valid_o,
    output down_job_t                   dj_o,
    output logic                        fold_valid_o,
    output fold_job_t                   fold_o,
    output logic                        cmd_resp_valid_o,
    output cmd_resp_t                   cmd_resp_o,
    output logic                        stale_o,
    output logic                        proto_err_o,
    output logic                        timeout_abort_o,

    // ports that an event in the pipeline has decided, or may yet decide, to send a message on
    output logic                    parent_hold_o,
    output logic [NUM_CHILDREN-1:0] child_hold_o
);

  localparam int unsigned MEMBER_LEVELS = $clog2(NUM_MEMBERS);
  localparam int unsigned MEMBER_COUNT_W = MEMBER_LEVELS + 1;
  localparam logic [MISSING_W-1:0] MISSING_MAX = '1;

  // init sweep
  logic                               init_busy_q;
  logic          [       GROUP_W-1:0] init_addr_q;

  // group table
  logic                               sram_req;
  logic                               sram_we;
  logic          [       GROUP_W-1:0] sram_addr;
  logic          [        SRAM_W-1:0] sram_wdata;
  logic          [        SRAM_W-1:0] sram_rdata;

  // read data and forwarding
  logic                               s1_valid_q;
  logic                               s1_forward;
  entry_t                             s1_entry;
  logic          [MEMBER_COUNT_W-1:0] s1_member_count;
  logic          [       COUNT_W-1:0] s1_reload;
  ev_arrival_t                        s1_arrival;
  logic          [  MEMBER_IDX_W-1:0] s1_member;
  logic                               s1_member_in;
  logic                               s1_fault;
  logic                               s1_parent_valid;
  logic          [        PORT_W-1:0] s1_parent_port;
  logic                               s1_parent_live;
  logic          [  NUM_CHILDREN-1:0] s1_children;

  // combine
  logic                               s2_valid_q;
  event_t                             s2_event_q;
  entry_t                             s2_entry_q;
  logic          [       COUNT_W-1:0] s2_reload_q;
  logic                               s2_member_in_q;
  logic                               s2_fault_q;
  logic          [        PORT_W-1:0] s2_parent_port_q;
  logic                               s2_parent_live_q;
  logic                               s2_up_q;
  logic                               s2_dj_q;
  logic          [        DATA_W-1:0] s2_operand;
  logic          [        DATA_W-1:0] s2_combined;

  // early message
  logic          [     NUM_PORTS-1:0] s2_early_port_q;
  logic                               s2_early;
  logic          [        DATA_W-1:0] s2_early_operand;
  logic                               s2_kill;
  logic                               s2_live;
  event_t                             s2_event;

  entry_t                             next_entry;
  logic                               next_write;
  logic          [        DATA_W-1:0] next_result;
  logic                               next_arr;
  arr_decision_t                      next_dec;
  logic                               next_mark;
  logic                               next_up;
  flit_type_e                         next_up_type;
  logic                               next_dj;
  dj_kind_e                           next_dj_kind;
  outcome_e                           next_dj_outcome;
  logic                               next_dj_local;
  logic          [  NUM_CHILDREN-1:0] next_dj_ports;
  logic                               next_fold;
  logic                               next_fold_complete;
  logic                               next_cmd;
  logic                               next_cmd_ok;
  logic                               next_stale;
  logic                               next_proto;
  logic                               next_timeout;

  // write and outputs
  logic                               s3_valid_q;
  logic                               s3_kill_q;
  logic                               s3_write_q;
  logic                               s3_arr_q;
  logic                               s3_mark_q;
  logic                               s3_up_q;
  logic                               s3_dj_q;
  logic                               s3_cmd_q;
  logic                               s3_fold_q;
  logic                               s3_fold_complete_q;
  logic                               s3_fold_send_q;
  logic          [          FP_W-1:0] s3_fold_operand_q;
  logic                               s3_stale_q;
  logic                               s3_proto_q;
  logic                               s3_timeout_q;
  logic                               s3_resv_up_q;
  logic                               s3_resv_dj_q;
  logic          [       GROUP_W-1:0] s3_group_q;
  entry_t                             s3_entry_q;
  logic          [        DATA_W-1:0] s3_result_q;
  arr_decision_t                      s3_dec_q;
  flit_type_e                         s3_up_type_q;
  dj_kind_e                           s3_dj_kind_q;
  outcome_e                           s3_dj_outcome_q;
  logic                               s3_dj_local_q;
  logic          [  NUM_CHILDREN-1:0] s3_dj_ports_q;
  logic                               s3_cmd_ok_q;
  logic          [       EPOCH_W-1:0] s3_epoch_q;
  logic                               s3_sense_q;

  // count report
  logic          [       GROUP_W-1:0] report_group_q;
  logic          [     MISSING_W-1:0] report_missing_q;
  logic          [     MISSING_W-1:0] next_missing;

  // init sweep, every entry DISABLED before the first event
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_busy_q <= 1'b1;
      init_addr_q <= '0;
    end else if (init_busy_q) begin
      init_addr_q <= init_addr_q + GROUP_W'(1);
      if (init_addr_q == GROUP_W'(NUM_GROUPS - 1)) begin
        init_busy_q <= 1'b0;
      end
    end
  end

  assign init_done_o = !init_busy_q;

  // table port: reads on one phase, writes on the other
  assign sram_req = init_busy_q || ev_valid_i || s3_write_q;
  assign sram_we = init_busy_q || s3_write_q;
  assign sram_addr = init_busy_q ? init_addr_q : (s3_write_q ? s3_group_q : ev_i.group);
  assign sram_wdata = init_busy_q ? '0 : SRAM_W'(s3_entry_q);

  ddb_sram_sp #(
      .DEPTH(NUM_GROUPS),
      .WIDTH(SRAM_W)
  ) u_table (
      .clk_i  (clk_i),
      .req_i  (sram_req),
      .we_i   (sram_we),
      .addr_i (sram_addr),
      .wdata_i(sram_wdata),
      .rdata_o(sram_rdata)
  );

  // s1: read data, forwarded from the write in flight
  assign s1_forward = s3_write_q && (s3_group_q == ev_i.group);
  assign s1_entry   = s1_forward ? s3_entry_q : entry_t'(sram_rdata[ENTRY_W-1:0]);

  // reload count, as an adder tree over the member mask
  logic [MEMBER_LEVELS:0][NUM_MEMBERS-1:0][MEMBER_COUNT_W-1:0] member_tree;

  always_comb begin
    member_tree = '0;
    for (int node = 0; node < NUM_MEMBERS; node++) begin
      member_tree[0][node] = MEMBER_COUNT_W'(s1_entry.member_mask[node]);
    end
    for (int level = 1; level <= MEMBER_LEVELS; level++) begin
      for (int node = 0; node < (NUM_MEMBERS >> level); node++) begin
        member_tree[level][node] = member_tree[level-1][2*node] + member_tree[level-1][2*node+1];
      end
    end
  end

  assign s1_member_count = member_tree[MEMBER_LEVELS][0];
  assign s1_reload = COUNT_W'(s1_member_count) + COUNT_W'($countones(s1_entry.child_mask));

  assign s1_arrival = ev_arrival_t'(ev_i.ctrl[EV_ARRIVAL_W-1:0]);
  assign s1_member = s1_arrival.member;
  assign s1_member_in = (32'(s1_member) < NUM_MEMBERS) && s1_entry.member_mask[s1_member[MEMBER_W-1:0]];

  ddb_port_map u_port_map (
      .child_mask_i  (s1_entry.child_mask),
      .root_i        (s1_entry.root),
      .route_i       (route_i),
      .link_active_i (link_active_i),
      .port_fault_i  (port_fault_i),
      .parent_valid_o(s1_parent_valid),
      .parent_port_o (s1_parent_port),
      .parent_live_o (s1_parent_live),
      .children_o    (s1_children),
      .fault_o       (s1_fault)
  );

  // s2: early message
  // The operand of an early message comes straight from its link head, through a one-hot port
  // select set up at s1. The commit bit only gates the s3 enables, so it stays off the data path.
  assign s2_early = |s2_early_port_q;

  always_comb begin
    s2_early_operand = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      s2_early_operand = s2_early_operand | ({DATA_W{s2_early_port_q[port]}} & rx_operand_i[port]);
    end
  end

  assign s2_kill = s2_early && !(|(s2_early_port_q & rx_commit_i));
  assign s2_live = s2_valid_q && !s2_kill;

  always_comb begin
    s2_event = s2_event_q;
    if (s2_early) begin
      s2_event.payload = s2_early_operand;
    end
  end

  // s2: combine and next entry
  assign s2_operand = s2_event.payload;

  ddb_combine_alu u_alu (
      .op_i     (s2_entry_q.op),
      .acc_i    (s2_entry_q.acc),
      .operand_i(s2_operand),
      .result_o (s2_combined)
  );

  ddb_engine_update u_update (
      .valid_i        (s2_valid_q),
      .event_i        (s2_event),
      .entry_i        (s2_entry_q),
      .reload_i       (s2_reload_q),
      .member_in_i    (s2_member_in_q),
      .fault_i        (s2_fault_q),
      .parent_port_i  (s2_parent_port_q),
      .parent_open_i  (s2_up_q && s2_parent_live_q),
      .combined_i     (s2_combined),
      .tick_i         (tick_i),
      .timeout_i      (timeout_i),
      .entry_o        (next_entry),
      .write_o        (next_write),
      .result_o       (next_result),
      .arr_o          (next_arr),
      .dec_o          (next_dec),
      .mark_o         (next_mark),
      .up_o           (next_up),
      .up_type_o      (next_up_type),
      .dj_o           (next_dj),
      .dj_kind_o      (next_dj_kind),
      .dj_outcome_o   (next_dj_outcome),
      .dj_local_o     (next_dj_local),
      .dj_ports_o     (next_dj_ports),
      .fold_o         (next_fold),
      .fold_complete_o(next_fold_complete),
      .cmd_o          (next_cmd),
      .cmd_ok_o       (next_cmd_ok),
      .stale_o        (next_stale),
      .proto_o        (next_proto),
      .timeout_o      (next_timeout)
  );

  // pipeline control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s2_early_port_q <= '0;
      s3_valid_q <= 1'b0;
      s3_kill_q <= 1'b0;
      s3_write_q <= 1'b0;
      s3_arr_q <= 1'b0;
      s3_mark_q <= 1'b0;
      s3_up_q <= 1'b0;
      s3_dj_q <= 1'b0;
      s3_cmd_q <= 1'b0;
      s3_fold_q <= 1'b0;
      s3_fold_complete_q <= 1'b0;
      s3_stale_q <= 1'b0;
      s3_proto_q <= 1'b0;
      s3_timeout_q <= 1'b0;
      s3_resv_up_q <= 1'b0;
      s3_resv_dj_q <= 1'b0;
      s3_group_q <= '0;
    end else begin
      s1_valid_q <= ev_valid_i;
      s2_valid_q <= s1_valid_q;
      if (s1_valid_q) begin
        s2_early_port_q <= (ev_i.kind == EV_MSG) && ev_i.early ? NUM_PORTS'(1) << ev_i.port : '0;
      end
      s3_valid_q <= s2_valid_q;
      // a killed message keeps only its reservations, which are returned at s3
      s3_kill_q <= s2_valid_q && s2_kill;
      s3_write_q <= s2_live && next_write;
      s3_arr_q <= s2_live && next_arr;
      s3_mark_q <= s2_live && next_mark;
      // an up message leaves only with its reservation and only to a live parent link
      s3_up_q <= s2_live && next_up && s2_up_q && s2_parent_live_q;
      s3_dj_q <= s2_live && next_dj;
      s3_cmd_q <= s2_live && next_cmd;
      s3_fold_q <= s2_live && next_fold;
      s3_fold_complete_q <= s2_live && next_fold_complete;
      s3_stale_q <= s2_live && next_stale;
      s3_proto_q <= s2_live && next_proto;
      s3_timeout_q <= s2_live && next_timeout;
      s3_resv_up_q <= s2_valid_q && s2_up_q;
      s3_resv_dj_q <= s2_valid_q && s2_dj_q;
      s3_group_q <= s2_event_q.group;
    end
  end

  // pipeline data
  // Each stage's data is used only in the cycle its valid bit is set, so the registers load in
  // every cycle. The event and the read data stay in place for the cycle of s1, and the
  // forwarding and the outputs are qualified by the s3 valid bits.
  always_ff @(posedge clk_i) begin
    s2_event_q <= ev_i;
    s2_entry_q <= s1_entry;
    s2_reload_q <= s1_reload;
    s2_member_in_q <= s1_member_in;
    s2_fault_q <= s1_fault;
    s2_parent_port_q <= s1_parent_port;
    s2_parent_live_q <= s1_parent_live;
    s2_up_q <= ev_up_i;
    s2_dj_q <= ev_dj_i;
    s3_entry_q <= next_entry;
    s3_result_q <= next_result;
    s3_dec_q <= next_dec;
    s3_up_type_q <= next_up_type;
    s3_dj_kind_q <= next_dj_kind;
    s3_dj_outcome_q <= next_dj_outcome;
    s3_dj_local_q <= next_dj_local;
    s3_dj_ports_q <= next_dj_ports;
    s3_cmd_ok_q <= next_cmd_ok;
    s3_epoch_q <= s2_entry_q.epoch;
    s3_sense_q <= s2_entry_q.sense;
    // a completion is sent up only when the event held its up slot towards a live parent
    s3_fold_send_q <= s2_entry_q.root || (s2_up_q && s2_parent_live_q);
    s3_fold_operand_q <= s2_operand[FP_W-1:0];
  end

  // count report, kept from the latest event that wrote the table
  // Only a write changes a count, so the report stays exact for its group until the next write,
  // whatever other events pass in between.
  assign next_missing = (next_entry.counter > COUNT_W'(MISSING_MAX)) ? MISSING_MAX :
      MISSING_W'(next_entry.counter);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      report_group_q   <= '0;
      report_missing_q <= '0;
    end else if (s2_live && next_write) begin
      report_group_q   <= s2_event_q.group;
      report_missing_q <= next_missing;
    end
  end

  assign report_group_o = report_group_q;
  assign report_missing_o = report_missing_q;

  // The scheduler's slot after a grant falls in that event's s1, so it takes the count read there,
  // forwarding included, straight from the table output.
  assign read_missing_o = (s1_entry.counter > COUNT_W'(MISSING_MAX)) ? MISSING_MAX :
      MISSING_W'(s1_entry.counter);

  // s3 outputs
  // the fold sequencer keeps the slot of a completion it is going to send and retires it itself
  logic fold_keeps_up;
  logic fold_keeps_dj;

  assign fold_keeps_up = s3_fold_complete_q && !s3_entry_q.root && s3_fold_send_q;
  assign fold_keeps_dj = s3_fold_complete_q && s3_entry_q.root;
  assign retire_up_o = s3_resv_up_q && !fold_keeps_up;
  assign retire_dj_o = s3_resv_dj_q && !fold_keeps_dj;

  assign arr_dec_valid_o = s3_arr_q;
  assign arr_dec_o = s3_dec_q;

  assign mark_valid_o = s3_mark_q;
  assign mark_group_o = s3_group_q;

  assign up_valid_o = s3_up_q;
  always_comb begin
    up_msg_o = '0;
    up_msg_o.ftype = s3_up_type_q;
    up_msg_o.group = FLIT_GROUP_W'(s3_group_q);
    up_msg_o.sense = s3_sense_q;
    up_msg_o.epoch = s3_epoch_q;
    up_msg_o.op = s3_entry_q.op;
    up_msg_o.operand = s3_result_q;
  end

  assign dj_valid_o = s3_dj_q;
  always_comb begin
    dj_o = '0;
    dj_o.kind = s3_dj_kind_q;
    dj_o.group = s3_group_q;
    dj_o.epoch = s3_epoch_q;
    dj_o.sense = s3_sense_q;
    dj_o.outcome = s3_dj_outcome_q;
    dj_o.local_members = s3_dj_local_q;
    dj_o.child_ports = s3_dj_ports_q;
    dj_o.op = s3_entry_q.op;
    dj_o.result = s3_result_q;
  end

  assign fold_valid_o = s3_fold_q;
  always_comb begin
    fold_o = '0;
    fold_o.group = s3_group_q;
    fold_o.epoch = s3_epoch_q;
    fold_o.sense = s3_sense_q;
    fold_o.member_mask = s3_entry_q.member_mask;
    fold_o.fmt = op_fold_fmt(s3_entry_q.op);
    fold_o.count = s3_arr_q;
    fold_o.member = s3_dec_q.member[MEMBER_W-1:0];
    fold_o.operand = s3_fold_operand_q;
    fold_o.complete = s3_fold_complete_q;
    fold_o.root = s3_entry_q.root;
    fold_o.send = s3_fold_send_q;
    fold_o.child_mask = s3_entry_q.child_mask;
    fold_o.acc = s3_result_q;
    fold_o.park = s3_entry_q.park;
  end

  assign cmd_resp_valid_o = s3_cmd_q;
  assign cmd_resp_o.ok = s3_cmd_ok_q;
  assign cmd_resp_o.entry = s3_entry_q;

  assign stale_o = s3_stale_q;
  assign proto_err_o = s3_proto_q;
  assign timeout_abort_o = s3_timeout_q;

  // NULL holds
  // A port is held from s2 for the message that the update has decided to send, through s3, where
  // it goes to the link, the fan-out or the fold. An ARRIVE or a RELEASE needs the hold from s0 to
  // keep a NULL off its first beat, so an event that may complete its group, or a RELEASE from
  // the parent, also holds in s0 and s1. The scheduler's count rules out most arrivals in s0, and
  // the count read rules out the rest in s1. An ABORT is held from its decision only.
  ev_msg_t                    ev_msg;
  logic                       s0_counts;
  logic                       s0_release;
  logic                       s0_may_complete;
  logic                       s1_last;
  logic                       s2_send_up;
  logic                       s2_fold_up;
  logic                       s2_fold_down;
  logic                       s0_parent_hold;
  logic                       s1_parent_hold;
  logic                       s2_parent_hold;
  logic    [NUM_CHILDREN-1:0] s0_child_hold;
  logic    [NUM_CHILDREN-1:0] s1_child_hold;
  logic    [NUM_CHILDREN-1:0] s2_child_hold;

  assign ev_msg = ev_msg_t'(ev_i.ctrl[EV_MSG_W-1:0]);
  assign s0_counts = (ev_i.kind == EV_ARRIVE) || ((ev_i.kind == EV_MSG) &&
      (ev_msg.ftype == FLIT_ARRIVE) && (ev_i.port < PORT_W'(NUM_CHILDREN)));
  assign s0_release = (ev_i.kind == EV_MSG) && (ev_msg.ftype == FLIT_RELEASE) &&
      (ev_i.port >= PORT_W'(NUM_CHILDREN));
  assign s0_may_complete = s0_counts && !ev_open_i;
  assign s1_last = s1_entry.counter == COUNT_W'(1);

  // s0 and s1, the same event on ev_i
  assign s0_parent_hold = ev_valid_i && ev_up_i && s0_may_complete;
  assign s0_child_hold = {NUM_CHILDREN{ev_valid_i && (s0_may_complete || s0_release)}};
  assign s1_parent_hold = s1_valid_q && ev_up_i && s0_may_complete && s1_last && !s1_entry.root;
  assign s1_child_hold = {NUM_CHILDREN{s1_valid_q && ((s0_may_complete && s1_last &&
      s1_entry.root) || s0_release)}} & s1_children;

  // s2, what s3 will send
  assign s2_send_up = s2_live && next_up && s2_up_q && s2_parent_live_q;
  assign s2_fold_up = s2_live && next_fold_complete && !s2_entry_q.root && s2_up_q &&
      s2_parent_live_q;
  assign s2_fold_down = s2_live && next_fold_complete && s2_entry_q.root;
  assign s2_parent_hold = s2_send_up || s2_fold_up;
  assign s2_child_hold = ({NUM_CHILDREN{s2_live && next_dj}} & next_dj_ports) |
      ({NUM_CHILDREN{s2_fold_down}} & s2_entry_q.child_mask);

  assign parent_hold_o = s0_parent_hold || s1_parent_hold || s2_parent_hold || up_valid_o ||
      fold_keeps_up;
  assign child_hold_o = s0_child_hold | s1_child_hold | s2_child_hold |
      ({NUM_CHILDREN{dj_valid_o}} & dj_o.child_ports) |
      ({NUM_CHILDREN{fold_keeps_dj}} & s3_entry_q.child_mask);

  ev_arrival_t s2_arrival;
  ev_msg_t     s2_msg;
  assign s2_arrival = ev_arrival_t'(s2_event_q.ctrl[EV_ARRIVAL_W-1:0]);
  assign s2_msg = ev_msg_t'(s2_event_q.ctrl[EV_MSG_W-1:0]);

  logic unused_engine;
  assign unused_engine = ^{sram_rdata[SRAM_W-1:ENTRY_W], s1_parent_valid, s1_arrival, s2_arrival,
                          s2_msg, ev_msg};

  // pipeline checks
  logic s3_output;
  assign s3_output = arr_dec_valid_o || mark_valid_o || up_valid_o || dj_valid_o || fold_valid_o ||
      cmd_resp_valid_o || stale_o || proto_err_o || timeout_abort_o;

  `DDB_ASSERT(a_one_event_per_two_cycles, ev_valid_i |=> !ev_valid_i)
  `DDB_ASSERT(a_event_after_init, ev_valid_i |-> init_done_o)
  `DDB_ASSERT(a_event_held, ev_valid_i |=> ($stable(ev_i) && $stable(ev_up_i) && $stable(ev_dj_i)))
  `DDB_ASSERT(a_read_not_on_write, ev_valid_i |-> !(s3_write_q || init_busy_q))
  `DDB_ASSERT(a_dj_reserved, dj_valid_o |-> s3_resv_dj_q)
  `DDB_ASSERT(a_up_reserved, up_valid_o |-> s3_resv_up_q)
  `DDB_ASSERT(a_fold_kept_up, fold_keeps_up |-> s3_resv_up_q)
  `DDB_ASSERT(a_fold_alone, fold_valid_o |-> !up_valid_o && !dj_valid_o && !mark_valid_o)
  `DDB_ASSERT(a_fold_count_arrival,
              fold_valid_o && fold_o.count |-> arr_dec_valid_o && arr_dec_o.counted)
  `DDB_ASSERT(a_early_only_msg, (ev_valid_i && ev_i.early) |-> (ev_i.kind == EV_MSG))
  `DDB_ASSERT(a_early_port_onehot, $onehot0(s2_early_port_q))
  // the scheduler reads an arrival's fold bit after every earlier WRITE has its response
  `DDB_ASSERT(
      a_arrival_fold_agrees,
      (s2_valid_q && (s2_event_q.kind == EV_ARRIVE)) |-> (s2_arrival.fold == (FP32_EN && (op_fold_fmt(s2_entry_q.op) != FOLD_NONE))))
  `DDB_ASSERT(a_fold_job_format, fold_valid_o |-> fold_o.fmt != FOLD_NONE)
  `DDB_ASSERT(a_killed_writes_nothing, s3_kill_q |-> !s3_write_q && !s1_forward)
  `DDB_ASSERT(a_killed_emits_nothing, s3_kill_q |-> !s3_output)
  `DDB_ASSERT(a_killed_returns_slots,
              s3_kill_q |-> (retire_up_o == s3_resv_up_q) && (retire_dj_o == s3_resv_dj_q))
  `DDB_ASSERT(a_one_output_per_event, s3_valid_q |-> $onehot0({s3_arr_q, s3_cmd_q, s3_stale_q,
                                                               s3_proto_q}))
  `DDB_ASSERT_KNOWN(a_known_valids, {arr_dec_valid_o, mark_valid_o, up_valid_o, dj_valid_o,
                                     cmd_resp_valid_o, stale_o, proto_err_o, timeout_abort_o})

  // episode invariants on the entry as it enters the combine stage
  `DDB_ASSERT(
      a_children_in_mask,
      (s2_valid_q && (s2_entry_q.state == GS_ACTIVE)) |-> ((s2_entry_q.child_arrived & ~s2_entry_q.child_mask) == '0))
  `DDB_ASSERT(
      a_counter_within_reload,
      (s2_valid_q && (s2_entry_q.state == GS_ACTIVE)) |-> (32'(s2_entry_q.counter) + $countones
      (s2_entry_q.child_arrived) <= 32'(s2_reload_q)))
  `DDB_ASSERT(
      a_counter_covers_children,
      (s2_valid_q && (s2_entry_q.state == GS_ACTIVE)) |-> (32'(s2_entry_q.counter) >= $countones
      (s2_entry_q.child_mask & ~s2_entry_q.child_arrived)))
  `DDB_ASSERT(
      a_armed_only_open,
      (s2_valid_q && s2_entry_q.armed) |-> ((s2_entry_q.state == GS_ACTIVE) && (s2_entry_q.counter != '0)))
  `DDB_ASSERT(a_write_reported, s3_write_q |-> (report_group_q == s3_group_q))
  `DDB_ASSERT(a_up_held, up_valid_o |-> parent_hold_o)
  `DDB_ASSERT(a_up_decided_held, s2_send_up |=> up_valid_o)
  `DDB_ASSERT(a_arrive_lead, (up_valid_o && (up_msg_o.ftype == FLIT_ARRIVE)) |-> $past
                             (parent_hold_o, 1) && $past(parent_hold_o, 2) && $past
                             (parent_hold_o, 3))
  `DDB_ASSERT(a_release_lead,
              (dj_valid_o && (dj_o.kind == DJ_RELEASE)) |-> ((dj_o.child_ports & ~($past
              (child_hold_o, 1) & $past(child_hold_o, 2) & $past(child_hold_o, 3))) == '0))
  `DDB_ASSERT(a_fold_up_lead, fold_keeps_up |-> $past(parent_hold_o, 1) && $past(parent_hold_o, 2)
                              && $past(parent_hold_o, 3))
  `DDB_ASSERT(a_fold_down_lead, fold_keeps_dj |-> ((s3_entry_q.child_mask & ~($past(child_hold_o, 1)
                                & $past(child_hold_o, 2) & $past(child_hold_o, 3))) == '0))
  `DDB_ASSERT(a_dj_held, dj_valid_o |-> ((dj_o.child_ports & ~child_hold_o) == '0))
  `DDB_COVER(c_forward, s1_valid_q && s1_forward)
  `DDB_COVER(c_early_commit, s2_valid_q && s2_early && !s2_kill)
  `DDB_COVER(c_early_kill, s2_valid_q && s2_kill)
  `DDB_COVER(c_kill_between_forwards, s3_kill_q && s1_valid_q && (ev_i.group == s3_group_q))
  `DDB_COVER(c_narrow_fold_job, fold_valid_o && (fold_o.fmt inside {FOLD_BF16, FOLD_F16}))
  // a child ARRIVE of a fold operator under a fold group of another format, aborted as a mismatch
  `DDB_COVER(c_format_mismatch, s2_live && (s2_event_q.kind == EV_MSG) &&
             (s2_msg.ftype == FLIT_ARRIVE) && next_mark && next_proto &&
             (s2_msg.fmt != FOLD_NONE) && (op_fold_fmt(s2_entry_q.op) != FOLD_NONE))

endmodule
