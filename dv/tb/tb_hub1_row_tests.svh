// A member's result read races its own next arrival while another tenant's release needs a row. Every
// member but 5, 6 and 7 holds a row of its own, so when member 5's arrival is counted the only free rows
// are member 5's and the one member 7 drops, and the release of member 7's group takes one of them.
// Member 5 holds its row alone, from a group of its own. Its reads are submitted from six cycles before to
// eight cycles after its arrival, and member 7's arrival from two before to eight after member 5's, so that
// the count lands in the cycle in which a read's row index is registered and in the cycles around it.
// Every read must return member 5's own result or 0, and once a read has returned 0 every later read
// of the burst must too, because reads are sampled in order.
localparam int ROW_READS = 3;

task automatic test_result_read_row_reuse();
  int g_pair = 200;
  int g_own = 201;
  int g_other = 202;
  int hits[int];
  int zeros = 0;
  int owns = 0;
  int trials = 0;
  logic [1:0] resp;
  boot();
  env.axi[0].quiet_timing();
  env.lag_window = 400;

  // every other member holds one row of its own
  for (int m = 0; m < member_count; m++) begin
    if (m inside {5, 6, 7}) continue;
    env.configure(0, m, root_cfg(64'(1) << m, OP_XOR, 4'h3));
    env.arrive(0, m, m, {16'h3333, 48'(m)}, 1'b0, resp, 4'h3);
    env.await_outcome(0, m, 1'b0);
  end
  env.configure(0, g_pair, root_cfg(64'h60, OP_ADD, 4'h1));
  env.configure(0, g_own, root_cfg(64'h20, OP_ADD, 4'h1));
  env.configure(0, g_other, root_cfg(64'h80, OP_OR, 4'h2));
  env.arrive(0, 5, g_pair, 64'h1, 1'b0, resp, 4'h1);
  env.arrive(0, 6, g_pair, 64'h2, 1'b0, resp, 4'h1);
  env.arrive(0, 7, g_other, 64'haaaa_0000_0000_0000, 1'b0, resp, 4'h2);
  env.await_outcome(0, 5, 1'b0);
  env.await_outcome(0, 6, 1'b0);
  env.await_outcome(0, 7, 1'b0);

  for (int read_offset = -6; read_offset <= 8; read_offset++)
    for (int other_offset = -2; other_offset <= 8; other_offset++) begin
      logic [DATA_W-1:0] own = {16'h5555, 16'(trials), $urandom} & ~64'hff;
      logic [DATA_W-1:0] next = {16'h6666, 16'(trials), $urandom} & ~64'hff;
      logic [DATA_W-1:0] other = {16'haaaa, 16'(trials), 32'h00ff};
      logic [DATA_W-1:0] pair_operand = 64'(trials) << 8;
      ddb_axi_req reads[$];
      ddb_axi_req write;
      ddb_axi_req other_write;
      bit zero_seen = 0;
      int start = 0;

      if (read_offset < start) start = read_offset;
      if (other_offset < start) start = other_offset;

      // member 5 leaves the pair's row to member 6 and takes the last free row for its own result
      env.arrive(0, 5, g_own, own, 1'b0, resp, 4'h1);
      env.await_outcome(0, 5, 1'b0);
      expect_result(5, own, $sformatf("trial %0d", trials));

      fork
        begin
          repeat (-start) @(negedge clk);
          submit_arrival(5, g_pair, next, 1'b0, 4'h1, write);
        end
        begin
          repeat (read_offset - start) @(negedge clk);
          for (int k = 0; k < ROW_READS; k++) begin
            ddb_axi_req req = env.make_read(5, ADDR_RESULT);
            req.check_data = 0;
            reads.push_back(req);
            env.axi[0].submit(req);
          end
        end
        begin
          repeat (other_offset - start) @(negedge clk);
          submit_arrival(7, g_other, other, 1'b0, 4'h2, other_write);
        end
      join
      wait_requests(reads);
      while (!write.done || !other_write.done) @(posedge clk);
      env.check(write.bresp == AXI_OKAY && other_write.bresp == AXI_OKAY, $sformatf(
                "trial %0d: arrivals answered %0d and %0d", trials, write.bresp, other_write.bresp));

      foreach (reads[i]) begin
        logic [DATA_W-1:0] seen = reads[i].rdata[0];
        int offset = int'(write.accept_cycle - reads[i].accept_cycle);
        if (!hits.exists(offset)) hits[offset] = 0;
        hits[offset]++;
        env.check(reads[i].rresp[0] == AXI_OKAY, $sformatf("trial %0d: read %0d answered %0d", trials, i,
                                                          reads[i].rresp[0]));
        env.check(seen == own || seen == '0, $sformatf(
                  "trial %0d: member 5 read %h with its arrival %0d cycles after the AR, expected %h or 0 (the other tenant's result is %h)",
                  trials, seen, offset, own, other));
        env.check(!(zero_seen && seen == own), $sformatf(
                  "trial %0d: read %0d returned the released result after an earlier read returned 0", trials, i));
        if (seen == '0) begin
          zero_seen = 1;
          zeros++;
        end else if (seen == own) owns++;
      end

      // member 6 completes the pair, and both members hold its row
      env.arrive(0, 6, g_pair, pair_operand, 1'b0, resp, 4'h1);
      env.await_outcome(0, 5, 1'b0);
      env.await_outcome(0, 6, 1'b0);
      env.await_outcome(0, 7, 1'b0);
      expect_result(5, next + pair_operand, $sformatf("trial %0d", trials));
      expect_result(7, other, $sformatf("trial %0d", trials));
      trials++;
    end

  $display("result_read_row_reuse: %0d trials, %0d reads returned member 5's own result and %0d returned 0", trials,
           owns, zeros);
  foreach (hits[offset])
    $display("  W beat of the arrival %0d cycles after the read's AR: %0d reads", offset, hits[offset]);
  for (int offset = -6; offset <= 4; offset++)
    env.check(hits.exists(offset), $sformatf("no read had its member's arrival %0d cycles after its AR", offset));
  env.check(owns > 0 && zeros > 0, "the sweep did not cross the count of member 5's arrival");
  check_all_groups();
endtask
