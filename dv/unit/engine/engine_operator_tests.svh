// slots in which the arrival at the head of the queue waited behind a WRITE in flight
int write_waits;

always @(posedge clk_i) begin
  if (!rst_ni) write_waits <= 0;
  else if (u_sched.slot && arr_valid && u_sched.arr_behind_write) write_waits <= write_waits + 1;
end

function automatic string fold_name(op_e op);
  case (op)
    OP_BADD: return "badd";
    OP_HADD: return "hadd";
    default: return "fadd";
  endcase
endfunction

function automatic int completions_of(int group);
  int n = 0;
  foreach (seen_fold[i]) if (seen_fold[i].complete && int'(seen_fold[i].group) == group) n++;
  return n;
endfunction

// every completion entry taken by other fold groups for a long while
task automatic fill_fold(int first, int second);
  fold_delay = 150;
  arrive(first, 0, 64'h3F80_0000);
  if (FOLD_DONE > 1) arrive(second, 1, 64'h3F80_0000);
  while (fold_done_free != '0) @(negedge clk_i);
endtask

// an arrival queued the moment a WRITE to its group is granted, so it reaches the head of the
// queue with the WRITE in flight
task automatic race_write(int group, gcfg_t cfg, cmd_e after, int member,
                          logic [DATA_W-1:0] operand);
  int waits = write_waits;
  send_cmd(group, CMD_WRITE, cfg);
  if (after != CMD_NOP) send_cmd(group, after);
  while (!(cmd_pop && cmd_q.size() != 0 && cmd_q[0].cmd == CMD_WRITE)) @(negedge clk_i);
  arrive(group, member, operand);
  wait_idle();
  expect_true(!FP32_EN || write_waits > waits, "arrival never waited behind the WRITE");
endtask

// an arrival's fold bit is read at its grant after every WRITE before it is answered
task automatic test_fold_bit(op_e op);
  int group = 40;
  int first = 41;
  int second = 42;
  int fills = (FOLD_DONE > 1) ? 2 : 1;
  test_name = {fold_name(op), "_bit"};
  reset_dut();
  wait_init();
  if (FP32_EN) begin
    configure(first, 64'h1, 4'b0000, 1, op);
    configure(second, 64'h2, 4'b0000, 1, op);
  end
  wait_idle();

  if (FP32_EN) begin
    // WRITE to the fold operator and ENABLE: the one-member episode completes, so the arrival must wait for
    // a completion entry, which the bench checks
    clear_seen();
    fill_fold(first, second);
    race_write(group, make_cfg(64'h4, 4'b0000, 1, op, 4'd3, 2'd0), CMD_ENABLE, 2,
               64'h4000_0000);
    expect_true(seen_dec.size() == fills + 1 && seen_dec[fills].counted, "fold arrival not counted");
    expect_true(completions_of(group) == 1 && fold_outputs == fills + 1,
                "fold arrival did not complete through the fold");

    // back to ADD through a quiesce, with the entries full again; the arrival needs none
    send_cmd(group, CMD_QUIESCE);
    send_cmd(group, CMD_QUIESCE);
    wait_idle();
    clear_seen();
    fill_fold(first, second);
    race_write(group, make_cfg(64'h4, 4'b0000, 1, OP_ADD, 4'd3, 2'd0), CMD_REENABLE, 2, 64'd5);
    expect_true(seen_dec.size() == fills + 1 && seen_dec[fills].counted, "ADD arrival not counted");
    expect_true(completions_of(group) == 0, "ADD arrival went to the fold");
    expect_true(seen_dj.size() == 1 && seen_dj[0].result == 64'd5, "ADD arrival not released");
    fold_delay = 6;
  end else begin
    configure(group, 64'h4, 4'b0000, 1, OP_ADD);
    wait_idle();
  end

  // a WRITE to the fold operator refused because the group is ACTIVE leaves the arrival's bit at 0
  clear_seen();
  race_write(group, make_cfg(64'h4, 4'b0000, 1, op, 4'd3, 2'd0), CMD_NOP, 2, 64'd7);
  expect_true(seen_cmd.size() == 1 && !seen_cmd[0].ok, "WRITE to an ACTIVE group accepted");
  expect_true(seen_dec.size() == 1 && seen_dec[0].counted && completions_of(group) == 0 &&
                  seen_dj.size() == 1 && seen_dj[0].result == 64'd7,
              "arrival after the refused WRITE");
  finish_test();
endtask

// only the fold format of a received operator is compared, after the state and the epoch
task automatic test_op_mismatch();
  int root = 44;
  int mid = 45;
  int fadd = 46;
  entry_t e;
  test_name = "op_mismatch";
  reset_dut();
  wait_init();
  configure(root, 64'h3, 4'b0011, 1, OP_ADD);
  configure(mid, 64'h4, 4'b0101, 0, OP_MAX_U);
  if (FP32_EN) configure(fadd, 64'h8, 4'b0010, 1, OP_FADD);
  wait_idle();

  // another operator of the same fold format is counted
  clear_seen();
  send_msg(0, FLIT_ARRIVE, root, 0, 0, 64'd10, OP_MIN_S);
  wait_idle();
  expect_true(seen_proto == 0 && seen_dj.size() == 0 && model.get(root).child_arrived == 4'b0001,
              "ARRIVE with another integer operator not counted");

  // FADD to an ACTIVE ADD group: abort to every neighbour, the sender included
  clear_seen();
  send_msg(1, FLIT_ARRIVE, root, 0, 0, 64'd20, OP_FADD);
  wait_idle();
  e = model.get(root);
  expect_true(seen_proto == 1 && seen_mark == 1, "mismatch not counted as a protocol error");
  expect_true(seen_dj.size() == 1 && seen_dj[0].kind == DJ_ABORT &&
                  seen_dj[0].child_ports == 4'b0011 && seen_dj[0].outcome == OUT_ABORT_REMOTE &&
                  seen_dj[0].epoch == 0, "abort of the root not sent to both children");
  expect_true(e.state == GS_ABORTED && e.epoch == 1 && e.cause == CAUSE_REMOTE,
              "root not aborted");

  // a stale ARRIVE is dropped before its operator is looked at
  clear_seen();
  send_msg(0, FLIT_ARRIVE, root, 0, 0, 64'd30, OP_FADD);
  wait_idle();
  expect_true(seen_stale == 1 && seen_proto == 0 && seen_dj.size() == 0,
              "stale ARRIVE with another operator not dropped as stale");

  // a non-root group also sends the abort up
  clear_seen();
  send_msg(2, FLIT_ARRIVE, mid, 0, 0, 64'd40, OP_FADD);
  wait_idle();
  expect_true(seen_proto == 1 && seen_dj.size() == 1 && seen_dj[0].child_ports == 4'b0101 &&
                  seen_up.size() == 1 && seen_up[0].ftype == FLIT_ABORT && seen_up[0].epoch == 0,
              "abort of the mid group");

  // the ARRIVE of a re-armed group with another operator finds the group ABORTED first
  clear_seen();
  send_msg(0, FLIT_ARRIVE, mid, 1, 0, 64'd50, OP_FADD);
  wait_idle();
  expect_true(seen_proto == 0 && seen_dj.size() == 1 && seen_dj[0].child_ports == 4'b0101 &&
                  model.get(mid).epoch == 2, "ARRIVE to an ABORTED group not aborted as rule 5");

  // an integer ARRIVE to an FADD group
  if (FP32_EN) begin
    clear_seen();
    arrive(fadd, 3, 64'h3F80_0000);
    send_msg(1, FLIT_ARRIVE, fadd, 0, 0, 64'd60, OP_ADD);
    wait_idle();
    expect_true(seen_proto == 1 && seen_dj.size() == 1 && seen_dj[0].kind == DJ_ABORT &&
                    seen_dj[0].child_ports == 4'b0010 && completions_of(fadd) == 0 &&
                    model.get(fadd).state == GS_ABORTED, "abort of the FADD group");
  end
  finish_test();
endtask

// The fold format of a received operator is compared with the group's: FADD, BADD and HADD
// children abort a fold group of another format, and an operator without a format matches only a
// group without one.
task automatic test_format_mismatch();
  int hadd_root = 60;
  int badd_mid = 61;
  int fadd_root = 62;
  int add_root = 63;
  entry_t e;
  test_name = "format_mismatch";
  reset_dut();
  wait_init();
  configure(add_root, 64'h1, 4'b0011, 1, OP_ADD);
  if (FP32_EN) begin
    configure(hadd_root, 64'h1, 4'b1111, 1, OP_HADD);
    configure(badd_mid, 64'h2, 4'b0011, 0, OP_BADD);
    configure(fadd_root, 64'h4, 4'b0001, 1, OP_FADD);
  end
  wait_idle();

  // an operator without a fold format under an integer group is counted, one with a format aborts
  clear_seen();
  send_msg(0, FLIT_ARRIVE, add_root, 0, 0, 64'd3, OP_BMAX);
  wait_idle();
  expect_true(seen_proto == 0 && seen_mark == 0 && model.get(add_root).child_arrived == 4'b0001,
              "BMAX ARRIVE under an ADD group not counted");
  clear_seen();
  send_msg(1, FLIT_ARRIVE, add_root, 0, 0, 64'h3C00, OP_HADD);
  wait_idle();
  e = model.get(add_root);
  expect_true(seen_proto == 1 && seen_mark == 1 && e.state == GS_ABORTED && e.epoch == 1,
              "HADD ARRIVE under an ADD group not aborted");
  expect_true(seen_dj.size() == 1 && seen_dj[0].kind == DJ_ABORT && seen_dj[0].child_ports == 4'b0011,
              "abort of the ADD group not sent to both children");

  if (FP32_EN) begin
    // FADD and BADD under HADD abort to every child, the sender included
    clear_seen();
    send_msg(0, FLIT_ARRIVE, hadd_root, 0, 0, 64'h3F80_0000, OP_FADD);
    wait_idle();
    e = model.get(hadd_root);
    expect_true(seen_proto == 1 && seen_mark == 1 && e.state == GS_ABORTED && e.epoch == 1 &&
                    e.cause == CAUSE_REMOTE, "FADD ARRIVE under an HADD group not aborted");
    expect_true(seen_dj.size() == 1 && seen_dj[0].child_ports == 4'b1111 &&
                    seen_dj[0].op == OP_HADD && completions_of(hadd_root) == 0,
                "abort of the HADD group for an FADD child");
    send_cmd(hadd_root, CMD_REARM);
    wait_idle();
    clear_seen();
    send_msg(1, FLIT_ARRIVE, hadd_root, 1, 0, 64'h3F80, OP_BADD);
    wait_idle();
    e = model.get(hadd_root);
    expect_true(seen_proto == 1 && seen_mark == 1 && e.state == GS_ABORTED && e.epoch == 2,
                "BADD ARRIVE under an HADD group not aborted");
    send_cmd(hadd_root, CMD_REARM);
    wait_idle();

    // HMAX has no fold format, so it aborts an HADD group too
    clear_seen();
    send_msg(2, FLIT_ARRIVE, hadd_root, 2, 0, 64'h3C00, OP_HMAX);
    wait_idle();
    e = model.get(hadd_root);
    expect_true(seen_proto == 1 && seen_mark == 1 && e.state == GS_ABORTED && e.epoch == 3,
                "HMAX ARRIVE under an HADD group not aborted");
    send_cmd(hadd_root, CMD_REARM);
    wait_idle();

    // matching formats are counted, and the completion goes to the fold with the group's format
    clear_seen();
    for (int port = 0; port < NUM_CHILDREN; port++)
      send_msg(port, FLIT_ARRIVE, hadd_root, 3, 0, 64'hFFFF_FFFF_ABCD_3C00 + 64'(port), OP_HADD);
    arrive(hadd_root, 0, 64'h1234_5678_ABCD_4000);
    wait_idle();
    expect_true(seen_proto == 0 && seen_mark == 0 && completions_of(hadd_root) == 1 &&
                    fold_outputs == 1, "HADD children under an HADD group not counted");
    foreach (seen_fold[i]) expect_true(seen_fold[i].fmt == FOLD_F16, "HADD fold job format");

    clear_seen();
    send_msg(0, FLIT_ARRIVE, badd_mid, 0, 0, 64'h3F80, OP_BADD);
    arrive(badd_mid, 1, 64'h4000);
    send_msg(1, FLIT_ARRIVE, badd_mid, 0, 0, 64'h4040, OP_BADD);
    wait_idle();
    expect_true(seen_proto == 0 && seen_mark == 0 && completions_of(badd_mid) == 1 &&
                    seen_fold.size() == 2 && seen_fold[1].send && !seen_fold[1].root,
                "BADD children under a BADD group not counted");
    foreach (seen_fold[i]) expect_true(seen_fold[i].fmt == FOLD_BF16, "BADD fold job format");
    e = model.get(badd_mid);
    send_msg(PORT_PARENT, FLIT_RELEASE, badd_mid, e.epoch, e.sense, 64'h40C0);
    wait_idle();
    expect_true(seen_dj.size() == 1 && seen_dj[0].kind == DJ_RELEASE && seen_dj[0].op == OP_BADD,
                "release of the BADD group");

    // HADD under FADD
    clear_seen();
    arrive(fadd_root, 2, 64'h3F80_0000);
    send_msg(0, FLIT_ARRIVE, fadd_root, 0, 0, 64'h3C00, OP_HADD);
    wait_idle();
    e = model.get(fadd_root);
    expect_true(seen_proto == 1 && seen_mark == 1 && e.state == GS_ABORTED &&
                    completions_of(fadd_root) == 0, "HADD ARRIVE under an FADD group not aborted");
  end
  finish_test();
endtask

// s0 of the first event of a kind on the watched group
function automatic longint first_s0(ev_kind_e kind);
  foreach (group_ev[i]) if (group_ev[i].kind == kind) return group_s0[i];
  return -1;
endfunction

// an event that can abort a fold group waits behind the event that completes it
task automatic test_fold_hold(op_e op);
  int group = 48;
  longint abort_s0;
  test_name = {fold_name(op), "_hold"};
  reset_dut();
  wait_init();
  configure(group, 64'h3, 4'b0001, 1, op);
  wait_idle();

  // a child ABORT queued with the completing arrival
  clear_seen();
  send_msg(0, FLIT_ARRIVE, group, 0, 0, 64'h3F80_0000);
  arrive(group, 0, 64'h3F80_0000);
  wait_idle();
  watch(group);
  arrive(group, 1, 64'h4000_0000);
  send_msg(0, FLIT_ABORT, group, 0, 0);
  wait_idle();
  abort_s0 = first_s0(EV_MSG);
  expect_true(abort_s0 > fold_free_cycle[group], "child ABORT granted before the sum left");
  expect_true(fold_outputs == 1 && fold_cancels == 0 && seen_mark == 1,
              "completed episode not released before the abort");

  // a local arrival that aborts at once on a faulted port
  send_cmd(group, CMD_REARM);
  wait_idle();
  clear_seen();
  send_msg(0, FLIT_ARRIVE, group, 1, 0, 64'h3F80_0000);
  arrive(group, 0, 64'h3F80_0000);
  wait_idle();
  watch(group);
  arrive(group, 1, 64'h4000_0000);
  arrive(group, 0, 64'h4040_0000);
  // the fault comes once the completion is in the fold, while the second arrival waits
  while (!fold_busy()) @(negedge clk_i);
  port_fault[0] = 1'b1;
  wait_idle();
  port_fault[0] = 1'b0;
  expect_true(group_s0.size() == 2 && group_s0[1] > fold_free_cycle[group],
              "arrival on a faulted port granted before the sum left");
  expect_true(fold_outputs == 1 && fold_cancels == 0 && seen_mark == 1 &&
                  seen_dec.size() == 3 && seen_dec[2].outcome == OUT_REF_ABORTED,
              "arrival on a faulted port did not abort the next episode");

  // an integer ARRIVE of the current epoch queued with the completing arrival, which the fold group
  // aborts for its operator once the episode is out
  send_cmd(group, CMD_REARM);
  wait_idle();
  clear_seen();
  send_msg(0, FLIT_ARRIVE, group, 2, 0, 64'h3F80_0000);
  arrive(group, 0, 64'h3F80_0000);
  wait_idle();
  watch(group);
  arrive(group, 1, 64'h4000_0000);
  send_msg(0, FLIT_ARRIVE, group, 2, 1, 64'd5, OP_ADD);
  wait_idle();
  expect_true(group_ev.size() == 2 && group_ev[1].kind == EV_MSG && group_s0[1] > fold_free_cycle[group],
              "integer ARRIVE granted before the sum left");
  expect_true(fold_outputs == 1 && fold_cancels == 0 && seen_mark == 1 && seen_proto == 1 &&
                  model.get(group).state == GS_ABORTED, "completed episode not released before the abort");

  // an arrival from a member outside the group, queued right behind the completing one
  send_cmd(group, CMD_REARM);
  wait_idle();
  clear_seen();
  send_msg(0, FLIT_ARRIVE, group, 3, 0, 64'h3F80_0000);
  arrive(group, 0, 64'h3F80_0000);
  wait_idle();
  watch(group);
  arrive(group, 1, 64'h4000_0000);
  arrive(group, 2, 64'h4040_0000);
  wait_idle();
  expect_true(group_s0.size() == 2 && group_s0[1] - group_s0[0] > 2 && group_s0[1] > fold_free_cycle[group],
              "arrival of a non-member granted before the sum left");
  expect_true(fold_outputs == 1 && fold_cancels == 0 && seen_dec.size() == 3 && !seen_dec[2].counted,
              "completed episode around the non-member's arrival");

  // an ARRIVE of another fold format offered in the slot after the completing arrival, which
  // carries the fold bit itself and is aborted for its format once the episode is out
  clear_seen();
  send_msg(0, FLIT_ARRIVE, group, 3, 1, 64'h3F80_0000);
  arrive(group, 0, 64'h3F80_0000);
  wait_idle();
  watch(group);
  arrive(group, 1, 64'h4000_0000);
  while (!(arr_pop && arr_q.size() != 0 && arr_q[0].arrival.member == 1)) @(negedge clk_i);
  send_msg(0, FLIT_ARRIVE, group, 3, 0, 64'h3C00, (op == OP_HADD) ? OP_FADD : OP_HADD);
  wait_idle();
  expect_true(group_ev.size() == 2 && group_ev[1].kind == EV_MSG && group_s0[1] > fold_free_cycle[group],
              "ARRIVE of another format granted before the sum left");
  expect_true(fold_outputs == 1 && fold_cancels == 0 && seen_mark == 1 && seen_proto == 1 &&
                  model.get(group).state == GS_ABORTED,
              "ARRIVE of another format not aborted after the release");
  watch(-1);
  finish_test();
endtask
