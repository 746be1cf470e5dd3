class ddb_lite_master;
  virtual ddb_lite_if vif;
  ddb_env             env;
  int                 hub;
  semaphore           lock;
  int                 delay_max = 3;

  function new(virtual ddb_lite_if vif, ddb_env env, int hub);
    this.vif = vif;
    this.env = env;
    this.hub = hub;
    lock = new(1);
  endfunction

  function void idle_outputs();
    vif.awvalid = 0;
    vif.awaddr = '0;
    vif.wvalid = 0;
    vif.wdata = '0;
    vif.wstrb = '0;
    vif.bready = 0;
    vif.arvalid = 0;
    vif.araddr = '0;
    vif.rready = 0;
  endfunction

  // a reset leaves the semaphore free and the bus idle
  function void stop();
    lock = new(1);
    idle_outputs();
  endfunction

  function int pick();
    return (delay_max <= 0 || ($urandom % 3) == 0) ? 0 : int'($urandom_range(delay_max, 0));
  endfunction

  task automatic write(logic [LITE_ADDR_W-1:0] addr, logic [31:0] data, output logic [1:0] resp,
                       input logic [3:0] strb = 4'hf);
    lock.get(1);
    fork
      begin
        @(negedge vif.clk_i);
        repeat (pick()) @(negedge vif.clk_i);
        vif.awvalid = 1;
        vif.awaddr = addr;
        forever begin
          #1;
          if (vif.awready) break;
          @(negedge vif.clk_i);
        end
        @(negedge vif.clk_i);
        vif.awvalid = 0;
      end
      begin
        @(negedge vif.clk_i);
        repeat (pick()) @(negedge vif.clk_i);
        vif.wvalid = 1;
        vif.wdata = data;
        vif.wstrb = strb;
        forever begin
          #1;
          if (vif.wready) break;
          @(negedge vif.clk_i);
        end
        @(negedge vif.clk_i);
        vif.wvalid = 0;
      end
    join
    forever begin
      @(negedge vif.clk_i);
      vif.bready = (pick() == 0);
      #1;
      if (vif.bready && vif.bvalid) break;
    end
    resp = vif.bresp;
    @(negedge vif.clk_i);
    vif.bready = 0;
    lock.put(1);
  endtask

  task automatic read(logic [LITE_ADDR_W-1:0] addr, output logic [31:0] data, output logic [1:0] resp);
    lock.get(1);
    @(negedge vif.clk_i);
    repeat (pick()) @(negedge vif.clk_i);
    vif.arvalid = 1;
    vif.araddr = addr;
    forever begin
      #1;
      if (vif.arready) break;
      @(negedge vif.clk_i);
    end
    @(negedge vif.clk_i);
    vif.arvalid = 0;
    forever begin
      @(negedge vif.clk_i);
      vif.rready = (pick() == 0);
      #1;
      if (vif.rready && vif.rvalid) break;
    end
    data = vif.rdata;
    resp = vif.rresp;
    @(negedge vif.clk_i);
    vif.rready = 0;
    lock.put(1);
  endtask

endclass
