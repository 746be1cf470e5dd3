`include "ddb_assert.svh"

module ddb_engine_update
  import ddb_pkg::*;
(
    // qualifies the checks only, because the combine stage registers load in every cycle
    input  logic                                         valid_i,
    input  event_t                                       event_i,
    input  entry_t                                       entry_i,
    input  logic          [     COUNT_W-1:0]             reload_i,
    input  logic                                         member_in_i,
    input  logic                                         fault_i,
    input  logic          [      PORT_W-1:0]             parent_port_i,
    // the route port is ACTIVE and the event holds a slot in its transmit queue
    input  logic                                         parent_open_i,
    input  logic          [      DATA_W-1:0]             combined_i,
    input  logic          [      TICK_W-1:0]             tick_i,
    input  logic          [NUM_TIMEOUTS-1:0][TICK_W-1:0] timeout_i,
    output entry_t                                       entry_o,
    output logic                                         write_o,
    output logic          [      DATA_W-1:0]             result_o,
    output logic                                         arr_o,
    output arr_decision_t                                dec_o,
    output logic                                         mark_o,
    output logic                                         up_o,
    output flit_type_e                                   up_type_o,
    output logic                                         dj_o,
    output dj_kind_e                                     dj_kind_o,
    output outcome_e                                     dj_outcome_o,
    output logic                                         dj_local_o,
    output logic          [NUM_CHILDREN-1:0]             dj_ports_o,
    output logic                                         fold_o,
    output logic                                         fold_complete_o,
    output logic                                         cmd_o,
    output logic                                         cmd_ok_o,
    output logic                                         stale_o,
    output logic                                         proto_o,
    output logic                                         timeout_o
);

  logic                      from_parent;
  logic   [NUM_CHILDREN-1:0] port_bit;
  logic                      child_in_map;
  logic                      parent_in_map;
  logic                      group_in_range;
  logic                      current_epoch;
  logic                      config_state;
  logic   [      TICK_W-1:0] since_deadline;
  logic                      expired;
  logic   [      TICK_W-1:0] timeout_ticks;
  logic                      op_mismatch;
  ev_arrival_t               arrival;
  ev_msg_t                   msg;
  ev_cmd_t                   cmd;

  assign arrival = ev_arrival_t'(event_i.ctrl[EV_ARRIVAL_W-1:0]);
  assign msg = ev_msg_t'(event_i.ctrl[EV_MSG_W-1:0]);
  assign cmd = ev_cmd_t'(event_i.ctrl[EV_CMD_W-1:0]);

  logic                      count;
  logic                      count_child;
  logic                      quiesce;
  logic                      release_episode;
  logic                      abort;
  cause_e                    abort_cause;
  logic                      abort_from_parent;
  logic                      undeliverable;
  logic   [NUM_CHILDREN-1:0] abort_skip;
  logic   [     COUNT_W-1:0] counter_next;
  logic                      fold_group;
  logic   [      DATA_W-1:0] parked_acc;
  logic   [      DATA_W-1:0] parked_park;

  // where a message came from
  assign from_parent = event_i.port >= PORT_W'(NUM_CHILDREN);
  assign port_bit = from_parent ? '0 : NUM_CHILDREN'(1) << event_i.port[$clog2(NUM_CHILDREN)-1:0];
  assign child_in_map = |(port_bit & entry_i.child_mask);
  assign parent_in_map = from_parent && !entry_i.root && (event_i.port == parent_port_i);
  assign group_in_range = !msg.out_of_range;
  assign current_epoch = msg.epoch == entry_i.epoch;
  // of a flit's operator only the fold format is kept, so two integer operators always match
  assign op_mismatch = msg.fmt != op_fold_fmt(entry_i.op);

  assign config_state = (entry_i.state == GS_DISABLED) || (entry_i.state == GS_ABORTED) ||
      (entry_i.state == GS_QUIESCED);

  // deadline, modular half-range compare
  assign since_deadline = tick_i - entry_i.deadline;
  assign expired = entry_i.armed && !since_deadline[TICK_W-1];
  assign timeout_ticks = (entry_i.timeout_sel == '0) ? '0 : timeout_i[entry_i.timeout_sel-1];

  assign counter_next = entry_i.counter - COUNT_W'(1);

  // a fold operator keeps child partials apart for the fold: children 0 and 1 in acc, 2 and 3 in
  // park
  assign fold_group = FP32_EN && (op_fold_fmt(entry_i.op) != FOLD_NONE);

  always_comb begin
    parked_acc  = entry_i.acc;
    parked_park = entry_i.park;
    for (int unsigned i = 0; i < NUM_CHILDREN; i++) begin
      if (port_bit[i] && (i < 2)) begin
        parked_acc[FP_W*(i%2)+:FP_W] = event_i.payload[FP_W-1:0];
      end else if (port_bit[i]) begin
        parked_park[FP_W*(i%2)+:FP_W] = event_i.payload[FP_W-1:0];
      end
    end
  end

  always_comb begin
    entry_o = entry_i;
    write_o = 1'b0;
    result_o = '0;
    arr_o = 1'b0;
    dec_o = '0;
    dec_o.tag = arrival.tag;
    dec_o.member = arrival.member;
    dec_o.outcome = OUT_NONE;
    dec_o.group = event_i.group;
    dec_o.epoch = entry_i.epoch;
    dec_o.sense = entry_i.sense;
    mark_o = 1'b0;
    up_o = 1'b0;
    up_type_o = FLIT_ARRIVE;
    dj_o = 1'b0;
    dj_kind_o = DJ_RELEASE;
    dj_outcome_o = OUT_RELEASED;
    dj_local_o = 1'b1;
    dj_ports_o = entry_i.child_mask;
    fold_o = 1'b0;
    fold_complete_o = 1'b0;
    cmd_o = 1'b0;
    cmd_ok_o = 1'b0;
    stale_o = 1'b0;
    proto_o = 1'b0;
    timeout_o = 1'b0;

    count = 1'b0;
    count_child = 1'b0;
    quiesce = 1'b0;
    release_episode = 1'b0;
    abort = 1'b0;
    abort_cause = CAUSE_REMOTE;
    abort_from_parent = 1'b0;
    abort_skip = '0;
    undeliverable = 1'b0;

    // event decode
    unique case (event_i.kind)
      EV_ARRIVE: begin
        arr_o = 1'b1;
        // a port under fault aborts the group ahead of every refusal, so the outcome below is the
        // aborted group's
        if ((entry_i.state == GS_ACTIVE) && fault_i) begin
          abort = 1'b1;
          abort_cause = CAUSE_LINK;
        end
        if (arrival.marked) begin
          dec_o.outcome = OUT_REF_MARKED;
        end else if (arrival.tenant != entry_i.tenant) begin
          dec_o.outcome = OUT_REF_TENANT;
        end else if (!member_in_i) begin
          dec_o.outcome = OUT_REF_MEMBER;
        end else if (entry_i.state == GS_DISABLED) begin
          dec_o.outcome = OUT_REF_DISABLED;
        end else if ((entry_i.state == GS_ABORTED) || abort) begin
          dec_o.outcome = OUT_REF_ABORTED;
        end else if (entry_i.state != GS_ACTIVE) begin
          dec_o.outcome = OUT_REF_QUIESCED;
        end else begin
          dec_o.counted = 1'b1;
          count = 1'b1;
        end
      end

      EV_MSG: begin
        if (!group_in_range) begin
          proto_o = 1'b1;
        end else if ((msg.ftype == FLIT_ARRIVE) && from_parent) begin
          proto_o = 1'b1;
        end else if ((msg.ftype == FLIT_RELEASE) && !from_parent) begin
          proto_o = 1'b1;
        end else if (!(msg.ftype inside {FLIT_ARRIVE, FLIT_RELEASE, FLIT_ABORT})) begin
          proto_o = 1'b1;
        end else if (!current_epoch) begin
          stale_o = 1'b1;
        end else if (msg.ftype == FLIT_ARRIVE) begin
          if (!child_in_map) begin
            // a sender outside the map is told to give up, and the group is left alone
            dj_o = 1'b1;
            dj_kind_o = DJ_ABORT;
            dj_outcome_o = OUT_ABORT_REMOTE;
            dj_local_o = 1'b0;
            dj_ports_o = port_bit;
          end else if (entry_i.state != GS_ACTIVE) begin
            abort = 1'b1;
          end else if (op_mismatch) begin
            // the sender is aborted along with the group, so neither side waits for the other
            abort = 1'b1;
            proto_o = 1'b1;
          end else if (fault_i) begin
            abort = 1'b1;
            abort_cause = CAUSE_LINK;
          end else if ((msg.sense != entry_i.sense) ||
                       (|(port_bit & entry_i.child_arrived))) begin
            proto_o = 1'b1;
          end else begin
            count = 1'b1;
            count_child = 1'b1;
          end
        end else if (msg.ftype == FLIT_RELEASE) begin
          if (parent_in_map && (entry_i.state == GS_ACTIVE) && (entry_i.counter == '0) &&
              (msg.sense == entry_i.sense)) begin
            release_episode = 1'b1;
            result_o = event_i.payload;
          end else begin
            proto_o = 1'b1;
          end
        end else begin
          if (parent_in_map || child_in_map) begin
            abort = 1'b1;
            abort_from_parent = from_parent;
            abort_skip = port_bit;
          end else begin
            proto_o = 1'b1;
          end
        end
      end

      EV_CHECK: begin
        if ((entry_i.state == GS_ACTIVE) && fault_i) begin
          abort = 1'b1;
          abort_cause = CAUSE_LINK;
        end else if ((entry_i.state == GS_ACTIVE) && expired) begin
          abort = 1'b1;
          abort_cause = CAUSE_TIMEOUT;
          timeout_o = 1'b1;
        end
      end

      EV_SWEEP: begin
        if ((entry_i.state == GS_ACTIVE) && fault_i) begin
          abort = 1'b1;
          abort_cause = CAUSE_LINK;
        end
      end

      EV_CMD: begin
        cmd_o = 1'b1;
        unique case (cmd.cmd)
          CMD_NOP, CMD_READ: begin
            cmd_ok_o = 1'b1;
          end
          CMD_WRITE: begin
            if (config_state && op_supported(cmd.op)) begin
              cmd_ok_o = 1'b1;
              write_o = 1'b1;
              entry_o.member_mask = event_i.payload[NUM_MEMBERS-1:0];
              entry_o.child_mask = cmd.child_mask;
              entry_o.root = cmd.root;
              entry_o.op = cmd.op;
              entry_o.tenant = cmd.tenant;
              entry_o.timeout_sel = cmd.timeout_sel;
            end
          end
          CMD_SET_EPOCH: begin
            if (config_state) begin
              cmd_ok_o = 1'b1;
              write_o = 1'b1;
              entry_o.epoch = cmd.epoch;
              entry_o.sense = cmd.sense;
            end
          end
          CMD_ENABLE, CMD_REARM, CMD_REENABLE: begin
            if (((cmd.cmd == CMD_ENABLE) && (entry_i.state == GS_DISABLED)) ||
                ((cmd.cmd == CMD_REARM) && (entry_i.state == GS_ABORTED)) ||
                ((cmd.cmd == CMD_REENABLE) && (entry_i.state == GS_QUIESCED))) begin
              cmd_ok_o = 1'b1;
              write_o = 1'b1;
              entry_o.state = GS_ACTIVE;
              entry_o.counter = reload_i;
              entry_o.child_arrived = '0;
              entry_o.acc = op_identity(entry_i.op);
              entry_o.armed = 1'b0;
            end
          end
          CMD_DISABLE: begin
            if ((entry_i.state != GS_ACTIVE) && (entry_i.state != GS_QUIESCING)) begin
              cmd_ok_o = 1'b1;
              write_o = 1'b1;
              entry_o.state = GS_DISABLED;
            end
          end
          CMD_QUIESCE: begin
            // a subtree that is complete waits for its release, so the command is refused and
            // the reconfiguration unit retries; an empty group never completes and is aborted
            // like an open one
            if ((entry_i.state == GS_ACTIVE) && ((entry_i.counter != '0) || (reload_i == '0))) begin
              cmd_ok_o = 1'b1;
              quiesce = 1'b1;
              abort = 1'b1;
              abort_cause = CAUSE_RECONFIG;
            end else if (entry_i.state == GS_ABORTED) begin
              cmd_ok_o = 1'b1;
              write_o = 1'b1;
              entry_o.state = GS_QUIESCING;
            end else if (entry_i.state == GS_QUIESCING) begin
              // only the drain sends this, because the reconfiguration unit answers software's
              // quiesce of a group that it holds
              cmd_ok_o = 1'b1;
              write_o = 1'b1;
              entry_o.state = GS_QUIESCED;
            end
          end
          default: begin
            cmd_ok_o = 1'b0;
          end
        endcase
      end

      default: ;
    endcase

    // count a source
    if (count) begin
      write_o = 1'b1;
      entry_o.counter = counter_next;
      entry_o.acc = combined_i;
      if (count_child) begin
        entry_o.child_arrived = entry_i.child_arrived | port_bit;
      end
      if (fold_group) begin
        entry_o.acc = count_child ? parked_acc : entry_i.acc;
        entry_o.park = count_child ? parked_park : entry_i.park;
        fold_o = !count_child;
        result_o = entry_o.acc;
      end
      if (counter_next != '0) begin
        if (!entry_i.armed && (entry_i.timeout_sel != '0)) begin
          entry_o.armed = 1'b1;
          entry_o.deadline = tick_i + timeout_ticks;
        end
      end else if (!entry_i.root && !parent_open_i) begin
        // The ARRIVE cannot leave, and no deadline runs once the subtree is complete, so the group
        // is aborted here instead. The work item of a fold group's member is dropped with it.
        undeliverable = 1'b1;
        fold_o = 1'b0;
        abort = 1'b1;
        abort_cause = CAUSE_LINK;
      end else if (fold_group) begin
        // the fold sequencer sends the ARRIVE or the release once the sum is done
        fold_o = 1'b1;
        fold_complete_o = 1'b1;
        entry_o.armed = 1'b0;
        release_episode = entry_i.root;
      end else if (entry_i.root) begin
        release_episode = 1'b1;
        result_o = combined_i;
      end else begin
        entry_o.armed = 1'b0;
        up_o = 1'b1;
        up_type_o = FLIT_ARRIVE;
        result_o = combined_i;
      end
    end

    // release, from the root's own completion or from the parent
    if (release_episode) begin
      write_o = 1'b1;
      dj_o = !fold_complete_o;
      dj_kind_o = DJ_RELEASE;
      dj_outcome_o = OUT_RELEASED;
      entry_o.sense = !entry_i.sense;
      entry_o.counter = reload_i;
      entry_o.child_arrived = '0;
      entry_o.acc = op_identity(entry_i.op);
      entry_o.armed = 1'b0;
    end

    // abort, sent to every neighbour except the one it came from
    if (abort) begin
      write_o  = 1'b1;
      mark_o   = 1'b1;
      result_o = '0;
      if (quiesce) begin
        entry_o.state = GS_QUIESCING;
      end else if ((entry_i.state == GS_ACTIVE) || (entry_i.state == GS_ABORTED)) begin
        entry_o.state = GS_ABORTED;
      end
      entry_o.cause = abort_cause;
      entry_o.epoch = entry_i.epoch + EPOCH_W'(1);
      entry_o.sense = 1'b0;
      entry_o.counter = reload_i;
      entry_o.child_arrived = '0;
      entry_o.acc = op_identity(entry_i.op);
      entry_o.armed = 1'b0;
      dj_o = 1'b1;
      dj_kind_o = DJ_ABORT;
      dj_outcome_o = abort_outcome(abort_cause);
      dj_local_o = 1'b1;
      dj_ports_o = entry_i.child_mask & ~abort_skip;
      up_o = !entry_i.root && !abort_from_parent;
      up_type_o = FLIT_ABORT;
    end
  end

  // the engine has already put the operand of an early message in place, and the fold bit is
  // checked against the entry at s2
  logic unused_early;
  assign unused_early = ^{event_i.early, arrival.waiting, arrival.fold};

  // the update has no clock, so its checks are deferred immediate assertions
`ifndef SYNTHESIS
  always_comb begin
    if (valid_i && !$isunknown({count, abort, release_episode})) begin
      a_count_not_below_zero :
      assert final (!count || (entry_i.counter != '0))
      else $error("%m: a source counted with the counter at zero");
      a_release_or_abort :
      assert final (!(release_episode && abort))
      else $error("%m: release and abort in one event");
      a_count_or_abort :
      assert final (!(count && abort) || undeliverable)
      else $error("%m: count and abort in one event");
      a_undeliverable_completes :
      assert final (!undeliverable || (count && (entry_i.counter == COUNT_W'(1)) && !entry_i.root))
      else $error("%m: undeliverable ARRIVE without a completion");
      a_quiesce_aborts :
      assert final (!quiesce || (abort && (entry_i.state == GS_ACTIVE)))
      else $error("%m: quiesce without an abort of an active group");
      a_fold_counted :
      assert final (!fold_o || (count && fold_group))
      else $error("%m: fold job without a counted source of a fold group");
    end
  end
`endif

endmodule
