dv/models/fakeram7_256x256.sv
dv/models/fakeram7_64x256.sv
dv/tb/ddb_axi_if.sv
dv/tb/ddb_lite_if.sv
dv/tb/ddb_tb_pkg.sv
dv/tb/ddb_tb_hub.sv
dv/tb/ddb_phy_model.sv
dv/tb/tb_hub1_far.sv
