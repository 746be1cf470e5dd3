package ddb_tb_pkg;
  import ddb_pkg::*;

  localparam int unsigned MAX_HUBS = 21;

  // the interfaces of one hub, handed from the bench to the environment
  class ddb_hub_ports;
    int                 hub;
    virtual ddb_axi_if  axi;
    virtual ddb_lite_if lite;

    function new(int hub, virtual ddb_axi_if axi, virtual ddb_lite_if lite);
      this.hub = hub;
      this.axi = axi;
      this.lite = lite;
    endfunction
  endclass

  ddb_hub_ports hub_ports[$];

  `include "ddb_model.svh"
  `include "ddb_axi_master.svh"
  `include "ddb_lite_master.svh"
  `include "ddb_env.svh"

endpackage
