package ddb_tb_pkg;
  import ddb_pkg::*;

  localparam int unsigned MAX_HUBS = 21;

  // each hub harness registers its interfaces here at time zero
  virtual ddb_axi_if  axi_vifs[MAX_HUBS];
  virtual ddb_lite_if lite_vifs[MAX_HUBS];

  `include "ddb_model.svh"
  `include "ddb_axi_master.svh"
  `include "ddb_lite_master.svh"
  `include "ddb_env.svh"

endpackage
