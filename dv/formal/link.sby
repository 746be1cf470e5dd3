[tasks]
order
order_any
cover

[options]
order: mode bmc
order: depth 36
order_any: mode bmc
order_any: depth 36
cover: mode cover
cover: depth 40
multiclock on

[engines]
~cover: abc bmc3
cover: smtbmc yices

[script]
order: read_slang -D SYNTHESIS -D DDB_SIZE_FORMAL -D DDB_FORMAL_INVERT_BEAT ddb_pkg.sv ddb_crc32.sv ddb_clock_gate.sv ddb_link_store.sv ddb_link_tx.sv ddb_link_rx.sv ddb_link.sv ddb_formal_link.sv --top ddb_formal_link
~order: read_slang -D SYNTHESIS -D DDB_SIZE_FORMAL ddb_pkg.sv ddb_crc32.sv ddb_clock_gate.sv ddb_link_store.sv ddb_link_tx.sv ddb_link_rx.sv ddb_link.sv ddb_formal_link.sv --top ddb_formal_link
prep -top ddb_formal_link
flatten
async2sync
chformal -lower
sim -clock clk_i -n 52 -w
read_verilog -formal -sv ddb_formal_link_clock.sv
hierarchy -top ddb_formal_link_clock
proc
flatten

[files]
rtl/ddb_assert.svh
rtl/ddb_pkg.sv
rtl/ddb_crc32.sv
rtl/ddb_clock_gate.sv
rtl/ddb_link_store.sv
rtl/ddb_link_tx.sv
rtl/ddb_link_rx.sv
rtl/ddb_link.sv
dv/formal/ddb_formal_link.sv
dv/formal/ddb_formal_link_clock.sv
