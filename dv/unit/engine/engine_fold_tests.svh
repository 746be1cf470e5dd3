// wait of the arrival at the head of the queue, by operator of its group
longint head_wait;
longint max_other_wait;
int     other_grants_no_room;

always @(posedge clk_i) begin
  if (!rst_ni || !arr_valid || arr_pop) begin
    head_wait <= 0;
  end else begin
    head_wait <= head_wait + 1;
    if (!is_fold(model.get(int'(arr_event.group)).op) && head_wait + 1 > max_other_wait)
      max_other_wait <= head_wait + 1;
  end
  if (rst_ni && arr_pop && fold_done_free == '0 && !is_fold(model.get(int'(arr_event.group)).op))
    other_grants_no_room <= other_grants_no_room + 1;
end

function automatic int count_outcome(outcome_e outcome, int first, int last);
  int n = 0;
  foreach (seen_dec[i])
  if (seen_dec[i].outcome == outcome && int'(seen_dec[i].group) >= first &&
      int'(seen_dec[i].group) <= last)
    n++;
  return n;
endfunction

// more open FADD episodes than completion entries, mixed with integer groups
task automatic test_fold_contexts();
  localparam int FaddFirst = 50;
  localparam int FaddGroups = 6;
  localparam int IntFirst = 60;
  localparam int IntGroups = 2;
  localparam int ChildGroup = 57;
  int completed;
  int counted_fadd;
  test_name = "fold_contexts";
  reset_dut();
  wait_init();
  for (int g = 0; g < FaddGroups; g++)
    configure(FaddFirst + g, 64'h3 << (2 * g), 4'b0000, 1, OP_FADD);
  for (int g = 0; g < IntGroups; g++)
    configure(IntFirst + g, 64'h3 << (2 * (FaddGroups + g)), 4'b0000, 1, OP_ADD);
  configure(ChildGroup, '0, 4'b0001, 1, OP_FADD);
  wait_idle();
  clear_seen();
  max_other_wait = 0;
  other_grants_no_room = 0;

  // every FADD group opens an episode, and completions with a slow sum fill every entry
  fold_delay = 300;
  // an FADD arrival that may complete waits for a free entry, so the episodes open first
  for (int g = 0; g < FaddGroups; g++) arrive(FaddFirst + g, 2 * g, 64'h3F80_0000);
  while (seen_dec.size() < FaddGroups) @(negedge clk_i);
  send_msg(0, FLIT_ARRIVE, ChildGroup, 0, 0, 64'h4000_0000);
  for (int g = 0; g < FOLD_DONE - 1; g++) arrive(FaddFirst + g, 2 * g + 1, 64'h3F80_0000);
  while (seen_dec.size() < FaddGroups + FOLD_DONE - 1) @(negedge clk_i);
  for (int wait_cycles = 0; wait_cycles < 100 && fold_done_free != '0; wait_cycles++)
    @(negedge clk_i);
  expect_true(fold_done_free == '0, "completion entries not all taken");

  // integer arrivals go on while every entry is taken, and no FADD arrival is refused
  for (int g = 0; g < IntGroups; g++) begin
    arrive(IntFirst + g, 2 * (FaddGroups + g), 64'(g));
    arrive(IntFirst + g, 2 * (FaddGroups + g) + 1, 64'(g));
  end
  for (int g = FOLD_DONE - 1; g < FaddGroups; g++) arrive(FaddFirst + g, 2 * g + 1, 64'h3F80_0000);
  wait_idle();
  counted_fadd = 0;
  foreach (seen_dec[i]) begin
    if (int'(seen_dec[i].group) >= FaddFirst && int'(seen_dec[i].group) < FaddFirst + FaddGroups) begin
      expect_true(seen_dec[i].counted, "FADD arrival refused");
      counted_fadd++;
    end
  end
  expect_true(counted_fadd == 2 * FaddGroups, "FADD arrivals missing");
  expect_true(other_grants_no_room > 0, "no integer arrival granted while every entry was taken");
  completed = fold_outputs;
  expect_true(completed == FaddGroups + 1, "open episodes did not complete");
  fold_delay = 6;

  // random interleaving
  clear_seen();
  max_other_wait = 0;
  for (int round = 0; round < 40; round++) begin
    int order[$];
    for (int m = 0; m < 2 * (FaddGroups + IntGroups); m++) order.push_back(m);
    order.shuffle();
    foreach (order[i]) begin
      int m = order[i];
      int g = (m < 2 * FaddGroups) ? FaddFirst + m / 2 : IntFirst + (m / 2 - FaddGroups);
      if (!member_pending[m]) arrive(g, m, {$urandom, 32'h3F80_0000 + ($urandom & 32'hFFFF)});
      if ($urandom_range(3) == 0) @(negedge clk_i);
    end
    repeat ($urandom_range(120, 20)) @(negedge clk_i);
  end
  // finish every open episode
  for (int pass = 0; pass < 8; pass++) begin
    wait_idle();
    for (int m = 0; m < 2 * (FaddGroups + IntGroups); m++) begin
      int g = (m < 2 * FaddGroups) ? FaddFirst + m / 2 : IntFirst + (m / 2 - FaddGroups);
      entry_t e = model.get(g);
      if (!member_pending[m] && e.counter != $countones(e.member_mask)) arrive(g, m, 64'h3F80_0000);
    end
  end
  wait_idle();
  for (int i = 0; i < FaddGroups + IntGroups; i++) begin
    int g = (i < FaddGroups) ? FaddFirst + i : IntFirst + i - FaddGroups;
    entry_t e = model.get(g);
    expect_true(e.state == GS_ACTIVE && e.counter == $countones(e.member_mask), $sformatf(
                "group %0d left open", g));
  end
  $display("  %0d decisions, %0d sums, longest integer wait %0d", seen_dec.size(), fold_outputs,
           max_other_wait);
  foreach (seen_dec[i]) expect_true(seen_dec[i].counted, "arrival refused");
  // a waiting arrival is granted within the scheduler's 63-grant bound
  expect_true(max_other_wait <= 2 * 63 + 2, "integer arrival held at the head of the queue");
  finish_test();
endtask

// grants of the watched group that reserved a completion entry
int done_grants[$];

always @(negedge clk_i) begin
  if (rst_ni && ev_valid && int'(ev.group) == watch_group)
    done_grants.push_back(u_sched.done_resv_q[0]);
end

// s0 of every event on the watched group after the first, counted from the first
function automatic string grant_offsets();
  string text = "";
  foreach (group_s0[i]) text = {text, $sformatf(" %0d", group_s0[i] - group_s0[0])};
  return text;
endfunction

// four child ARRIVEs of one fold group offered in the same cycle
task automatic lockstep_arrivals(int group, bit sense, int first_port = 0);
  watch(group);
  done_grants.delete();
  for (int p = 0; p < NUM_CHILDREN; p++)
    send_msg((first_port + p) % NUM_CHILDREN, FLIT_ARRIVE, group, model.get(group).epoch, sense,
             64'h3F80_0000 + 64'(p << 20));
endtask

// Each ARRIVE after the first knows from the count that the one before it read that it cannot
// have completed the group, so the four take adjacent slots whatever the latest write of the
// engine was. Only the last reserves the completion entry, and the first as well when the latest
// write was to another group.
task automatic test_fold_lockstep(op_e op);
  int root = 20;
  int mid = 21;
  int other = 22;
  entry_t e;
  test_name = {fold_name(op), "_lockstep"};
  reset_dut();
  wait_init();
  configure(root, '0, 4'b1111, 1, op);
  configure(mid, '0, 4'b1111, 0, op);
  configure(other, 64'h1, 4'b0000, 1, OP_ADD);
  wait_idle();

  // the latest write before the burst is to another group, so the group's count is not known
  for (int pass = 0; pass < 2; pass++) begin
    int group = pass == 0 ? root : mid;
    string where = pass == 0 ? "root" : "mid hub";
    clear_seen();
    arrive(other, 0, 64'd1);
    wait_idle();
    clear_seen();
    lockstep_arrivals(group, model.get(group).sense, pass);
    wait_idle();
    $display("  %s: grants at%s, entries reserved %p", where, grant_offsets(), done_grants);
    expect_true(group_s0.size() == NUM_CHILDREN, "ARRIVEs missing");
    for (int i = 1; i < NUM_CHILDREN; i++)
      expect_true(group_s0[i] - group_s0[i-1] == 2, "lockstep ARRIVEs not at t, t+2, t+4, t+6");
    expect_true(done_grants[0] && !done_grants[1] && !done_grants[2] && done_grants[3],
                "completion entry reserved by an ARRIVE that cannot complete");
    expect_true(completions_of(group) == 1 && fold_outputs == 1, "episode not completed once");
    if (pass == 1) begin
      e = model.get(mid);
      send_msg(PORT_PARENT, FLIT_RELEASE, mid, e.epoch, e.sense, 64'h4000_0000);
      wait_idle();
    end
  end

  // after the mid hub's own release the count is known, so the ARRIVEs take adjacent slots
  clear_seen();
  lockstep_arrivals(mid, model.get(mid).sense, 2);
  wait_idle();
  $display("  mid hub after its release: grants at%s, entries reserved %p", grant_offsets(),
           done_grants);
  expect_true(group_s0.size() == NUM_CHILDREN, "ARRIVEs missing");
  for (int i = 1; i < NUM_CHILDREN; i++)
    expect_true(group_s0[i] - group_s0[i-1] == 2, "ARRIVEs after a release not in adjacent slots");
  expect_true(!done_grants[0] && !done_grants[1] && !done_grants[2] && done_grants[3],
              "completion entry reserved by an ARRIVE that cannot complete");
  watch(-1);
  finish_test();
endtask

// With the completion entry taken by another group, the ARRIVEs that cannot complete go ahead and
// the last one waits for the entry.
task automatic test_fold_reserve(op_e op);
  int group = 24;
  int first = 41;
  int second = 42;
  longint freed;
  test_name = {fold_name(op), "_reserve"};
  reset_dut();
  wait_init();
  configure(group, '0, 4'b1111, 1, op);
  configure(first, 64'h1, 4'b0000, 1, op);
  configure(second, 64'h2, 4'b0000, 1, op);
  wait_idle();
  clear_seen();

  // every entry taken for a long while, then an abort and a re-arm of the group, which write its
  // count last
  fill_fold(first, second);
  send_msg(0, FLIT_ABORT, group, model.get(group).epoch, 0);
  send_cmd(group, CMD_REARM);
  while (cmd_q.size() != 0 || !cmd_resp_valid) @(negedge clk_i);
  expect_true(fold_done_free == '0, "completion entry freed before the ARRIVEs");
  lockstep_arrivals(group, model.get(group).sense);
  wait_idle();
  freed = fold_free_cycle[first];
  $display("  grants at%s, entry free at +%0d, entries reserved %p", grant_offsets(),
           freed - group_s0[0], done_grants);
  expect_true(group_s0.size() == NUM_CHILDREN, "ARRIVEs missing");
  for (int i = 1; i < NUM_CHILDREN - 1; i++)
    expect_true(group_s0[i] - group_s0[i-1] == 2 && group_s0[i] < freed,
                "ARRIVE that cannot complete waited for the completion entry");
  expect_true(group_s0[NUM_CHILDREN-1] > freed, "completing ARRIVE granted without an entry");
  expect_true(!done_grants[0] && !done_grants[1] && !done_grants[2] && done_grants[3],
              "completion entry reserved by an ARRIVE that cannot complete");
  expect_true(completions_of(group) == 1, "episode not completed once");
  fold_delay = 6;
  watch(-1);
  finish_test();
endtask
