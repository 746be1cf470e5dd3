rtl/ddb_pkg.sv
dv/unit/regs/tb_regs.sv
dv/unit/regs/regs_dpi.c
