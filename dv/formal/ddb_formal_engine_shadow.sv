module ddb_formal_engine_shadow
  import ddb_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             ev_valid_i,
    input  event_t                           ev_i,
    input  logic                             ev_up_i,
    input  logic                             route_i,
    input  logic          [   NUM_PORTS-1:0] link_active_i,
    input  logic                             arr_dec_valid_i,
    input  arr_decision_t                    arr_dec_i,
    input  logic                             mark_valid_i,
    input  logic                             dj_valid_i,
    input  down_job_t                        dj_i,
    input  logic                             cmd_resp_valid_i,
    input  cmd_resp_t                        cmd_resp_i,
    input  logic                             stale_i,
    input  logic                             proto_err_i,
    input  logic          [   NUM_PORTS-1:0] rx_commit_i,
    output logic                             s3_valid_o,
    output logic                             s3_killed_o,
    output event_t                           s3_event_o,
    output logic                             s3_up_live_o,
    output logic          [ NUM_MEMBERS-1:0] member_mask_o,
    output logic          [NUM_CHILDREN-1:0] child_mask_o,
    output logic                             root_o,
    output logic                             fadd_o,
    output logic          [     EPOCH_W-1:0] epoch_o,
    output logic                             sense_o,
    output logic          [ NUM_MEMBERS-1:0] members_counted_o,
    output logic          [NUM_CHILDREN-1:0] children_counted_o,
    output logic                             count_member_o,
    output logic                             count_child_o,
    output logic          [ NUM_MEMBERS-1:0] member_bit_o,
    output logic          [NUM_CHILDREN-1:0] child_bit_o,
    output logic                             complete_o,
    output logic                             stale_event_o,
    output logic                             stale_class_o
);

  localparam int unsigned STAGES = 3;
  localparam int unsigned CHILD_W = $clog2(NUM_CHILDREN);

  // the event as it moves from the read to the write stage
  logic   [STAGES-1:0] valid_q;
  event_t [STAGES-1:0] event_q;
  logic   [STAGES-1:0] up_q;
  logic   [       1:0] live_q;
  logic                killed_q;
  logic                parent_active;
  logic                decision;

  assign parent_active = (BACKUP_EN && route_i) ? link_active_i[PORT_BACKUP] :
      link_active_i[PORT_PARENT];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      event_q <= '0;
      up_q <= '0;
      live_q <= '0;
      killed_q <= 1'b0;
    end else begin
      valid_q <= {valid_q[STAGES-2:0], ev_valid_i};
      event_q <= {event_q[STAGES-2:0], ev_i};
      up_q <= {up_q[STAGES-2:0], ev_up_i};
      // the port map reads the parent link in the first stage
      live_q <= {live_q[0], valid_q[0] && parent_active};
      killed_q <= decision && (32'(event_q[STAGES-2].port) < NUM_PORTS) &&
          !rx_commit_i[event_q[STAGES-2].port];
    end
  end

  // the link decides an early message in the cycle before its write stage
  assign decision = valid_q[STAGES-2] && (event_q[STAGES-2].kind == EV_MSG) &&
      event_q[STAGES-2].early;

  // a killed early message is no event at all
  assign s3_killed_o = valid_q[STAGES-1] && killed_q;
  assign s3_valid_o = valid_q[STAGES-1] && !killed_q;
  assign s3_event_o = event_q[STAGES-1];
  assign s3_up_live_o = up_q[STAGES-1] && live_q[1];

  // group state as seen at the ports
  logic [NUM_GROUPS-1:0][ NUM_MEMBERS-1:0] member_mask_q;
  logic [NUM_GROUPS-1:0][NUM_CHILDREN-1:0] child_mask_q;
  logic [NUM_GROUPS-1:0]                   root_q;
  logic [NUM_GROUPS-1:0]                   fadd_q;
  logic [NUM_GROUPS-1:0][     EPOCH_W-1:0] epoch_q;
  logic [NUM_GROUPS-1:0]                   sense_q;
  logic [NUM_GROUPS-1:0][ NUM_MEMBERS-1:0] members_counted_q;
  logic [NUM_GROUPS-1:0][NUM_CHILDREN-1:0] children_counted_q;

  logic [   GROUP_W-1:0]                   group;
  ev_msg_t                                 msg;
  ev_arrival_t                             arrival;
  ev_cmd_t                                 command;
  logic                                    message;
  logic                                    sequenced;
  logic                                    group_in_range;
  logic                                    from_child;
  logic                                    command_ok;

  assign group = s3_event_o.group;
  assign msg = ev_msg_t'(s3_event_o.ctrl[EV_MSG_W-1:0]);
  assign arrival = ev_arrival_t'(s3_event_o.ctrl[EV_ARRIVAL_W-1:0]);
  assign command = ev_cmd_t'(s3_event_o.ctrl[EV_CMD_W-1:0]);
  assign message = s3_valid_o && (s3_event_o.kind == EV_MSG);
  assign sequenced = (msg.ftype == FLIT_ARRIVE) || (msg.ftype == FLIT_RELEASE) ||
      (msg.ftype == FLIT_ABORT);
  assign group_in_range = !msg.out_of_range;
  assign from_child = 32'(s3_event_o.port) < NUM_CHILDREN;
  assign command_ok = s3_valid_o && (s3_event_o.kind == EV_CMD) && cmd_resp_valid_i &&
      cmd_resp_i.ok;

  assign member_mask_o = member_mask_q[group];
  assign child_mask_o = child_mask_q[group];
  assign root_o = root_q[group];
  assign fadd_o = fadd_q[group];
  assign epoch_o = epoch_q[group];
  assign sense_o = sense_q[group];
  assign members_counted_o = members_counted_q[group];
  assign children_counted_o = children_counted_q[group];

  // what the event at the write stage counts
  assign member_bit_o = (32'(arrival.member) < NUM_MEMBERS) ?
      NUM_MEMBERS'(1) << arrival.member[MEMBER_W-1:0] : '0;
  assign child_bit_o = from_child ? NUM_CHILDREN'(1) << s3_event_o.port[CHILD_W-1:0] : '0;

  assign count_member_o = s3_valid_o && (s3_event_o.kind == EV_ARRIVE) && arr_dec_valid_i &&
      arr_dec_i.counted;
  // a child ARRIVE is counted when it is neither dropped nor turned into an abort
  assign count_child_o = message && (msg.ftype == FLIT_ARRIVE) && from_child && !stale_i &&
      !proto_err_i && !mark_valid_i && !(dj_valid_i && (dj_i.kind == DJ_ABORT));

  logic [ NUM_MEMBERS-1:0] members_after;
  logic [NUM_CHILDREN-1:0] children_after;

  assign members_after = members_counted_o | (count_member_o ? member_bit_o : '0);
  assign children_after = children_counted_o | (count_child_o ? child_bit_o : '0);
  assign complete_o = (members_after == member_mask_o) && (children_after == child_mask_o);

  assign stale_event_o = message && sequenced && group_in_range && (msg.epoch != epoch_o);
  assign stale_class_o = !((msg.ftype == FLIT_ARRIVE) && !from_child) &&
      !((msg.ftype == FLIT_RELEASE) && from_child);

  // updates in engine order
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      member_mask_q <= '0;
      child_mask_q <= '0;
      root_q <= '0;
      fadd_q <= '0;
      epoch_q <= '0;
      sense_q <= '0;
      members_counted_q <= '0;
      children_counted_q <= '0;
    end else if (s3_valid_o) begin
      if (command_ok && (command.cmd == CMD_WRITE)) begin
        member_mask_q[group] <= s3_event_o.payload[NUM_MEMBERS-1:0];
        child_mask_q[group] <= command.child_mask;
        root_q[group] <= command.root;
        fadd_q[group] <= op_fold_fmt(command.op) != FOLD_NONE;
      end
      if (command_ok && (command.cmd == CMD_SET_EPOCH)) begin
        epoch_q[group] <= command.epoch;
        sense_q[group] <= command.sense;
      end

      members_counted_q[group]  <= members_after;
      children_counted_q[group] <= children_after;

      // a root of a fold operator releases through the fold sequencer, so the engine sends no job
      // for it
      if ((dj_valid_i && (dj_i.kind == DJ_RELEASE)) ||
          (fadd_o && root_o && (count_member_o || count_child_o) && complete_o)) begin
        sense_q[group] <= !sense_o;
        members_counted_q[group] <= '0;
        children_counted_q[group] <= '0;
      end
      if (mark_valid_i) begin
        epoch_q[group] <= epoch_o + EPOCH_W'(1);
        sense_q[group] <= 1'b0;
        members_counted_q[group] <= '0;
        children_counted_q[group] <= '0;
      end
    end
  end

  logic unused_shadow;
  assign unused_shadow = ^{arr_dec_i, dj_i, cmd_resp_i.entry};

endmodule
