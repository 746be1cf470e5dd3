// wait of the arrival at the head of the queue, by operator of its group
longint head_wait;
longint max_other_wait;
int     other_grants_no_room;

always @(posedge clk_i) begin
  if (!rst_ni || !arr_valid || arr_pop) begin
    head_wait <= 0;
  end else begin
    head_wait <= head_wait + 1;
    if (model.get(int'(arr_event.group)).op != OP_FADD && head_wait + 1 > max_other_wait)
      max_other_wait <= head_wait + 1;
  end
  if (rst_ni && arr_pop && fold_done_free == '0 && model.get(int'(arr_event.group)).op != OP_FADD)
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
