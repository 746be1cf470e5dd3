`include "ddb_assert.svh"

module ddb_port_map
  import ddb_pkg::*;
(
    input  logic [NUM_CHILDREN-1:0] child_mask_i,
    input  logic                    root_i,
    input  logic                    route_i,
    input  logic [   NUM_PORTS-1:0] link_active_i,
    input  logic [   NUM_PORTS-1:0] port_fault_i,
    output logic                    parent_valid_o,
    output logic [      PORT_W-1:0] parent_port_o,
    output logic                    parent_live_o,
    output logic [NUM_CHILDREN-1:0] children_o,
    output logic                    fault_o
);

  logic backup;
  logic parent_fault;
  logic child_fault;

  assign backup = BACKUP_EN && route_i;

  // parent route
  assign parent_valid_o = !root_i;
  assign parent_port_o = backup ? PORT_W'(PORT_BACKUP) : PORT_W'(PORT_PARENT);
  assign parent_live_o = !root_i && (backup ? link_active_i[PORT_BACKUP] : link_active_i[PORT_PARENT]);
  assign parent_fault = !root_i && (backup ? port_fault_i[PORT_BACKUP] : port_fault_i[PORT_PARENT]);

  // children
  assign children_o = child_mask_i;
  assign child_fault = |(child_mask_i & port_fault_i[NUM_CHILDREN-1:0]);

  assign fault_o = parent_fault || child_fault;

  // down links drop flits themselves while they are not active, so only the parent's state is used
  logic unused_child_links;
  assign unused_child_links = ^link_active_i[NUM_CHILDREN-1:0];

  // the map has no clock, so its checks are deferred immediate assertions
`ifndef SYNTHESIS
  always_comb begin
    if (!$isunknown({child_mask_i, root_i, port_fault_i})) begin
      a_fault_only_from_map :
      assert final (!fault_o || (|(port_fault_i & {{(NUM_PORTS - NUM_CHILDREN) {1'b1}}, child_mask_i})))
      else $error("%m: fault without a faulted port");
    end
  end
`endif

endmodule
