module tb_fold;
  import ddb_pkg::*;

  localparam longint unsigned WATCHDOG_CYCLES = 2_000_000;
  localparam int unsigned MAX_ERRORS_SHOWN = 10;
  localparam int unsigned IDLE_WAIT = 60;
  localparam int unsigned TURN_WAIT_MAX = 200;
  // figures of the specification, the first after the engine's decision on the last input and
  // each refused fold write adding a cycle, the others from the grant of the third last arrival
  // of the worst member burst, for an idle sequencer at its start, for work of earlier arrivals
  // still in the sequencer, and for each fold read or write that the table refuses
  localparam int unsigned CHILD_LAST_BOUND = 7;
  localparam int unsigned BURST_SPAN_BOUND = 34;
  localparam int unsigned FED_START_CYCLES = 2;
  localparam int unsigned REFUSAL_CYCLES = 2;
  // a grant reaches the sequencer at s3, four cycles later, and reserves its work from the grant
  localparam int unsigned ENGINE_LAG = 4;
  // NULL hold: cycles of hold that the link needs before a message is handed to it, and the most
  // cycles the fold may hold a port before its offer (three top-tree adds after the last member
  // add and the delivery of the local sum), each refused fold access adding one
  localparam int unsigned HOLD_LEAD = 3;
  localparam int unsigned HOLD_NEAR_MAX = 8;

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
    fold_fmt_e                         fmt;
  } case_t;

  // FP32 vectors first, the vectors of every format appended by the tests that use them
  case_t cases[$];
  int format_cases[$];

  // a line may end in its format, and is FP32 without one
  task automatic load(string path, ref int loaded[$]);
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
      vector.fmt = FOLD_F32;
      if (line.len() > position + 9) begin
        string name;
        void'($sscanf(line.substr(position + 9, line.len() - 1), "%s", name));
        case (name)
          "f32": vector.fmt = FOLD_F32;
          "bf16": vector.fmt = FOLD_BF16;
          "f16": vector.fmt = FOLD_F16;
          default: $fatal(1, "bad format %s in %s", name, path);
        endcase
      end
      loaded.push_back(cases.size());
      cases.push_back(vector);
    end
    $fclose(file);
    if (loaded.size() == 0) begin
      $fatal(1, "no vectors in %s", path);
    end
  endtask

  task automatic load_formats();
    if (format_cases.size() == 0) load("dv/tests/cases/fold_format_vectors.txt", format_cases);
  endtask

  // an episode whose one input is a lone member or child port 0 reaches the output without an add
  function automatic bit passes(int case_index);
    case_t vector;
    vector = cases[case_index];
    return ($countones(vector.mask) == 1 && vector.children == '0) ||
        (vector.mask == '0 && vector.children == NUM_CHILDREN'(1));
  endfunction

  function automatic logic [FP_W-1:0] canonical_nan(fold_fmt_e fmt);
    case (fmt)
      FOLD_BF16: return FP_W'(BF16_QNAN);
      FOLD_F16: return FP_W'(F16_QNAN);
      default: return FP_QNAN;
    endcase
  endfunction

  // an input of an episode: a member slot, or a child port when negative (-1 - port)
  class episode_c;
    int id;
    int case_index;
    logic [GROUP_W-1:0] group;
    logic [EPOCH_W-1:0] epoch;
    logic sense;
    int inputs[$];
    int next;
    int cancel_at;
    int hold_at;
    bit done;
    bit cancelled;
    bit completed;
    longint unsigned last_cycle;
    bit last_child;
    int latency;
    int turn_wait;
    int entry_wait;
    longint unsigned grants[$];
    int refusals[$];
    int refusals_out;
  endclass

  // a job between its grant and the sequencer
  typedef struct {
    longint unsigned due;
    fold_job_t job;
    episode_c episode;
  } in_flight_t;

  in_flight_t in_flight[$];
  bit delivered_item;
  bit delivered_entry;

  episode_c open_episodes[$];
  episode_c all_episodes[$];
  int episode_count = 0;
  int released = 0;
  int aborted = 0;
  int retires_expected = 0;
  int retires_seen = 0;
  int worst_member_last = 0;
  int worst_child_last = 0;
  int entry_waits = 0;
  int entry_wait_worst = 0;
  int outputs_by_format[4] = '{default: 0};
  int unsigned table_pressure = 0;
  bit table_writes_off = 1'b0;
  int unsigned ready_percent = 100;
  int unsigned job_gap = 2;
  // cycles from a grant to its job at the sequencer, 0 for a job at once
  int unsigned engine_lag = 0;
  logic [EPOCH_W-1:0] group_epoch[NUM_GROUPS];
  logic group_sense[NUM_GROUPS];
  logic [NUM_MEMBERS-1:0] members_taken = '0;

  // dut
  logic                                        job_valid;
  fold_job_t                                   job;
  logic                                        cancel_valid;
  logic      [         GROUP_W-1:0]            cancel_group;
  logic                                        clear_valid;
  logic      [     NUM_MEMBERS-1:0]            clear_members;
  logic                                        fold_rd_valid;
  logic                                        fold_rd_ready;
  logic      [        MEMBER_W-1:0]            fold_rd_member;
  logic                                        fold_wr_valid;
  logic                                        fold_wr_ready;
  logic      [        MEMBER_W-1:0]            fold_wr_member;
  logic      [          DATA_W-1:0]            fold_wr_data;
  logic      [          DATA_W-1:0]            rd_data;
  logic      [FOLD_ITEM_FREE_W-1:0]            item_free;
  logic      [FOLD_DONE_FREE_W-1:0]            done_free;
  logic      [       FOLD_DONE-1:0]            done_busy;
  logic      [       FOLD_DONE-1:0][GROUP_W-1:0] done_group;
  logic      [         GROUP_W-1:0]            abort_group;
  logic                                        abort_busy;
  logic      [         GROUP_W-1:0]            drain_group;
  logic                                        drain_busy;
  logic                                        out_ready;
  logic                                        up_valid;
  logic                                        dj_valid;
  fold_tag_t                                   out_tag;
  logic      [    NUM_CHILDREN-1:0]            out_children;
  logic      [            FP_W-1:0]            out_result;
  fold_fmt_e                                   out_fmt;
  logic                                        retire_up;
  logic                                        retire_dj;
  logic                                        parent_hold;
  logic      [    NUM_CHILDREN-1:0]            child_hold;
  logic                                        res_rd_valid;
  logic                                        res_rd_ready;
  logic                                        res_wr_valid;
  logic                                        res_wr_ready;

  ddb_fold_seq u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .job_valid_i     (job_valid),
      .job_i           (job),
      .cancel_valid_i  (cancel_valid),
      .cancel_group_i  (cancel_group),
      .clear_valid_i   (clear_valid),
      .clear_members_i (clear_members),
      .fold_rd_valid_o (fold_rd_valid),
      .fold_rd_ready_i (fold_rd_ready),
      .fold_rd_member_o(fold_rd_member),
      .fold_wr_valid_o (fold_wr_valid),
      .fold_wr_ready_i (fold_wr_ready),
      .fold_wr_member_o(fold_wr_member),
      .fold_wr_data_o  (fold_wr_data),
      .rd_data_i       (rd_data),
      .item_free_o     (item_free),
      .done_free_o     (done_free),
      .done_busy_o     (done_busy),
      .done_group_o    (done_group),
      .abort_group_i   (abort_group),
      .abort_busy_o    (abort_busy),
      .drain_group_i   (drain_group),
      .drain_busy_o    (drain_busy),
      .out_ready_i     (out_ready),
      .up_valid_o      (up_valid),
      .dj_valid_o      (dj_valid),
      .out_tag_o       (out_tag),
      .out_children_o  (out_children),
      .out_result_o    (out_result),
      .out_fmt_o       (out_fmt),
      .retire_up_o     (retire_up),
      .retire_dj_o     (retire_dj),
      .parent_hold_o   (parent_hold),
      .child_hold_o    (child_hold)
  );

  // the real table, with result traffic that takes the ports away from the fold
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
      .res_rd_row_i    (MEMBER_W'($urandom)),
      .res_wr_valid_i  (res_wr_valid),
      .res_wr_ready_o  (res_wr_ready),
      .res_wr_row_i    (MEMBER_W'($urandom)),
      .res_wr_data_i   ({$urandom, $urandom}),
      .rd_data_o       (rd_data)
  );

  // port refusals, counted to show that the pressure was real
  int rd_refused = 0;
  int wr_refused = 0;

  // First reads of a local sum that the table refused and the completion retried. A read of a
  // home row that still holds a lower level needs no retry, so only a retry that finds the sum
  // counts.
  int fetch_refused = 0;
  bit fetch_retry = 1'b0;

  always @(posedge clk) begin
    if (rst_n && u_dut.fetch_read && !fold_rd_ready) fetch_retry = 1'b1;
    if (rst_n && u_dut.fetch_done && fetch_retry) fetch_refused++;
    if (rst_n && u_dut.local_valid) fetch_retry = 1'b0;
    if (rst_n && fold_rd_valid && !fold_rd_ready) rd_refused++;
    if (rst_n && fold_wr_valid && !fold_wr_ready) wr_refused++;
  end

  // Result reads of polling members. A read is held until the table grants it, as the arrival
  // port holds it, and at a pressure of 100 the next read follows at once.
  bit read_granted = 1'b0;
  int read_wait = 0;
  int read_wait_worst = 0;

  always @(posedge clk) begin
    read_granted = 1'b0;
    if (rst_n && res_rd_valid) begin
      if (res_rd_ready) begin
        read_granted = 1'b1;
        read_wait = 0;
      end else begin
        read_wait++;
        if (read_wait > read_wait_worst) read_wait_worst = read_wait;
        if (read_wait > TABLE_WAIT_MAX) begin
          fail($sformatf("result read refused for %0d cycles", read_wait));
        end
      end
    end
  end

  always @(negedge clk) begin
    if (!res_rd_valid || read_granted) begin
      res_rd_valid <= $urandom_range(0, 99) < table_pressure;
    end
    res_wr_valid <= !table_writes_off && ($urandom_range(0, 99) < table_pressure);
    out_ready <= $urandom_range(0, 99) < ready_percent;
  end

  function automatic episode_c find(logic [GROUP_W-1:0] group);
    foreach (open_episodes[i]) begin
      if (open_episodes[i].group == group) return open_episodes[i];
    end
    return null;
  endfunction

  function automatic logic [NUM_MEMBERS-1:0] counted(episode_c e);
    logic [NUM_MEMBERS-1:0] members;
    members = '0;
    for (int i = 0; i < e.next; i++) begin
      if (e.inputs[i] >= 0) members[e.inputs[i]] = 1'b1;
    end
    return members;
  endfunction

  // members leave an episode one cycle after its release or once its abort may apply
  logic [NUM_MEMBERS-1:0] clear_next = '0;

  task automatic close(episode_c e);
    foreach (open_episodes[i]) begin
      if (open_episodes[i] == e) begin
        open_episodes.delete(i);
        break;
      end
    end
    members_taken &= ~cases[e.case_index].mask;
    clear_next |= counted(e);
    e.done = 1'b1;
  endtask

  // outputs
  always @(posedge clk) begin
    if (rst_n && (retire_up || retire_dj)) begin
      retires_seen += int'(retire_up) + int'(retire_dj);
    end
    if (rst_n && (up_valid || dj_valid) && out_ready) begin
      logic [GROUP_W-1:0] group;
      logic [FP_W-1:0] value;
      episode_c e;
      group = out_tag.group;
      value = out_result;
      e = find(group);
      if (e == null) begin
        fail($sformatf("output for group %0d, which has no open episode", group));
      end else if (!e.completed) begin
        fail($sformatf("output for group %0d before its completion", group));
      end else if (e.cancelled) begin
        fail($sformatf("output for cancelled group %0d", group));
      end else begin
        case_t vector;
        vector = cases[e.case_index];
        if (value !== vector.expected) begin
          fail($sformatf("case %0d group %0d: sum %08h, expected %08h", e.case_index, group,
                         value, vector.expected));
        end
        if (out_fmt != vector.fmt) begin
          fail($sformatf("case %0d: output of format %0d, expected %0d", e.case_index, out_fmt,
                         vector.fmt));
        end
        outputs_by_format[vector.fmt]++;
        if (out_tag.epoch != e.epoch || out_tag.sense != e.sense) begin
          fail($sformatf("case %0d: output with a wrong epoch or sense", e.case_index));
        end
        if (up_valid) begin
          if (vector.root || dj_valid || !retire_up) begin
            fail($sformatf("case %0d: bad up message", e.case_index));
          end
        end else begin
          if (!vector.root || out_children != vector.children || !retire_dj) begin
            fail($sformatf("case %0d: bad down job", e.case_index));
          end
        end
        e.latency = int'(cycle - e.last_cycle);
        e.refusals_out = rd_refused + wr_refused;
        if (e.last_child) begin
          worst_child_last = e.latency > worst_child_last ? e.latency : worst_child_last;
        end else begin
          worst_member_last = e.latency > worst_member_last ? e.latency : worst_member_last;
        end
        group_sense[group] = !group_sense[group];
        released++;
        close(e);
      end
    end
  end

  // Adds at the adder: each in the format of its own group, counted by format, and counted when
  // it follows an add of another format in the next cycle, so that both are in the adder at once.
  int adds_by_format[4] = '{default: 0};
  int formats_in_flight = 0;
  bit last_add = 1'b0;
  fold_fmt_e last_add_fmt = FOLD_NONE;

  always @(posedge clk) begin
    if (rst_n && u_dut.u_add.in_valid_i) begin
      logic [GROUP_W-1:0] group;
      episode_c e;
      fold_fmt_e fmt;
      fmt = u_dut.u_add.fmt_i;
      // the first top add is issued from the job in the cycle its entry opens
      if (u_dut.check_add) group = u_dut.step_q.item.tag.group;
      else if (u_dut.done_busy_o[0]) group = u_dut.entry_tag.group;
      else group = job.group;
      e = find(group);
      if (e == null) begin
        fail($sformatf("add for group %0d, which has no open episode", group));
      end else if (fmt != cases[e.case_index].fmt) begin
        fail($sformatf("case %0d: add of format %0d, expected %0d", e.case_index, fmt,
                       cases[e.case_index].fmt));
      end
      adds_by_format[fmt]++;
      if (last_add && fmt != last_add_fmt) formats_in_flight++;
      last_add_fmt = fmt;
    end
    last_add = rst_n && u_dut.u_add.in_valid_i;
  end

  // NULL hold. At each offer the fold's hold must reach back HOLD_LEAD cycles or to the cycle
  // after the completion's job, where the engine's hold ends, and it may begin at most
  // HOLD_NEAR_MAX cycles before the offer. The hold must name exactly the ports of the message.
  // the latest episode of a group, which the output check may have closed in this same cycle
  function automatic episode_c latest(logic [GROUP_W-1:0] group);
    for (int i = all_episodes.size() - 1; i >= 0; i--) begin
      if (all_episodes[i].group == group) return all_episodes[i];
    end
    return null;
  endfunction

  int unsigned hold_run = 0;
  int unsigned hold_run_refused = 0;
  int unsigned hold_offers = 0;
  int unsigned hold_run_worst = 0;
  int unsigned hold_engine_worst = 0;
  int unsigned hold_member_offers = 0;
  int unsigned hold_child_offers = 0;
  int unsigned hold_root_offers = 0;
  bit offering = 1'b0;

  always @(posedge clk) begin
    logic [NUM_CHILDREN-1:0] expected_children;
    bit expected_parent;
    bit hold_now;
    episode_c e;
    if (!rst_n) begin
      hold_run = 0;
      offering = 1'b0;
    end else begin
      hold_now = parent_hold || (child_hold != '0);
      if ((up_valid || dj_valid) && !offering) begin
        e = latest(out_tag.group);
        if (e != null && e.completed) begin
          int unsigned after_job;
          int unsigned needed;
          int unsigned engine_share;
          case_t vector;
          vector = cases[e.case_index];
          after_job = int'(cycle - e.last_cycle) - 1;
          needed = (after_job < HOLD_LEAD) ? after_job : HOLD_LEAD;
          engine_share = HOLD_LEAD - needed;
          hold_offers++;
          if (vector.root) hold_root_offers++;
          else if (e.last_child) hold_child_offers++;
          else hold_member_offers++;
          if (!vector.root || vector.children != '0) begin
            if (hold_run < needed) begin
              fail($sformatf("case %0d: hold up %0d cycles before the offer, %0d after the job",
                             e.case_index, hold_run, after_job));
            end
            if (hold_run > HOLD_NEAR_MAX + hold_run_refused) begin
              fail($sformatf("case %0d: hold up %0d cycles before the offer with %0d refusals",
                             e.case_index, hold_run, hold_run_refused));
            end
            if (hold_run > hold_run_worst) hold_run_worst = hold_run;
            if (engine_share > hold_engine_worst) hold_engine_worst = engine_share;
          end
        end
      end
      offering = up_valid || dj_valid;

      // the held ports are the message's own
      if (hold_now) begin
        e = latest(u_dut.entry_tag.group);
        if (e == null || !u_dut.done_busy_o[0]) begin
          fail("hold with no open completion entry");
        end else begin
          expected_parent = !cases[e.case_index].root;
          expected_children = cases[e.case_index].root ? cases[e.case_index].children : '0;
          if (parent_hold != expected_parent || child_hold != expected_children) begin
            fail($sformatf("case %0d: hold of parent %0b children %b", e.case_index, parent_hold,
                           child_hold));
          end
        end
      end

      if (!hold_now) begin
        hold_run = 0;
        hold_run_refused = 0;
      end else if (!offering) begin
        hold_run++;
        if (fold_rd_valid && !fold_rd_ready) hold_run_refused++;
        if (fold_wr_valid && !fold_wr_ready) hold_run_refused++;
        if (hold_run > HOLD_NEAR_MAX + hold_run_refused) begin
          fail($sformatf("hold up %0d cycles without an offer, %0d refusals", hold_run,
                         hold_run_refused));
        end
      end
    end
  end

  // rows are written only with the tag of an open episode that counted the row's member
  always @(posedge clk) begin
    if (rst_n && fold_wr_valid && fold_wr_ready) begin
      fold_row_t row;
      episode_c e;
      row = fold_wr_data;
      e = find(row.tag.group);
      if (e == null || (e.cancelled && !(cancel_valid && cancel_group == e.group))) begin
        fail($sformatf("row %0d written for group %0d, which has no open episode", fold_wr_member,
                       row.tag.group));
      end else if (!counted(e)[fold_wr_member] || row.tag.epoch != e.epoch ||
                   row.tag.sense != e.sense) begin
        fail($sformatf("row %0d written with a wrong tag", fold_wr_member));
      end
    end
  end

  // engine side
  // fields qualified by a valid are driven with noise while it is low
  function automatic fold_job_t noise_job();
    logic [$bits(fold_job_t)-1:0] bits;
    for (int i = 0; i < $bits(fold_job_t); i += 32) begin
      bits = (bits << 32) | $bits(fold_job_t)'($urandom);
    end
    return fold_job_t'(bits);
  endfunction

  task automatic idle_inputs();
    job_valid <= 1'b0;
    job <= noise_job();
    cancel_valid <= 1'b0;
    cancel_group <= GROUP_W'($urandom);
    clear_valid <= 1'b0;
    clear_members <= NUM_MEMBERS'({$urandom, $urandom});
  endtask

  function automatic episode_c open_episode(int case_index, logic [GROUP_W-1:0] group,
                                            int order[$]);
    episode_c e;
    case_t vector;
    vector = cases[case_index];
    e = new();
    e.id = episode_count++;
    e.case_index = case_index;
    e.group = group;
    e.epoch = group_epoch[group];
    e.sense = group_sense[group];
    e.inputs = order;
    e.next = 0;
    e.cancel_at = -1;
    e.hold_at = -1;
    e.turn_wait = -1;
    e.entry_wait = 0;
    open_episodes.push_back(e);
    all_episodes.push_back(e);
    members_taken |= vector.mask;
    return e;
  endfunction

  function automatic void random_order(int case_index, ref int order[$]);
    case_t vector;
    vector = cases[case_index];
    order.delete();
    for (int m = 0; m < NUM_MEMBERS; m++) begin
      if (vector.mask[m]) order.push_back(m);
    end
    for (int i = 0; i < NUM_CHILDREN; i++) begin
      if (vector.children[i]) order.push_back(-1 - i);
    end
    order.shuffle();
  endfunction

  // an episode whose inputs are all counted is done on the engine side
  function automatic bit can_issue(episode_c e);
    if (e.cancelled || e.next >= e.inputs.size()) return 1'b0;
    if (e.hold_at >= 0 && e.next >= e.hold_at) return 1'b0;
    if (e.inputs[e.next] >= 0 && int'(item_free) <= reserved(1'b0)) return 1'b0;
    if (e.next == e.inputs.size() - 1 && int'(done_free) <= reserved(1'b1)) begin
      if (e.entry_wait++ == 0) entry_waits++;
      if (e.entry_wait > entry_wait_worst) entry_wait_worst = e.entry_wait;
      return 1'b0;
    end
    // the last input waits, for a while, for a cycle in which the table refuses the fold read
    if (e.turn_wait >= 0 && e.next == e.inputs.size() - 1 && !u_table.rd_turn) begin
      if (e.turn_wait < TURN_WAIT_MAX) begin
        e.turn_wait++;
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // one engine decision on the next input of an episode
  task automatic issue(episode_c e);
    case_t vector;
    int source;
    bit last;
    fold_job_t grant_job;
    vector = cases[e.case_index];
    source = e.inputs[e.next];
    last = e.next == e.inputs.size() - 1;
    e.grants.push_back(cycle);
    e.refusals.push_back(rd_refused + wr_refused);
    e.next++;
    if (source < 0 && !last) begin
      return;
    end
    grant_job = noise_job();
    grant_job.group = e.group;
    grant_job.epoch = e.epoch;
    grant_job.sense = e.sense;
    grant_job.member_mask = vector.mask;
    grant_job.fmt = vector.fmt;
    grant_job.count = source >= 0;
    if (source >= 0) begin
      grant_job.member = MEMBER_W'(source);
      grant_job.operand = vector.operand[source];
    end
    grant_job.complete = last;
    grant_job.root = vector.root;
    grant_job.send = 1'b1;
    grant_job.child_mask = vector.children;
    grant_job.acc = {vector.partial[1], vector.partial[0]};
    grant_job.park = {vector.partial[3], vector.partial[2]};
    if (last) begin
      e.completed = 1'b1;
      e.last_child = source < 0;
      retires_expected++;
    end
    in_flight.push_back('{due: cycle + engine_lag, job: grant_job, episode: e});
    if (engine_lag == 0) deliver();
  endtask

  // a granted job reaches the sequencer engine_lag cycles after its grant
  task automatic deliver();
    if (in_flight.size() == 0 || in_flight[0].due != cycle) return;
    job_valid <= 1'b1;
    job <= in_flight[0].job;
    delivered_item = in_flight[0].job.count;
    delivered_entry = in_flight[0].job.complete;
    if (in_flight[0].job.complete) in_flight[0].episode.last_cycle = cycle;
    void'(in_flight.pop_front());
  endtask

  // work items and completion entries reserved by grants whose jobs have not reached the
  // sequencer, the job delivered in this cycle included
  function automatic int reserved(bit entry);
    int count;
    count = int'(entry ? delivered_entry : delivered_item);
    foreach (in_flight[i]) begin
      if (entry ? in_flight[i].job.complete : in_flight[i].job.count) count++;
    end
    return count;
  endfunction

  // cancel of a group, then the members once the sequencer holds none of its work
  episode_c closing;
  int closing_wait;

  task automatic cancel(episode_c e);
    cancel_valid <= 1'b1;
    cancel_group <= e.group;
    e.cancelled = 1'b1;
    if (e.completed) retires_expected--;
    closing = e;
    closing_wait = 0;
  endtask

  // one cycle of the engine model
  int gap = 0;

  task automatic step();
    @(negedge clk);
    idle_inputs();
    delivered_item = 1'b0;
    delivered_entry = 1'b0;
    if (engine_lag > 0) deliver();
    if (clear_next != '0) begin
      clear_valid <= 1'b1;
      clear_members <= clear_next;
      clear_next = '0;
    end

    // an abort applies to the members only once the sequencer holds no work of the group
    if (closing != null) begin
      abort_group <= closing.group;
      if (closing_wait > 0 && !abort_busy) begin
        group_epoch[closing.group] = group_epoch[closing.group] + 1'b1;
        group_sense[closing.group] = 1'b0;
        aborted++;
        close(closing);
        closing = null;
      end else begin
        closing_wait++;
        if (closing_wait > 100) $fatal(1, "sequencer holds work of a cancelled group");
      end
      return;
    end

    foreach (open_episodes[i]) begin
      if (open_episodes[i].cancel_at >= 0 && open_episodes[i].next >= open_episodes[i].cancel_at &&
          !open_episodes[i].cancelled) begin
        cancel(open_episodes[i]);
        return;
      end
    end

    gap++;
    // with the engine's lag modelled, grants fall on the engine's slots, every second cycle
    if ((engine_lag == 0) ? (gap >= job_gap) : (cycle % 2 == 0)) begin
      episode_c ready[$];
      foreach (open_episodes[i]) begin
        if (can_issue(open_episodes[i])) ready.push_back(open_episodes[i]);
      end
      if (ready.size() > 0) begin
        issue(ready[$urandom_range(0, ready.size() - 1)]);
        gap = 0;
      end
    end
  endtask

  task automatic run_until_idle();
    int quiet;
    quiet = 0;
    while (quiet < IDLE_WAIT) begin
      bit busy;
      step();
      busy = open_episodes.size() > 0 || closing != null;
      quiet = busy ? 0 : quiet + 1;
    end
  endtask

  // run until the held inputs are the only ones left and the sequencer has gone quiet
  task automatic settle(episode_c e);
    while (e.next < e.hold_at) step();
    repeat (IDLE_WAIT) step();
  endtask

  function automatic logic [GROUP_W-1:0] free_group();
    logic [GROUP_W-1:0] group;
    do begin
      group = GROUP_W'($urandom);
    end while (find(group) != null);
    return group;
  endfunction

  function automatic void find_cases(int kind, ref int found[$]);
    found.delete();
    foreach (cases[i]) begin
      case (kind)
        0: if ($countones(cases[i].mask) inside {[2 : 4]}) found.push_back(i);
        1: if (cases[i].mask == 64'hFF) found.push_back(i);
        2: if (cases[i].mask == '1 && cases[i].children == '0) found.push_back(i);
        3: if (cases[i].mask == '1 && cases[i].children == '1) found.push_back(i);
        4: if (cases[i].mask == '0 && cases[i].children == '1) found.push_back(i);
        5: if ($countones(cases[i].mask) == 4 && cases[i].mask[3:0] == 4'hF) found.push_back(i);
        6: if ($countones(cases[i].mask) inside {[1 : 6]}) found.push_back(i);
        default: found.push_back(i);
      endcase
    end
    if (found.size() == 0) $fatal(1, "no vector of kind %0d", kind);
  endfunction

  function automatic int pick_case(int kind);
    int found[$];
    find_cases(kind, found);
    return found[$urandom_range(0, found.size() - 1)];
  endfunction

  // tests

  // every order of the members of small masks, children interleaved at random
  task automatic test_orders_small();
    int done_cases;
    done_cases = 0;
    foreach (cases[i]) begin
      int members[$];
      int count;
      if (!($countones(cases[i].mask) inside {[2 : 4]})) continue;
      if (done_cases++ >= 24) break;
      members.delete();
      for (int m = 0; m < NUM_MEMBERS; m++) if (cases[i].mask[m]) members.push_back(m);
      count = 1;
      for (int k = 2; k <= members.size(); k++) count *= k;
      for (int p = 0; p < count; p++) begin
        int order[$];
        int pool[$];
        int code;
        pool = members;
        code = p;
        order.delete();
        for (int k = pool.size(); k > 0; k--) begin
          order.push_back(pool[code % k]);
          pool.delete(code % k);
          code /= k;
        end
        for (int c = 0; c < NUM_CHILDREN; c++) begin
          if (cases[i].children[c]) order.insert($urandom_range(0, order.size()), -1 - c);
        end
        job_gap = 1 + (p % 3);
        void'(open_episode(i, free_group(), order));
        run_until_idle();
      end
    end
  endtask

  // DR-24: members 0 to 7 in the two orders that read a partial of the wrong level
  task automatic test_dr24();
    int orders[2][8] = '{'{1, 0, 6, 7, 5, 4, 2, 3}, '{1, 0, 4, 5, 6, 7, 2, 3}};
    for (int round = 0; round < 8; round++) begin
      for (int o = 0; o < 2; o++) begin
        int order[$];
        order.delete();
        foreach (orders[o][k]) order.push_back(orders[o][k]);
        job_gap = 1 + (round % 3);
        table_pressure = (round >= 4) ? 90 : 0;
        void'(open_episode(pick_case(1), free_group(), order));
        run_until_idle();
      end
    end
    table_pressure = 0;
  endtask

  // random orders and masks at 64 members, one episode at a time
  task automatic test_random();
    foreach (cases[i]) begin
      int order[$];
      random_order(i, order);
      job_gap = $urandom_range(1, 3);
      table_pressure = $urandom_range(0, 1) ? 90 : 0;
      ready_percent = $urandom_range(0, 1) ? 100 : 60;
      void'(open_episode(i, free_group(), order));
      run_until_idle();
    end
    table_pressure = 0;
    ready_percent = 100;
  endtask

  // Every vector twice, once with a member last and once with a child last where it has both,
  // on the engine's slots, quiet and under table traffic. The hold monitor checks each offer.
  task automatic test_hold();
    hold_offers = 0;
    hold_member_offers = 0;
    hold_child_offers = 0;
    hold_root_offers = 0;
    hold_run_worst = 0;
    hold_engine_worst = 0;
    engine_lag = ENGINE_LAG;
    foreach (cases[i]) begin
      for (int child_last = 0; child_last < 2; child_last++) begin
        int order[$];
        int members[$];
        int children[$];
        random_order(i, order);
        members.delete();
        children.delete();
        foreach (order[k]) begin
          if (order[k] >= 0) members.push_back(order[k]);
          else children.push_back(order[k]);
        end
        order = child_last ? {members, children} : {children, members};
        table_pressure = $urandom_range(0, 1) ? 90 : 0;
        ready_percent = $urandom_range(0, 1) ? 100 : 60;
        void'(open_episode(i, free_group(), order));
        run_until_idle();
      end
    end
    engine_lag = 0;
    table_pressure = 0;
    ready_percent = 100;
    $display("hold: %0d offers, %0d after a last member, %0d after a last child, %0d at a root",
             hold_offers, hold_member_offers, hold_child_offers, hold_root_offers);
    $display("hold: fold holds at most %0d cycles before an offer, leaves at most %0d to the engine",
             hold_run_worst, hold_engine_worst);
    if (hold_member_offers == 0 || hold_child_offers == 0 || hold_root_offers == 0) begin
      fail("hold: an offer kind was not seen");
    end
  endtask

  // sibling nodes finishing in the same cycle and close together
  task automatic test_siblings();
    for (int gap_last = 0; gap_last < 6; gap_last++) begin
      for (int shape = 0; shape < 2; shape++) begin
        int order[$];
        int members[$];
        int index;
        episode_c e;
        index = pick_case(shape == 0 ? 5 : 1);
        order.delete();
        if (shape == 0) begin
          order = '{0, 2, 1, 3};
        end else begin
          order = '{0, 1, 2, 4, 5, 6, 3, 7};
        end
        members.delete();
        for (int m = 0; m < NUM_MEMBERS; m++) if (cases[index].mask[m]) members.push_back(m);
        foreach (order[k]) order[k] = members[order[k]];
        e = open_episode(index, free_group(), order);
        e.hold_at = order.size() - 2;
        job_gap = 1;
        settle(e);
        e.hold_at = -1;
        job_gap = gap_last + 1;
        run_until_idle();
      end
    end
    job_gap = 2;
  endtask

  // a child completes an episode whose local sum waits in its row, while another group's
  // chains keep the table's read port busy, so that the first read of the local sum can be refused
  task automatic test_late_child();
    int rounds;
    int refused;
    rounds = 0;
    refused = fetch_refused;
    table_pressure = 95;
    for (int round = 0; round < 40; round++) begin
      int a_index;
      int b_index;
      int found[$];
      int a_order[$];
      int b_order[$];
      int members[$];
      int children[$];
      episode_c a;
      episode_c b;
      found.delete();
      foreach (cases[i]) begin
        if ($countones(cases[i].mask) inside {[1 : 6]} && cases[i].children != '0) found.push_back(i);
      end
      if (found.size() == 0) $fatal(1, "no vector with few members and children");
      a_index = found[$urandom_range(0, found.size() - 1)];
      found.delete();
      foreach (cases[i]) begin
        if (cases[i].children == '0 && $countones(cases[i].mask) >= 16 &&
            (cases[i].mask & cases[a_index].mask) == '0)
          found.push_back(i);
      end
      if (found.size() == 0) continue;
      b_index = found[$urandom_range(0, found.size() - 1)];
      random_order(a_index, a_order);
      foreach (a_order[k]) begin
        if (a_order[k] >= 0) members.push_back(a_order[k]);
        else children.push_back(a_order[k]);
      end
      a_order = {members, children};
      a = open_episode(a_index, free_group(), a_order);
      a.hold_at = a_order.size() - 1;
      job_gap = 1;
      settle(a);
      random_order(b_index, b_order);
      b = open_episode(b_index, free_group(), b_order);
      a.hold_at = -1;
      a.turn_wait = 0;
      // the held child waits behind half of the other group's members
      b.hold_at = b_order.size() / 2 + (round % 8);
      repeat (2 * b_order.size()) step();
      b.hold_at = -1;
      run_until_idle();
      rounds++;
    end
    if (rounds < 10) fail($sformatf("late child: only %0d rounds found vectors", rounds));
    refused = fetch_refused - refused;
    $display("late child: %0d rounds, %0d local sums read after a refused first read", rounds, refused);
    if (refused == 0) fail("late child: no first read of a local sum was refused");
    job_gap = 2;
    table_pressure = 0;
  endtask

  // The worst burst: the last eight arrivals each the last of its block of eight, on the engine's
  // slots and reservations. Half of the rounds let the sequencer settle before the last eight, and
  // the other half feed the 64 arrivals back to back as a full arrival queue does. A third of the
  // rounds run quiet, a third with members polling their results on the table's read port
  // throughout, and a third with release writes as well. Each fold read or write that the table
  // refuses between the grant of the third last arrival and the sum adds up to two cycles.
  task automatic test_burst();
    int quiet_worst;
    int poll_worst;
    int held_worst;
    int tail_worst;
    int span_worst;
    int rd_before;
    int wr_before;
    int read_refusals;
    int child_worst[2];
    quiet_worst = 0;
    poll_worst = 0;
    held_worst = 0;
    tail_worst = 0;
    span_worst = 0;
    read_refusals = 0;
    engine_lag = ENGINE_LAG;
    for (int round = 0; round < 24; round++) begin
      int order[$];
      int last[$];
      episode_c e;
      int index;
      int count;
      int held;
      int tail;
      int span;
      int span_refused;
      int bound;
      bit settled;
      int traffic;
      index = pick_case(2);
      order.delete();
      last.delete();
      for (int block = 0; block < NUM_MEMBERS / 8; block++) begin
        int slots[$];
        for (int k = 0; k < 8; k++) slots.push_back(8 * block + k);
        slots.shuffle();
        last.push_back(slots.pop_back());
        foreach (slots[k]) order.push_back(slots[k]);
      end
      order.shuffle();
      last.shuffle();
      foreach (last[k]) order.push_back(last[k]);
      settled = round % 2 == 0;
      traffic = (round / 2) % 3;
      table_pressure = 0;
      e = open_episode(index, free_group(), order);
      if (settled) begin
        e.hold_at = order.size() - 8;
        settle(e);
      end
      table_pressure = (traffic == 0) ? 0 : 100;
      table_writes_off = traffic != 2;
      rd_before = rd_refused;
      e.hold_at = -1;
      while (!e.done) step();
      table_pressure = 0;
      table_writes_off = 1'b0;
      run_until_idle();
      read_refusals += rd_refused - rd_before;

      // grants of the last eight arrivals, at best one every engine slot
      count = e.grants.size();
      held = int'(e.grants[count-1] - e.grants[count-8]) - 14;
      tail = int'(e.grants[count-1] - e.grants[count-3]) - 4;
      span = int'(e.last_cycle - e.grants[count-3]) + e.latency;
      held_worst = (held > held_worst) ? held : held_worst;
      tail_worst = (tail > tail_worst) ? tail : tail_worst;
      span_worst = (span > span_worst) ? span : span_worst;
      span_refused = e.refusals_out - e.refusals[count-3];
      bound = BURST_SPAN_BOUND + (settled ? 0 : FED_START_CYCLES) + REFUSAL_CYCLES * span_refused;
      if (span > bound) begin
        fail($sformatf("burst took %0d cycles from the third last grant, bound %0d with %0d refusals",
                       span, bound, span_refused));
      end
      if (traffic == 0 && e.latency > quiet_worst) quiet_worst = e.latency;
      if (traffic == 1 && e.latency > poll_worst) poll_worst = e.latency;
      $display("burst %0d %s traffic %0d: %0d after the last member, last two held %0d, %0d %s",
               round, settled ? "settled" : "fed", traffic, e.latency, tail, span,
               $sformatf("from the third last grant with %0d refusals", span_refused));
    end
    engine_lag = 0;
    $display("worst burst without table traffic: %0d cycles after the last member", quiet_worst);
    $display("worst burst with polling reads: %0d cycles after the last member, %0d fold reads refused",
             poll_worst, read_refusals);
    $display("last two arrivals held up to %0d cycles by the work-item reservation", tail_worst);
    $display("last eight arrivals held up to %0d cycles by the work-item reservation", held_worst);
    $display("worst burst: %0d cycles from the grant of the third last arrival", span_worst);
    if (read_refusals == 0) fail("burst: the polling reads refused no fold read");

    // last input a child, with four and with five top-tree leaves
    child_worst = '{0, 0};
    for (int round = 0; round < 12; round++) begin
      int order[$];
      episode_c e;
      int index;
      int leaves;
      int bound;
      index = pick_case((round % 2) ? 4 : 3);
      leaves = $countones(cases[index].children) + int'(cases[index].mask != '0);
      bound = (leaves == 5) ? CHILD_LAST_BOUND : CHILD_LAST_BOUND - 1;
      random_order(index, order);
      // a child last
      foreach (order[k]) begin
        if (order[k] < 0) begin
          int child;
          child = order[k];
          order.delete(k);
          order.push_back(child);
          break;
        end
      end
      e = open_episode(index, free_group(), order);
      e.hold_at = order.size() - 1;
      settle(e);
      table_pressure = (round % 4 >= 2) ? 100 : 0;
      wr_before = wr_refused;
      e.hold_at = -1;
      while (!e.done) step();
      table_pressure = 0;
      run_until_idle();
      if (e.latency > bound + wr_refused - wr_before) begin
        fail($sformatf("%0d cycles after a last child with %0d leaves, bound %0d", e.latency,
                       leaves, bound + wr_refused - wr_before));
      end
      if (e.latency > child_worst[leaves-4]) child_worst[leaves-4] = e.latency;
    end
    $display("worst after a last child: %0d with four leaves, %0d with five", child_worst[0],
             child_worst[1]);
    $display("worst wait of a result read: %0d cycles", read_wait_worst);
  endtask

  // The worst burst settled, for every order of the last eight arrivals up to the symmetry of the
  // tree: at every node above the blocks, the left subtree's first arrival comes first. The
  // sequencer starts every round in the same state, so these 315 rounds cover every quiet burst.
  task automatic test_burst_orders();
    int worst_span;
    int worst_code;
    int rounds;
    engine_lag = ENGINE_LAG;
    worst_span = 0;
    worst_code = -1;
    rounds = 0;
    for (int code = 0; code < 40320; code++) begin
      int blocks[$];
      int pool[$];
      int first[15];
      int rest;
      bit canonical;
      int order[$];
      int index;
      int count;
      int span;
      int tail;
      episode_c e;
      pool = '{0, 1, 2, 3, 4, 5, 6, 7};
      blocks.delete();
      rest = code;
      for (int k = 8; k > 0; k--) begin
        blocks.push_back(pool[rest % k]);
        pool.delete(rest % k);
        rest /= k;
      end
      // first position of each subtree, blocks at 7 to 14 and their parents below them
      foreach (blocks[k]) first[7+blocks[k]] = k;
      for (int n = 6; n >= 0; n--) begin
        first[n] = (first[2*n+1] < first[2*n+2]) ? first[2*n+1] : first[2*n+2];
      end
      canonical = 1'b1;
      for (int n = 0; n < 7; n++) begin
        if (first[2*n+1] > first[2*n+2]) canonical = 1'b0;
      end
      if (!canonical) continue;
      rounds++;
      index = pick_case(2);
      order.delete();
      for (int b = 0; b < 8; b++) begin
        for (int k = 0; k < 7; k++) order.push_back(8 * b + k);
      end
      order.shuffle();
      foreach (blocks[k]) order.push_back(8 * blocks[k] + 7);
      e = open_episode(index, free_group(), order);
      e.hold_at = order.size() - 8;
      settle(e);
      e.hold_at = -1;
      while (!e.done) step();
      count = e.grants.size();
      span = int'(e.last_cycle - e.grants[count-3]) + e.latency;
      tail = int'(e.grants[count-1] - e.grants[count-3]) - 4;
      if (span > worst_span) begin
        worst_span = span;
        worst_code = code;
        $display("burst order %p: last member %0d, last two held %0d, %0d from the third last grant",
                 blocks, e.latency, tail, span);
      end
      if (span > BURST_SPAN_BOUND) begin
        fail($sformatf("burst order %p took %0d cycles from the third last grant, bound %0d",
                       blocks, span, BURST_SPAN_BOUND));
      end
    end
    engine_lag = 0;
    run_until_idle();
    $display("%0d burst orders, worst %0d cycles from the third last grant", rounds, worst_span);
    if (rounds != 315) fail($sformatf("%0d burst orders, expected 315", rounds));
  endtask

  // a group cancelled in mid-chain, and DR-26: its member arrives at once in another group
  task automatic test_cancel();
    for (int round = 0; round < 20; round++) begin
      int order[$];
      episode_c g;
      episode_c h;
      int index;
      index = pick_case(2);
      random_order(index, order);
      table_pressure = (round % 2) ? 90 : 0;
      job_gap = 1 + (round % 2);
      g = open_episode(index, free_group(), order);
      g.cancel_at = $urandom_range(8, order.size() - 1);
      while (!g.done) step();

      // the member that the cancelled chain was heading for comes first in the next group
      index = pick_case(6);
      random_order(index, order);
      h = open_episode(index, free_group(), order);
      run_until_idle();
    end
    table_pressure = 0;
    job_gap = 2;
  endtask

  // groups open at once on disjoint members, some cancelled
  task automatic run_disjoint(int candidates[$], int episodes);
    int started;
    if (candidates.size() == 0) $fatal(1, "no vector for the disjoint groups");
    started = 0;
    table_pressure = 60;
    ready_percent = 70;
    while (started < episodes) begin
      for (int tries = 0; tries < 4; tries++) begin
        int index;
        index = candidates[$urandom_range(0, candidates.size() - 1)];
        if ((cases[index].mask & members_taken) == '0 && open_episodes.size() < 16) begin
          int order[$];
          episode_c e;
          random_order(index, order);
          e = open_episode(index, free_group(), order);
          if ($urandom_range(0, 9) == 0) e.cancel_at = $urandom_range(0, order.size() - 1);
          started++;
        end
      end
      job_gap = $urandom_range(1, 2);
      step();
    end
    run_until_idle();
    table_pressure = 0;
    ready_percent = 100;
  endtask

  // many groups of one to six members
  task automatic test_many();
    int candidates[$];
    find_cases(6, candidates);
    run_disjoint(candidates, 400);
  endtask

  // every bfloat16 and binary16 vector, one episode at a time
  task automatic test_narrow();
    int count;
    load_formats();
    count = 0;
    foreach (format_cases[k]) begin
      int order[$];
      int i;
      i = format_cases[k];
      if (cases[i].fmt == FOLD_F32) continue;
      random_order(i, order);
      job_gap = $urandom_range(1, 3);
      table_pressure = $urandom_range(0, 1) ? 90 : 0;
      ready_percent = $urandom_range(0, 1) ? 100 : 60;
      void'(open_episode(i, free_group(), order));
      run_until_idle();
      count++;
    end
    table_pressure = 0;
    ready_percent = 100;
    $display("narrow: %0d episodes, %0d bfloat16 and %0d binary16 sums, %0d and %0d adds", count,
             outputs_by_format[FOLD_BF16], outputs_by_format[FOLD_F16], adds_by_format[FOLD_BF16],
             adds_by_format[FOLD_F16]);
    if (adds_by_format[FOLD_BF16] == 0 || adds_by_format[FOLD_F16] == 0) fail("narrow: no narrow add");
  endtask

  // Groups of every format open at once on disjoint members, some cancelled, so that adds of
  // different groups and formats follow each other through the adder.
  task automatic test_mixed_formats();
    int small_cases[$];
    int candidates[$];
    load_formats();
    find_cases(6, small_cases);
    foreach (small_cases[k]) if (!passes(small_cases[k])) candidates.push_back(small_cases[k]);
    run_disjoint(candidates, 600);
    $display("mixed formats: %0d FP32, %0d bfloat16 and %0d binary16 sums, %0d adds after one of another format",
             outputs_by_format[FOLD_F32], outputs_by_format[FOLD_BF16], outputs_by_format[FOLD_F16],
             formats_in_flight);
    if (formats_in_flight == 0) fail("mixed formats: no adds of two formats in the adder at once");
    for (int fmt = int'(FOLD_F32); fmt <= int'(FOLD_F16); fmt++) begin
      if (outputs_by_format[fmt] == 0) fail($sformatf("mixed formats: no sum of format %0d", fmt));
    end
  endtask

  // DR-45: a NaN other than the canonical one that reaches the output without an add, in every
  // format, alone and among episodes of other groups
  task automatic test_lone_nan();
    int found[$];
    int order[$];
    load_formats();
    foreach (format_cases[k]) begin
      int i;
      i = format_cases[k];
      if (passes(i) && cases[i].expected == canonical_nan(cases[i].fmt)) found.push_back(i);
    end
    for (int fmt = int'(FOLD_F32); fmt <= int'(FOLD_F16); fmt++) begin
      int seen;
      seen = 0;
      foreach (found[k]) seen += int'(cases[found[k]].fmt == fold_fmt_e'(fmt));
      if (seen == 0) fail($sformatf("lone NaN: no vector of format %0d", fmt));
    end
    foreach (found[k]) begin
      random_order(found[k], order);
      table_pressure = $urandom_range(0, 1) ? 90 : 0;
      void'(open_episode(found[k], free_group(), order));
      run_until_idle();
    end
    // the same episodes at once, each in a group of its own
    foreach (found[k]) begin
      if ((cases[found[k]].mask & members_taken) == '0) begin
        random_order(found[k], order);
        void'(open_episode(found[k], free_group(), order));
      end
      step();
    end
    run_until_idle();
    table_pressure = 0;
    $display("lone NaN: %0d vectors", found.size());
  endtask

  // Bits 31:16 of a narrow operand or partial are ignored: episodes without an add, whose one value
  // carries those bits, give the value alone.
  task automatic test_upper_bits();
    int count;
    load_formats();
    count = 0;
    foreach (format_cases[k]) begin
      int i;
      int order[$];
      logic [FP_W-1:0] value;
      i = format_cases[k];
      if (cases[i].fmt == FOLD_F32 || !passes(i)) continue;
      value = (cases[i].mask != '0) ? cases[i].operand[$clog2(cases[i].mask)] : cases[i].partial[0];
      if (value[FP_W-1:HALF_W] == '0) continue;
      random_order(i, order);
      table_pressure = $urandom_range(0, 1) ? 90 : 0;
      ready_percent = $urandom_range(0, 1) ? 100 : 60;
      void'(open_episode(i, free_group(), order));
      run_until_idle();
      count++;
    end
    table_pressure = 0;
    ready_percent = 100;
    $display("upper bits: %0d episodes", count);
    if (count < 20) fail($sformatf("upper bits: only %0d episodes", count));
  endtask

  string test_name;
  int unsigned seed;

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "all";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    begin
      int fp32_cases[$];
      load("dv/tests/cases/fold_vectors.txt", fp32_cases);
    end
    for (int g = 0; g < NUM_GROUPS; g++) begin
      group_epoch[g] = EPOCH_W'($urandom);
      group_sense[g] = 1'b0;
    end
    abort_group = '0;
    drain_group = '0;
    res_rd_valid = 1'b0;
    res_wr_valid = 1'b0;
    out_ready = 1'b1;
    idle_inputs();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    if (test_name inside {"all", "orders_small"}) begin
      $display("test orders_small at cycle %0d", cycle);
      test_orders_small();
    end
    if (test_name inside {"all", "dr24"}) begin
      $display("test dr24 at cycle %0d", cycle);
      test_dr24();
    end
    if (test_name inside {"all", "siblings"}) begin
      $display("test siblings at cycle %0d", cycle);
      test_siblings();
    end
    if (test_name inside {"all", "late_child"}) begin
      $display("test late_child at cycle %0d", cycle);
      test_late_child();
    end
    if (test_name inside {"all", "burst"}) begin
      $display("test burst at cycle %0d", cycle);
      test_burst();
    end
    if (test_name inside {"all", "burst_orders"}) begin
      $display("test burst_orders at cycle %0d", cycle);
      test_burst_orders();
    end
    if (test_name inside {"all", "random"}) begin
      $display("test random at cycle %0d", cycle);
      test_random();
    end
    if (test_name inside {"all", "hold"}) begin
      $display("test hold at cycle %0d", cycle);
      test_hold();
    end
    if (test_name inside {"all", "cancel"}) begin
      $display("test cancel at cycle %0d", cycle);
      test_cancel();
    end
    if (test_name inside {"all", "many"}) begin
      $display("test many at cycle %0d", cycle);
      test_many();
    end
    if (test_name inside {"all", "lone_nan"}) begin
      $display("test lone_nan at cycle %0d", cycle);
      test_lone_nan();
    end
    if (test_name inside {"all", "upper_bits"}) begin
      $display("test upper_bits at cycle %0d", cycle);
      test_upper_bits();
    end
    if (test_name inside {"all", "narrow"}) begin
      $display("test narrow at cycle %0d", cycle);
      test_narrow();
    end
    if (test_name inside {"all", "mixed_formats"}) begin
      $display("test mixed_formats at cycle %0d", cycle);
      test_mixed_formats();
    end
    run_until_idle();

    // nothing is left behind
    foreach (all_episodes[i]) begin
      if (!all_episodes[i].done) fail($sformatf("episode %0d never finished", i));
    end
    if (item_free != FOLD_ITEM_FREE_W'(FOLD_ITEMS) || done_free != FOLD_DONE_FREE_W'(FOLD_DONE)) begin
      fail("sequencer not empty at the end");
    end
    if (u_dut.row_valid != '0) fail($sformatf("rows left valid: %h", u_dut.row_valid));
    if (retires_seen != retires_expected) begin
      fail($sformatf("%0d retires, expected %0d", retires_seen, retires_expected));
    end
    if (released == 0) fail("no episode was released");

    $display("%0d episodes: %0d released, %0d aborted", all_episodes.size(), released, aborted);
    $display("worst latency %0d after a last member, %0d after a last child", worst_member_last,
             worst_child_last);
    $display("table refused %0d fold reads and %0d fold writes", rd_refused, wr_refused);
    $display("%0d completions waited for the completion entry, the longest for %0d engine steps",
             entry_waits, entry_wait_worst);
    if (errors == 0) begin
      $display("PASS tb_fold %s", test_name);
    end else begin
      $display("FAIL tb_fold %s: %0d errors", test_name, errors);
    end
    $finish;
  end

endmodule
