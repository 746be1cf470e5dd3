// events on one group, with the cycle each entered the engine
longint group_s0[$];
event_t group_ev[$];
int     watch_group = -1;

always @(negedge clk_i) begin
  if (ev_valid && int'(ev.group) == watch_group) begin
    group_s0.push_back(cycle);
    group_ev.push_back(ev);
  end
end

task automatic watch(int group);
  group_s0.delete();
  group_ev.delete();
  watch_group = group;
endtask

task automatic expect_back_to_back(int count, string what);
  expect_true(group_s0.size() >= count, {what, ": events missing"});
  for (int i = 1; i < count; i++)
    expect_true(group_s0[i] - group_s0[i-1] == 2, {what, ": events not in adjacent slots"});
endtask

function automatic int release_count(int group);
  int n = 0;
  foreach (seen_dj[i]) if (seen_dj[i].kind == DJ_RELEASE && int'(seen_dj[i].group) == group) n++;
  return n;
endfunction

function automatic logic [DATA_W-1:0] release_result(int group);
  foreach (seen_dj[i])
  if (seen_dj[i].kind == DJ_RELEASE && int'(seen_dj[i].group) == group) return seen_dj[i].result;
  return 'x;
endfunction

// early messages that the link commits give what the same messages give whole
task automatic test_early_commit();
  int group = 25;
  int upper = 26;
  logic [DATA_W-1:0] early_result;
  entry_t e;
  test_name = "early_commit";
  reset_dut();
  wait_init();
  configure(group, 64'h3, 4'b0011, 1, OP_ADD);
  configure(upper, 64'h4, 4'b0100, 0, OP_XOR);
  wait_idle();
  clear_seen();

  // early child ARRIVEs between arrivals, every event on the group in adjacent slots
  watch(group);
  arrive(group, 0, 64'd100);
  send_early(0, RX_EARLY_COMMIT, FLIT_ARRIVE, group, 0, 0, 64'd20);
  send_early(1, RX_EARLY_COMMIT, FLIT_ARRIVE, group, 0, 0, 64'h1_0000_0000);
  arrive(group, 1, 64'd3);
  wait_idle();
  expect_back_to_back(4, "early episode");
  expect_true(group_ev[1].early && group_ev[2].early && !group_ev[3].early,
              "early flag of the granted events");
  expect_true(early_commits == 2 && early_kills == 0, "early commits");
  expect_true(release_count(group) == 1, "release of the early episode");
  early_result = release_result(group);
  expect_true(early_result == 64'h1_0000_0000 + 64'd123, "sum of the early episode");

  // the same episode with whole messages
  clear_seen();
  watch(group);
  arrive(group, 0, 64'd100);
  send_early(0, RX_WHOLE, FLIT_ARRIVE, group, 0, 1, 64'd20);
  send_early(1, RX_WHOLE, FLIT_ARRIVE, group, 0, 1, 64'h1_0000_0000);
  arrive(group, 1, 64'd3);
  wait_idle();
  expect_back_to_back(4, "whole episode");
  expect_true(release_count(group) == 1 && release_result(group) == early_result,
              "whole episode differs from the early one");

  // non-root: early child ARRIVE completes the subtree, then early RELEASE and ABORT from above
  clear_seen();
  arrive(upper, 2, 64'h0F0F);
  send_early(2, RX_EARLY_COMMIT, FLIT_ARRIVE, upper, 0, 0, 64'hFF00);
  wait_idle();
  expect_true(seen_up.size() == 1 && seen_up[0].operand == 64'hF00F, "up ARRIVE from early child");
  send_early(PORT_PARENT, RX_EARLY_COMMIT, FLIT_RELEASE, upper, 0, 0, 64'hCAFE_F00D);
  wait_idle();
  expect_true(release_count(upper) == 1 && release_result(upper) == 64'hCAFE_F00D,
              "early release from the parent");
  send_early(PORT_PARENT, RX_EARLY_COMMIT, FLIT_ABORT, upper, 0, 1);
  send_cmd(upper, CMD_READ);
  wait_idle();
  e = seen_cmd[0].entry;
  expect_true(e.state == GS_ABORTED && e.epoch == 1 && seen_mark == 1, "early abort from the parent");
  expect_true(early_commits == 5 && early_kills == 0, "early commit count");
  finish_test();
endtask

// Early messages killed while they are in the engine: the link misses the decision cycle, the
// CRC beat is bad, or the header beat is bad. Each kill sits between two events on the group that
// its header names, and the message comes again whole and is counted once.
task automatic test_early_kill();
  int group = 27;
  int other = 28;
  int upper = 29;
  int fadd = 30;
  entry_t entry_before;
  entry_t entry_after;
  bit replayed;
  int arrivals_first;
  rx_item_t item;
  msg_t m;
  test_name = "early_kill";
  reset_dut();
  wait_init();
  configure(group, 64'hF, 4'b0001, 1, OP_ADD);
  configure(other, 64'h30, 4'b0001, 1, OP_ADD);
  configure(upper, 64'h40, 4'b0010, 0, OP_ADD);
  if (FP32_EN) configure(fadd, 64'h80, 4'b0100, 1, OP_FADD);
  wait_idle();

  for (int mode = 0; mode < 4; mode++) begin
    int sense = model.get(group).sense;
    int kills = early_kills;
    clear_seen();
    send_cmd(group, CMD_READ);
    wait_idle();
    entry_before = seen_cmd[0].entry;
    clear_seen();

    // 0 late, 1 bad CRC, 2 header with another group, 3 header with another type
    m = '0;
    m.ftype = FLIT_ARRIVE;
    m.group = FLIT_GROUP_W'((mode == 2) ? other : group);
    m.sense = sense;
    m.operand = 64'd1000 * (mode + 1);
    item = plan_item(m, (mode == 0) ? RX_EARLY_LATE : (mode == 1) ? RX_EARLY_CRC :
                     RX_EARLY_HEADER);
    if (mode >= 2) begin
      // a child ABORT would wait a slot behind the first arrival, so the other type is RELEASE
      item.header.ftype = (mode == 3) ? FLIT_RELEASE : FLIT_ARRIVE;
      item.header.group = FLIT_GROUP_W'(group);
    end

    // the kill is read forwarded from the first arrival, and the event in the next slot reads the
    // first arrival's entry forwarded past the kill; with FP32 the read waits a slot behind the
    // kill, as every command does, so the second arrival and a message that came again at once
    // may be in it
    watch(group);
    arrive(group, 0, 64'd1);
    rx_q[0].push_back(item);
    arrive(group, 1, 64'd2);
    send_cmd(group, CMD_READ);
    while (group_s0.size() < 4) @(negedge clk_i);
    wait_idle();
    expect_back_to_back(3, "kill between events");
    expect_true(group_ev[1].early && group_ev[1].kind == EV_MSG, "killed event not early");
    expect_true(early_kills == kills + 1, "message not killed");
    expect_true(seen_dec.size() == 2 && seen_dec[0].counted && seen_dec[1].counted,
                "arrivals around the kill");
    entry_after = seen_cmd[0].entry;
    replayed = entry_after.child_arrived[0] && !entry_before.child_arrived[0];
    arrivals_first = 0;
    foreach (group_ev[i]) begin
      if (group_ev[i].kind == EV_CMD) break;
      if (group_ev[i].kind == EV_ARRIVE) arrivals_first++;
    end
    expect_true(arrivals_first inside {1, 2}, "arrivals before the read");
    expect_true(
        entry_after.counter == entry_before.counter - COUNT_W'(arrivals_first) - COUNT_W'(replayed) &&
                    entry_after.acc == entry_before.acc + ((arrivals_first == 2) ? 64'd3 : 64'd1) +
                    (replayed ? m.operand : '0) &&
                    entry_after.child_arrived == (entry_before.child_arrived | NUM_CHILDREN'(replayed)) &&
                    entry_after.state == GS_ACTIVE &&
                    entry_after.epoch == entry_before.epoch && entry_after.sense == entry_before.sense,
        "entry after the kill is not the arrivals'");
    expect_true(seen_dj.size() == 0 && seen_up.size() == 0 && seen_mark == 0 && seen_proto == 0 &&
                    seen_stale == 0 && seen_fold.size() == 0, "output of a killed message");
    expect_slots_free();

    // the message again, whole, then the rest of the episode
    while (rx_q[0].size() != 0) @(negedge clk_i);
    wait_idle();
    expect_true(replays == mode + 1, "killed message did not come again");
    if (mode == 2) begin
      arrive(other, 4, 64'd5);
      arrive(other, 5, 64'd6);
      send_early(0, RX_WHOLE, FLIT_ARRIVE, group, 0, sense, 64'd7000);
      m.operand = 64'd7000;
    end
    arrive(group, 2, 64'd3);
    arrive(group, 3, 64'd4);
    wait_idle();
    expect_true(seen_proto == 0 && seen_stale == 0, "replayed message refused");
    expect_true(release_count(group) == 1 && release_result(group) == 64'd10 + m.operand,
                "episode after the kill");
    if (mode == 2) begin
      expect_true(release_count(other) == 1 && release_result(other) == 64'd3011,
                  "message with the bad header not counted in its own group");
    end
  end

  // a kill of the ARRIVE that would complete a subtree sends nothing up
  clear_seen();
  arrive(upper, 6, 64'd40);
  send_early(1, RX_EARLY_CRC, FLIT_ARRIVE, upper, 0, 0, 64'd2);
  while (replays < 5) begin
    @(negedge clk_i);
    expect_true(seen_up.size() == 0, "up ARRIVE from a killed message");
  end
  wait_idle();
  expect_true(seen_up.size() == 1 && seen_up[0].operand == 64'd42, "up ARRIVE after the replay");

  // a kill of the FADD child ARRIVE that would complete the episode starts no fold
  if (FP32_EN) begin
    clear_seen();
    arrive(fadd, 7, 64'h3F80_0000);
    wait_idle();
    expect_true(seen_fold.size() == 1 && !seen_fold[0].complete, "fold job of the member");
    send_early(2, RX_EARLY_LATE, FLIT_ARRIVE, fadd, 0, 0, 64'h4000_0000);
    while (replays < 6) begin
      @(negedge clk_i);
      expect_true(seen_fold.size() == 1, "fold job from a killed message");
    end
    wait_idle();
    expect_true(seen_fold.size() == 2 && seen_fold[1].complete && fold_outputs == 1,
                "fold completion after the replay");
  end
  finish_test();
endtask
