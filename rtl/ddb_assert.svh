`ifndef DDB_ASSERT_SVH
`define DDB_ASSERT_SVH

// concurrent checks are left out of synthesis and of the formal reader
`ifndef SYNTHESIS
`define DDB_ASSERT(name, prop) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop)) \
    else $error("%m: %s", `"name`");
`define DDB_ASSERT_KNOWN(name, sig) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (!$isunknown(sig))) \
    else $error("%m: %s", `"name`");
`define DDB_COVER(name, prop) \
  name : cover property (@(posedge clk_i) disable iff (!rst_ni) (prop));
`else
`define DDB_ASSERT(name, prop)
`define DDB_ASSERT_KNOWN(name, sig)
`define DDB_COVER(name, prop)
`endif

`endif
