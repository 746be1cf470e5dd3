module tb_fold;
  import ddb_pkg::*;

  localparam int unsigned NUM_CTX = 4;
  localparam longint unsigned WATCHDOG_CYCLES = 400_000;
  localparam int unsigned MAX_ERRORS_SHOWN = 10;
  localparam int unsigned WINDOW = 8;
  localparam int unsigned ABORT_PERCENT = 15;
  localparam int unsigned READY_PERCENT = 75;
  localparam int unsigned LATENCY_ROUNDS = 8;
  localparam int unsigned MEMBER_LEVELS = $clog2(NUM_MEMBERS);
  localparam int unsigned ADDER_LATENCY = 2;

  // latency of this design after the last input: the first member add waits one cycle for
  // its decision and one for the read, and the two first adds of the top tree share the adder
  localparam int unsigned MEMBER_LAST_BOUND = 2 + MEMBER_LEVELS * ADDER_LATENCY;
  localparam int unsigned CHILD_LAST_BOUND = 1 + 3 * ADDER_LATENCY;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;
  int unsigned errors = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: test still running after %0d cycles", cycle);
    end
  end

  task automatic fail(string message);
    errors++;
    if (errors <= MAX_ERRORS_SHOWN) begin
      $display("ERROR cycle %0d: %s", cycle, message);
    end
  endtask

  // vectors
  typedef struct {
    logic [NUM_MEMBERS-1:0]            mask;
    logic [NUM_CHILDREN-1:0]           children;
    logic                              root;
    logic [NUM_MEMBERS-1:0][FP_W-1:0]  operand;
    logic [NUM_CHILDREN-1:0][FP_W-1:0] partial;
    logic [FP_W-1:0]                   expected;
  } case_t;

  case_t cases[$];

  task automatic load(string path);
    int file;
    string line;
    file = $fopen(path, "r");
    if (file == 0) begin
      $fatal(1, "cannot open %s", path);
    end
    while ($fgets(
        line, file
    ) > 0) begin
      case_t vector;
      int position;
      int read;
      if (line.len() < 2 || line[0] == "#") continue;
      read = $sscanf(line, "%h %h %h", vector.mask, vector.children, vector.root);
      if (read != 3) $fatal(1, "bad line in %s: %s", path, line);
      // fixed columns: 16 + 1 + 1 characters and three spaces before the operands
      position = 21;
      for (int m = 0; m < NUM_MEMBERS; m++) begin
        void'($sscanf(line.substr(position, position + 7), "%h", vector.operand[m]));
        position += 9;
      end
      for (int i = 0; i < NUM_CHILDREN; i++) begin
        void'($sscanf(line.substr(position, position + 7), "%h", vector.partial[i]));
        position += 9;
      end
      void'($sscanf(line.substr(position, position + 7), "%h", vector.expected));
      cases.push_back(vector);
    end
    $fclose(file);
    if (cases.size() == 0) begin
      $fatal(1, "no vectors in %s", path);
    end
  endtask

  // episodes as the engine sees them
  class episode_c;
    int id;
    int case_index;
    logic [GROUP_W-1:0] group;
    logic [EPOCH_W-1:0] epoch;
    logic sense;
    int inputs[$];
    int next;
    int abort_after;
    bit started;
    bit completed;
    bit finished;
    bit aborted;
    bit cancel_sent;
    longint unsigned complete_cycle;
    int latency;
  endclass

  episode_c                                       active                 [          $];
  int                                             episode_count = 0;
  int                                             finished_count = 0;
  int                                             aborted_count = 0;
  int                                             max_latency_member = 0;
  int                                             max_latency_child = 0;
  int                                             most_contexts = 0;
  int                                             late_aborts = 0;
  int                                             queued_leaves = 0;

  // member result registers, and which episode has each member counted
  logic      [      NUM_MEMBERS-1:0][ DATA_W-1:0] result_reg;
  int                                             owner                  [NUM_MEMBERS];
  logic      [      NUM_MEMBERS-1:0]              in_use;
  logic                                           park_valid;
  logic      [         MEMBER_W-1:0]              park_member;
  logic      [           DATA_W-1:0]              park_value;

  // dut
  logic                                           job_valid;
  logic      [          GROUP_W-1:0]              job_group;
  logic      [          EPOCH_W-1:0]              job_epoch;
  logic                                           job_sense;
  logic      [      NUM_MEMBERS-1:0]              job_member_mask;
  logic                                           job_count;
  logic      [         MEMBER_W-1:0]              job_member;
  logic      [             FP_W-1:0]              job_operand;
  logic                                           job_complete;
  logic                                           job_root;
  logic      [     NUM_CHILDREN-1:0]              job_child_mask;
  logic      [           DATA_W-1:0]              job_acc;
  logic      [           DATA_W-1:0]              job_park;
  logic                                           cancel_valid;
  logic      [          GROUP_W-1:0]              cancel_group;
  logic                                           rd_valid;
  logic      [         MEMBER_W-1:0]              rd_member;
  logic      [             FP_W-1:0]              rd_result;
  logic                                           wr_valid;
  logic      [         MEMBER_W-1:0]              wr_member;
  logic      [           DATA_W-1:0]              wr_result;
  logic      [$clog2(NUM_CTX+1)-1:0]              ctx_free;
  logic      [          NUM_CTX-1:0]              ctx_valid;
  logic      [          NUM_CTX-1:0]              ctx_complete;
  logic      [          NUM_CTX-1:0][GROUP_W-1:0] ctx_group;
  logic                                           out_ready;
  logic                                           up_valid;
  msg_t                                           up_msg;
  logic                                           dj_valid;
  down_job_t                                      dj;
  logic                                           retire_up;
  logic                                           retire_dj;

  ddb_fold_seq #(
      .NUM_CTX(NUM_CTX)
  ) u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .job_valid_i      (job_valid),
      .job_group_i      (job_group),
      .job_epoch_i      (job_epoch),
      .job_sense_i      (job_sense),
      .job_member_mask_i(job_member_mask),
      .job_count_i      (job_count),
      .job_member_i     (job_member),
      .job_operand_i    (job_operand),
      .job_complete_i   (job_complete),
      .job_root_i       (job_root),
      .job_send_i       (1'b1),
      .job_child_mask_i (job_child_mask),
      .job_acc_i        (job_acc),
      .job_park_i       (job_park),
      .cancel_valid_i   (cancel_valid),
      .cancel_group_i   (cancel_group),
      .rd_valid_o       (rd_valid),
      .rd_member_o      (rd_member),
      .rd_result_i      (rd_result),
      .wr_valid_o       (wr_valid),
      .wr_member_o      (wr_member),
      .wr_result_o      (wr_result),
      .ctx_free_o       (ctx_free),
      .ctx_valid_o      (ctx_valid),
      .ctx_complete_o   (ctx_complete),
      .ctx_group_o      (ctx_group),
      .out_ready_i      (out_ready),
      .up_valid_o       (up_valid),
      .up_msg_o         (up_msg),
      .dj_valid_o       (dj_valid),
      .dj_o             (dj),
      .retire_up_o      (retire_up),
      .retire_dj_o      (retire_dj)
  );

  assign rd_result = result_reg[rd_member][FP_W-1:0];

  function automatic episode_c find(logic [GROUP_W-1:0] group);
    foreach (active[i]) begin
      if (active[i].group == group && !active[i].finished && !active[i].aborted) begin
        return active[i];
      end
    end
    return null;
  endfunction

  // the episode whose abort is on the cancel port
  episode_c closing;

  // member register model, port checks and outputs, in one process so that their order is fixed
  always @(posedge clk) begin
    if (rst_n && rd_valid && (owner[rd_member] < 0)) begin
      fail($sformatf("read of member %0d, which no episode has counted", rd_member));
    end
    if (rst_n && wr_valid) begin
      if (owner[wr_member] < 0) begin
        fail($sformatf("write to member %0d, which no open episode has counted", wr_member));
      end else if (cancel_valid && closing != null && owner[wr_member] == closing.id) begin
        fail($sformatf("write to member %0d in the cycle of its abort", wr_member));
      end
      if (wr_result[DATA_W-1:FP_W] != '0) begin
        fail("fold write with upper operand bits set");
      end
      result_reg[wr_member] <= wr_result;
    end
    if (park_valid) begin
      result_reg[park_member] <= park_value;
    end

    if (rst_n && (up_valid || dj_valid) && out_ready) begin
      logic [GROUP_W-1:0] group;
      logic [FP_W-1:0] value;
      episode_c e;
      group = up_valid ? GROUP_W'(up_msg.group) : dj.group;
      value = up_valid ? up_msg.operand[FP_W-1:0] : dj.result[FP_W-1:0];
      e = find(group);
      if (e == null) begin
        fail($sformatf("output for group %0d, which has no open episode", group));
      end else if (!e.completed) begin
        fail($sformatf("output for group %0d before its completion", group));
      end else if (cancel_valid && cancel_group == group) begin
        fail($sformatf("output for group %0d in the cycle of its abort", group));
      end else begin
        case_t vector;
        vector = cases[e.case_index];
        if (value !== vector.expected) begin
          fail($sformatf(
               "case %0d group %0d: sum %08h, expected %08h",
               e.case_index,
               group,
               value,
               vector.expected
               ));
        end
        if (up_valid) begin
          if (vector.root || up_msg.ftype != FLIT_ARRIVE || up_msg.op != OP_FADD ||
              up_msg.epoch != e.epoch || up_msg.sense != e.sense ||
              up_msg.operand[DATA_W-1:FP_W] != '0) begin
            fail($sformatf("case %0d: bad up message", e.case_index));
          end
        end else begin
          if (!vector.root || dj.kind != DJ_RELEASE || dj.outcome != OUT_RELEASED ||
              dj.op != OP_FADD || dj.epoch != e.epoch || dj.sense != e.sense ||
              dj.child_ports != vector.children || !dj.local_members ||
              dj.result[DATA_W-1:FP_W] != '0) begin
            fail($sformatf("case %0d: bad down job", e.case_index));
          end
        end
        if (!cancel_valid && (retire_up != up_valid || retire_dj != dj_valid)) begin
          fail("retire does not follow the output");
        end
        e.latency  = int'(cycle - e.complete_cycle);
        e.finished = 1'b1;
        finished_count++;
        for (int m = 0; m < NUM_MEMBERS; m++) begin
          if (owner[m] == e.id) owner[m] = -1;
        end
      end
    end

    // an abort releases the counted members and drops the episode
    if (rst_n && cancel_valid && closing != null) begin
      if (!closing.finished) begin
        closing.aborted = 1'b1;
        aborted_count++;
        if (closing.completed) late_aborts++;
        if (closing.completed && !(up_valid || dj_valid) &&
            (retire_up == closing_root() || retire_dj != closing_root())) begin
          fail("abort of a completed episode does not retire its output");
        end
      end
      for (int m = 0; m < NUM_MEMBERS; m++) begin
        if (owner[m] == closing.id) owner[m] = -1;
      end
      closing = null;
    end
  end

  function automatic bit closing_root();
    return cases[closing.case_index].root;
  endfunction

  // free contexts seen by the scheduler
  always @(negedge clk) begin
    if (rst_n && !job_valid && !cancel_valid) begin
      int busy;
      busy = 0;
      foreach (active[i]) begin
        if (active[i].started && !active[i].finished && !active[i].aborted) busy++;
      end
      most_contexts = busy > most_contexts ? busy : most_contexts;
      if (u_dut.leaf_count_q != '0) queued_leaves++;
      if (int'(ctx_free) != NUM_CTX - busy) begin
        fail($sformatf("%0d contexts free, expected %0d", ctx_free, NUM_CTX - busy));
      end
    end
  end

  // engine side
  // fields qualified by a valid are driven with noise while it is low
  task automatic idle_inputs();
    logic [GROUP_W-1:0] noise_group;
    noise_group = GROUP_W'($urandom);
    // the group of a context in use, so a leak of the noise into it would show
    if (active.size() > 0 && $urandom_range(0, 1) == 1) begin
      noise_group = active[$urandom_range(0, active.size() - 1)].group;
    end
    job_valid <= 1'b0;
    job_count <= 1'($urandom);
    job_complete <= 1'($urandom);
    job_root <= 1'($urandom);
    job_member <= MEMBER_W'($urandom);
    job_operand <= FP_W'($urandom);
    job_group <= noise_group;
    cancel_valid <= 1'b0;
  endtask

  function automatic bit group_free(logic [GROUP_W-1:0] group);
    foreach (active[i]) begin
      if (active[i].group == group) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic episode_c make_episode(int case_index, int last_kind);
    episode_c e;
    case_t vector;
    int members[$];
    int children[$];
    vector = cases[case_index];
    e = new();
    e.id = episode_count++;
    e.case_index = case_index;
    do begin
      e.group = GROUP_W'($urandom_range(NUM_GROUPS - 1));
    end while (!group_free(
        e.group
    ));
    e.epoch = EPOCH_W'($urandom);
    e.sense = 1'($urandom);
    for (int m = 0; m < NUM_MEMBERS; m++) begin
      if (vector.mask[m]) members.push_back(m);
    end
    for (int i = 0; i < NUM_CHILDREN; i++) begin
      if (vector.children[i]) children.push_back(NUM_MEMBERS + i);
    end
    members.shuffle();
    children.shuffle();
    // last_kind: 0 random, 1 a member last, 2 a child last
    if (last_kind == 2 && children.size() > 0) begin
      int last;
      last = children.pop_back();
      e.inputs = {members, children};
      e.inputs.shuffle();
      e.inputs.push_back(last);
    end else if (last_kind == 1 && members.size() > 0) begin
      int last;
      last = members.pop_back();
      e.inputs = {members, children};
      e.inputs.shuffle();
      e.inputs.push_back(last);
    end else begin
      e.inputs = {members, children};
      e.inputs.shuffle();
    end
    e.next = 0;
    e.abort_after = -1;
    return e;
  endfunction

  // one engine slot: the next input of an episode, or its abort
  task automatic drive_input(episode_c e);
    case_t vector;
    int source;
    bit last;
    vector = cases[e.case_index];
    park_valid <= 1'b0;

    if (e.abort_after >= 0 && e.next >= e.abort_after) begin
      cancel_valid <= 1'b1;
      cancel_group <= e.group;
      closing = e;
      e.cancel_sent = 1'b1;
      e.abort_after = -1;
      return;
    end

    source = e.inputs[e.next];
    last   = e.next == e.inputs.size() - 1;
    e.next++;
    if (source >= NUM_MEMBERS && !last) begin
      return;
    end

    job_valid <= 1'b1;
    job_group <= e.group;
    job_epoch <= e.epoch;
    job_sense <= e.sense;
    job_member_mask <= vector.mask;
    job_count <= source < NUM_MEMBERS;
    job_member <= MEMBER_W'(source % NUM_MEMBERS);
    job_operand <= source < NUM_MEMBERS ? vector.operand[source] : FP_W'($urandom);
    job_complete <= last;
    job_root <= vector.root;
    job_child_mask <= vector.children;
    job_acc <= last ? {vector.partial[1], vector.partial[0]} : DATA_W'({$urandom, $urandom});
    job_park <= last ? {vector.partial[3], vector.partial[2]} : DATA_W'({$urandom, $urandom});
    e.started = 1'b1;
    if (last) begin
      e.completed = 1'b1;
      e.complete_cycle = cycle + 1;
    end
  endtask

  // park a member operand one cycle ahead of its job, as the arrival port would
  task automatic park(episode_c e);
    int source;
    if (e.next >= e.inputs.size()) return;
    if (e.abort_after >= 0 && e.next >= e.abort_after) return;
    source = e.inputs[e.next];
    if (source < NUM_MEMBERS) begin
      park_valid  <= 1'b1;
      park_member <= MEMBER_W'(source);
      park_value  <= {32'($urandom), cases[e.case_index].operand[source]};
      owner[source] = e.id;
    end
  endtask

  function automatic bit fits(int case_index);
    return (cases[case_index].mask & in_use) == '0;
  endfunction

  function automatic int open_count();
    int count;
    count = 0;
    foreach (active[i]) begin
      if (!active[i].finished && !active[i].aborted) count++;
    end
    return count;
  endfunction

  task automatic retire_done();
    for (int i = active.size() - 1; i >= 0; i--) begin
      if (active[i].finished || active[i].aborted) begin
        if (active[i].abort_after < 0) begin
          in_use &= ~cases[active[i].case_index].mask;
          active.delete(i);
        end
      end
    end
  endtask

  // random traffic: several episodes interleaved, random order, random aborts
  task automatic run_random(int first_case, int case_limit, bit with_aborts);
    int pending[$];
    for (int k = first_case; k < case_limit; k++) pending.push_back(k);

    while (pending.size() > 0 || active.size() > 0) begin
      episode_c e;
      episode_c ready[$];

      // start episodes while contexts are left
      for (int w = 0; w < pending.size() && w < WINDOW; w++) begin
        if (open_count() < NUM_CTX && fits(pending[w])) begin
          e = make_episode(pending[w], $urandom_range(2));
          if (with_aborts && ($urandom_range(99) < ABORT_PERCENT)) begin
            e.abort_after = $urandom_range(1, e.inputs.size());
          end
          in_use |= cases[pending[w]].mask;
          active.push_back(e);
          pending.delete(w);
          w--;
        end
      end

      // an episode that still has an input or an abort to send
      foreach (active[i]) begin
        if (!active[i].cancel_sent && (active[i].next < active[i].inputs.size() ||
                                   active[i].abort_after >= 0)) begin
          ready.push_back(active[i]);
        end
      end

      if (ready.size() > 0) begin
        e = ready[$urandom_range(ready.size()-1)];
        park(e);
        @(posedge clk);
        out_ready <= ($urandom_range(99) < READY_PERCENT);
        drive_input(e);
        @(posedge clk);
        out_ready <= ($urandom_range(99) < READY_PERCENT);
        idle_inputs();
      end else begin
        @(posedge clk);
        out_ready <= ($urandom_range(99) < READY_PERCENT);
      end
      retire_done();
    end
  endtask

  // one episode alone, to measure the cycles from its completion to its output
  task automatic run_alone(int case_index, int last_kind, output int latency);
    episode_c e;
    e = make_episode(case_index, last_kind);
    in_use |= cases[case_index].mask;
    active.push_back(e);
    out_ready <= 1'b1;
    while (e.next < e.inputs.size()) begin
      bit last;
      last = e.next == e.inputs.size() - 1;
      // the last input waits until everything before it has been folded
      if (last) repeat (40) @(posedge clk);
      park(e);
      @(posedge clk);
      drive_input(e);
      @(posedge clk);
      idle_inputs();
    end
    while (!e.finished) @(posedge clk);
    latency = e.latency;
    retire_done();
  endtask

  function automatic int pick_case(bit full, bit with_children);
    foreach (cases[k]) begin
      if ((cases[k].mask == '1) == full && (with_children ? cases[k].children == '1 :
                                            cases[k].children == '0)) begin
        return k;
      end
    end
    $fatal(1, "no case with full=%0d children=%0d", full, with_children);
    return 0;
  endfunction

  initial begin
    int latency;
    int member_case;
    int child_case;

    load("dv/tests/cases/fold_vectors.txt");
    for (int m = 0; m < NUM_MEMBERS; m++) owner[m] = -1;
    in_use = '0;
    out_ready = 1'b0;
    park_valid = 1'b0;
    idle_inputs();
    job_group = '0;
    job_epoch = '0;
    job_sense = 1'b0;
    job_member_mask = '0;
    job_member = '0;
    job_operand = '0;
    job_root = 1'b0;
    job_child_mask = '0;
    job_acc = '0;
    job_park = '0;
    cancel_group = '0;

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // every case once without aborts, then every case again with aborts
    run_random(0, cases.size(), 1'b0);
    if (aborted_count != 0) $fatal(1, "abort without a planned abort");
    run_random(0, cases.size(), 1'b1);
    $display("episodes %0d, finished %0d, aborted %0d", episode_count, finished_count,
             aborted_count);
    $display(
        "contexts in use at once %0d, aborts after completion %0d, cycles with queued leaves %0d",
        most_contexts, late_aborts, queued_leaves);
    if (aborted_count == 0 || late_aborts == 0) $fatal(1, "aborts not covered");
    if (most_contexts < NUM_CTX) $fatal(1, "never more than %0d episodes at once", most_contexts);
    if (queued_leaves == 0) $fatal(1, "the leaf queue was never used");

    // latency after the last input
    member_case = pick_case(1'b1, 1'b0);
    child_case  = pick_case(1'b1, 1'b1);
    for (int round = 0; round < LATENCY_ROUNDS; round++) begin
      run_alone(member_case, 1, latency);
      max_latency_member = latency > max_latency_member ? latency : max_latency_member;
      run_alone(child_case, 2, latency);
      max_latency_child = latency > max_latency_child ? latency : max_latency_child;
    end
    $display(
        "latency after the last input: %0d cycles with a member last (64 members, no children), %0d with a child last",
        max_latency_member, max_latency_child);
    if (max_latency_member > MEMBER_LAST_BOUND) begin
      fail($sformatf("member-last latency %0d above %0d", max_latency_member, MEMBER_LAST_BOUND));
    end
    if (max_latency_child > CHILD_LAST_BOUND) begin
      fail($sformatf("child-last latency %0d above %0d", max_latency_child, CHILD_LAST_BOUND));
    end

    repeat (20) @(posedge clk);
    if (errors != 0) begin
      $fatal(1, "%0d errors", errors);
    end
    $display("PASS tb_fold");
    $finish;
  end

endmodule
