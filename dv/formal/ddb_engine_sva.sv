module ddb_engine_sva
  import ddb_pkg::*;
#(
    // members are counted once only behind the arrival port, which keeps one arrival pending per member
    parameter bit CHECK_MEMBERS = 1'b1
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          ev_valid_i,
    input event_t                        ev_i,
    input logic                          ev_up_i,
    input logic                          route_i,
    input logic          [NUM_PORTS-1:0] link_active_i,
    input logic                          write_i,
    input logic                          arr_dec_valid_i,
    input arr_decision_t                 arr_dec_i,
    input logic                          mark_valid_i,
    input logic                          up_valid_i,
    input msg_t                          up_msg_i,
    input logic                          dj_valid_i,
    input down_job_t                     dj_i,
    input logic                          cmd_resp_valid_i,
    input cmd_resp_t                     cmd_resp_i,
    input logic                          stale_i,
    input logic                          proto_err_i,
    input logic          [NUM_PORTS-1:0] rx_commit_i
);

  `include "ddb_assert.svh"

  localparam int unsigned WRITE_STAGE = 3;

  logic                      s3_valid;
  logic                      s3_killed;
  event_t                    s3_event;
  logic                      s3_up_live;
  logic   [ NUM_MEMBERS-1:0] member_mask;
  logic   [NUM_CHILDREN-1:0] child_mask;
  logic                      root;
  logic                      fadd;
  logic   [     EPOCH_W-1:0] epoch;
  logic                      sense;
  logic   [ NUM_MEMBERS-1:0] members_counted;
  logic   [NUM_CHILDREN-1:0] children_counted;
  logic                      count_member;
  logic                      count_child;
  logic   [ NUM_MEMBERS-1:0] member_bit;
  logic   [NUM_CHILDREN-1:0] child_bit;
  logic                      complete;
  logic                      stale_event;
  logic                      stale_class;

  ddb_formal_engine_shadow u_shadow (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .ev_valid_i        (ev_valid_i),
      .ev_i              (ev_i),
      .ev_up_i           (ev_up_i),
      .route_i           (route_i),
      .link_active_i     (link_active_i),
      .arr_dec_valid_i   (arr_dec_valid_i),
      .arr_dec_i         (arr_dec_i),
      .mark_valid_i      (mark_valid_i),
      .dj_valid_i        (dj_valid_i),
      .dj_i              (dj_i),
      .cmd_resp_valid_i  (cmd_resp_valid_i),
      .cmd_resp_i        (cmd_resp_i),
      .stale_i           (stale_i),
      .proto_err_i       (proto_err_i),
      .rx_commit_i       (rx_commit_i),
      .s3_valid_o        (s3_valid),
      .s3_killed_o       (s3_killed),
      .s3_event_o        (s3_event),
      .s3_up_live_o      (s3_up_live),
      .member_mask_o     (member_mask),
      .child_mask_o      (child_mask),
      .root_o            (root),
      .fadd_o            (fadd),
      .epoch_o           (epoch),
      .sense_o           (sense),
      .members_counted_o (members_counted),
      .children_counted_o(children_counted),
      .count_member_o    (count_member),
      .count_child_o     (count_child),
      .member_bit_o      (member_bit),
      .child_bit_o       (child_bit),
      .complete_o        (complete),
      .stale_event_o     (stale_event),
      .stale_class_o     (stale_class)
  );

  logic arrival;
  logic message;
  ev_arrival_t ev_arrival_fields;
  ev_arrival_t s3_arrival;
  ev_msg_t s3_msg;

  assign ev_arrival_fields = ev_arrival_t'(ev_i.ctrl[EV_ARRIVAL_W-1:0]);
  assign s3_arrival = ev_arrival_t'(s3_event.ctrl[EV_ARRIVAL_W-1:0]);
  assign s3_msg = ev_msg_t'(s3_event.ctrl[EV_MSG_W-1:0]);
  logic counts;

  assign arrival = ev_valid_i && (ev_i.kind == EV_ARRIVE);
  assign message = ev_valid_i && (ev_i.kind == EV_MSG);
  assign counts  = count_member || count_child;

  // each source counted once per episode
  `DDB_ASSERT(p_member_once,
              (CHECK_MEMBERS && count_member) |-> ((members_counted & member_bit) == '0))
  `DDB_ASSERT(p_member_in_mask, count_member |-> ((member_mask & member_bit) != '0))
  `DDB_ASSERT(
      p_member_episode,
      count_member |-> ((arr_dec_i.group == s3_event.group) && (arr_dec_i.member == s3_arrival.member) && (arr_dec_i.epoch == epoch) && (arr_dec_i.sense == sense)))
  `DDB_ASSERT(p_child_once, count_child |-> ((children_counted & child_bit) == '0))
  `DDB_ASSERT(p_child_in_mask, count_child |-> ((child_mask & child_bit) != '0))
  `DDB_ASSERT(p_child_episode,
              count_child |-> ((s3_msg.epoch == epoch) && (s3_msg.sense == sense)))
  `DDB_ASSERT(
      p_job_frees_episode,
      (dj_valid_i && dj_i.local_members) |-> (s3_valid && (dj_i.group == s3_event.group) && (dj_i.epoch == epoch) && ((dj_i.kind == DJ_ABORT) || (dj_i.sense == sense))))

  // release only for a complete subtree, and at once after the source that completes it, except
  // for FADD, whose fold sequencer sends the release or the ARRIVE when the sum is done
  `DDB_ASSERT(p_decision_bound,
              arrival |-> ##WRITE_STAGE(arr_dec_valid_i && (arr_dec_i.member == $past
              (ev_arrival_fields.member, WRITE_STAGE))))
  `DDB_ASSERT(p_decision_has_arrival, arr_dec_valid_i |-> $past(arrival, WRITE_STAGE))
  `DDB_ASSERT(
      p_release_complete,
      (dj_valid_i && (dj_i.kind == DJ_RELEASE)) |-> (s3_valid && (dj_i.group == s3_event.group) && complete))
  `DDB_ASSERT(
      p_up_complete,
      (up_valid_i && (up_msg_i.ftype == FLIT_ARRIVE)) |-> (s3_valid && (up_msg_i.group == FLIT_GROUP_W'(s3_event.group)) && complete))
  `DDB_ASSERT(
      p_root_release_bound,
      (ev_valid_i ##WRITE_STAGE(counts && complete && root && !fadd)) |-> (dj_valid_i && (dj_i.kind == DJ_RELEASE) && (dj_i.group == s3_event.group)))
  `DDB_ASSERT(
      p_up_bound,
      (ev_valid_i ##WRITE_STAGE(counts && complete && !root && !fadd && s3_up_live)) |-> (up_valid_i && (up_msg_i.ftype == FLIT_ARRIVE) && (up_msg_i.group == FLIT_GROUP_W'(s3_event.group))))
  // a member that completes a subtree whose ARRIVE cannot go up aborts the group, FADD included
  `DDB_ASSERT(
      p_blocked_aborts,
      (ev_valid_i ##WRITE_STAGE(count_member && complete && !root && !s3_up_live)) |-> (dj_valid_i && (dj_i.kind == DJ_ABORT) && (dj_i.outcome == OUT_ABORT_LINK) && (dj_i.group == s3_event.group) && !up_valid_i))

  // a stale flit changes nothing
  `DDB_ASSERT(p_stale_no_write, (message ##WRITE_STAGE stale_event) |-> !write_i)
  `DDB_ASSERT(
      p_stale_no_output,
      stale_event |-> !(dj_valid_i || up_valid_i || mark_valid_i || arr_dec_valid_i || cmd_resp_valid_i))
  `DDB_ASSERT(p_stale_reported,
              stale_event |-> ((stale_i == stale_class) && (proto_err_i == !stale_class)))

  // an early message that the link does not commit changes nothing
  `DDB_ASSERT(p_killed_no_write, s3_killed |-> !write_i)
  `DDB_ASSERT(
      p_killed_no_output,
      s3_killed |-> !(dj_valid_i || up_valid_i || mark_valid_i || arr_dec_valid_i || cmd_resp_valid_i || stale_i || proto_err_i))

  `DDB_COVER(c_killed, s3_killed)
  `DDB_COVER(c_root_release, counts && complete && root)
  `DDB_COVER(c_up_arrive, counts && complete && !root)
  `DDB_COVER(c_blocked_abort, count_member && complete && !root && !s3_up_live)
  `DDB_COVER(c_stale_dropped, stale_event && stale_i)

endmodule
