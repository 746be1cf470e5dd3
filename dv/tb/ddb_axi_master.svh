typedef class ddb_env;

class ddb_axi_req;
  bit                    is_read;
  int                    hub;
  int                    member;
  logic [AXI_ID_W-1:0]   id;
  logic [AXI_ADDR_W-1:0] addr;
  logic [7:0]            len;
  logic [2:0]            size;
  logic [1:0]            burst;
  logic [AXI_USER_W-1:0] user;
  logic [DATA_W-1:0]     wdata[$];
  logic [AXI_STRB_W-1:0] wstrb[$];

  // what the model expects for a write, fixed when the last W beat is accepted
  logic [1:0]            exp_bresp;
  bit                    check_bresp = 1;
  bit                    check_data = 1;
  bit                    is_arrival;
  int                    kind;

  logic [1:0]            bresp;
  logic [DATA_W-1:0]     rdata[$];
  logic [1:0]            rresp[$];
  bit                    done;
  longint                accept_cycle;
  longint                done_cycle;
  int                    beats_sent;
  int                    beats_seen;

  function new();
    len = 0;
    size = 3'd3;
    burst = 2'b01;
    id = '0;
  endfunction
endclass

class ddb_axi_master;
  virtual ddb_axi_if vif;
  ddb_env            env;
  int                hub;

  // timing knobs, in cycles
  int aw_delay_max = 3;
  int w_delay_max = 3;
  int ar_delay_max = 3;
  int bready_low_pct = 30;
  int rready_low_pct = 30;
  int low_spell_max = 6;

  ddb_axi_req aw_queue[$];
  ddb_axi_req w_queue[$];
  ddb_axi_req b_queue[$];
  ddb_axi_req ar_queue[$];
  ddb_axi_req r_pending[$];
  process     threads[$];

  longint arrivals_accepted;
  longint errors;

  function new(virtual ddb_axi_if vif, ddb_env env, int hub);
    this.vif = vif;
    this.env = env;
    this.hub = hub;
  endfunction

  function void random_timing();
    aw_delay_max = 3;
    w_delay_max = 3;
    ar_delay_max = 3;
    bready_low_pct = 30;
    rready_low_pct = 30;
  endfunction

  function void quiet_timing();
    aw_delay_max = 0;
    w_delay_max = 0;
    ar_delay_max = 0;
    bready_low_pct = 0;
    rready_low_pct = 0;
  endfunction

  function void idle_outputs();
    vif.awvalid = 0;
    vif.wvalid = 0;
    vif.bready = 0;
    vif.arvalid = 0;
    vif.rready = 0;
    vif.awid = '0;
    vif.awaddr = '0;
    vif.awlen = '0;
    vif.awsize = '0;
    vif.awburst = '0;
    vif.awuser = '0;
    vif.wdata = '0;
    vif.wstrb = '0;
    vif.wlast = 0;
    vif.arid = '0;
    vif.araddr = '0;
    vif.arlen = '0;
    vif.arsize = '0;
    vif.arburst = '0;
    vif.aruser = '0;
  endfunction

  function int pick(int max_delay);
    if (max_delay <= 0) return 0;
    return (($urandom % 4) == 0) ? 0 : int'($urandom_range(max_delay, 0));
  endfunction

  task automatic start();
    idle_outputs();
    fork
      begin
        threads.push_back(process::self());
        aw_channel();
      end
      begin
        threads.push_back(process::self());
        w_channel();
      end
      begin
        threads.push_back(process::self());
        b_channel();
      end
      begin
        threads.push_back(process::self());
        ar_channel();
      end
      begin
        threads.push_back(process::self());
        r_channel();
      end
    join_none
    #0;
  endtask

  // stop every channel and forget the outstanding requests, as a hub reset does
  function void stop();
    foreach (threads[i]) threads[i].kill();
    threads.delete();
    aw_queue.delete();
    w_queue.delete();
    b_queue.delete();
    ar_queue.delete();
    r_pending.delete();
    idle_outputs();
  endfunction

  function int outstanding();
    return aw_queue.size() + w_queue.size() + b_queue.size() + ar_queue.size() + r_pending.size();
  endfunction

  task automatic submit(ddb_axi_req req);
    req.hub = hub;
    if (req.is_read) ar_queue.push_back(req);
    else begin
      aw_queue.push_back(req);
      w_queue.push_back(req);
    end
  endtask

  task automatic aw_channel();
    forever begin
      ddb_axi_req req;
      @(negedge vif.clk_i);
      vif.awvalid = 0;
      if (aw_queue.size() == 0) continue;
      req = aw_queue.pop_front();
      repeat (pick(aw_delay_max)) @(negedge vif.clk_i);
      vif.awvalid = 1;
      vif.awid = req.id;
      vif.awaddr = req.addr;
      vif.awlen = req.len;
      vif.awsize = req.size;
      vif.awburst = req.burst;
      vif.awuser = req.user;
      forever begin
        #1;
        if (vif.awready) break;
        @(negedge vif.clk_i);
      end
    end
  endtask

  task automatic w_channel();
    forever begin
      ddb_axi_req req;
      @(negedge vif.clk_i);
      vif.wvalid = 0;
      vif.wlast = 0;
      if (w_queue.size() == 0) continue;
      req = w_queue.pop_front();
      for (int beat = 0; beat <= int'(req.len); beat++) begin
        if (beat > 0) begin
          @(negedge vif.clk_i);
          vif.wvalid = 0;
        end
        repeat (pick(w_delay_max)) @(negedge vif.clk_i);
        vif.wvalid = 1;
        vif.wdata = req.wdata[beat];
        vif.wstrb = req.wstrb[beat];
        vif.wlast = (beat == int'(req.len));
        forever begin
          #1;
          if (vif.wready) break;
          @(negedge vif.clk_i);
        end
      end
      req.accept_cycle = env.cycle;
      b_queue.push_back(req);
      env.on_write_accepted(req);
    end
  endtask

  task automatic b_channel();
    forever begin
      @(negedge vif.clk_i);
      if (bready_low_pct > 0 && int'($urandom % 100) < bready_low_pct) begin
        vif.bready = 0;
        repeat ($urandom_range(low_spell_max, 1) - 1) @(negedge vif.clk_i);
        continue;
      end
      vif.bready = 1;
      #1;
      if (vif.bvalid) begin
        ddb_axi_req req;
        if (b_queue.size() == 0) begin
          env.fail($sformatf("hub %0d: B response with no write accepted", hub));
          continue;
        end
        req = b_queue.pop_front();
        req.bresp = vif.bresp;
        req.done_cycle = env.cycle + 1;
        if (vif.bid !== req.id)
          env.fail($sformatf("hub %0d member %0d: BID %0h, expected %0h", hub, req.member, vif.bid, req.id));
        if (req.check_bresp && vif.bresp !== req.exp_bresp)
          env.fail($sformatf("hub %0d member %0d addr %04h: BRESP %0d, expected %0d", hub, req.member, req.addr,
                             vif.bresp, req.exp_bresp));
        req.done = 1;
      end
    end
  endtask

  task automatic ar_channel();
    forever begin
      ddb_axi_req req;
      @(negedge vif.clk_i);
      vif.arvalid = 0;
      if (ar_queue.size() == 0) continue;
      req = ar_queue.pop_front();
      repeat (pick(ar_delay_max)) @(negedge vif.clk_i);
      vif.arvalid = 1;
      vif.arid = req.id;
      vif.araddr = req.addr;
      vif.arlen = req.len;
      vif.arsize = req.size;
      vif.arburst = req.burst;
      vif.aruser = req.user;
      forever begin
        #1;
        if (vif.arready) break;
        @(negedge vif.clk_i);
      end
      req.accept_cycle = env.cycle;
      r_pending.push_back(req);
      env.on_read_accepted(req);
    end
  endtask

  task automatic r_channel();
    forever begin
      @(negedge vif.clk_i);
      if (rready_low_pct > 0 && int'($urandom % 100) < rready_low_pct) begin
        vif.rready = 0;
        repeat ($urandom_range(low_spell_max, 1) - 1) @(negedge vif.clk_i);
        continue;
      end
      vif.rready = 1;
      #1;
      if (vif.rvalid) begin
        int idx = -1;
        ddb_axi_req req;
        foreach (r_pending[i])
          if (r_pending[i].id == vif.rid) begin
            idx = i;
            break;
          end
        if (idx < 0) begin
          env.fail($sformatf("hub %0d: R beat with RID %0h and no read outstanding", hub, vif.rid));
          continue;
        end
        req = r_pending[idx];
        req.rdata.push_back(vif.rdata);
        req.rresp.push_back(vif.rresp);
        req.beats_seen++;
        if (vif.rlast !== (req.beats_seen == int'(req.len) + 1))
          env.fail($sformatf("hub %0d member %0d: RLAST %0b on beat %0d of %0d", hub, req.member, vif.rlast,
                             req.beats_seen, int'(req.len) + 1));
        if (vif.rlast || req.beats_seen == int'(req.len) + 1) begin
          r_pending.delete(idx);
          req.done_cycle = env.cycle + 1;
          env.on_read_done(req);
          req.done = 1;
        end
      end
    end
  endtask

endclass
