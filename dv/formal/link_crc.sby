[options]
mode prove

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D DDB_SIZE_FORMAL ddb_pkg.sv ddb_crc32.sv ddb_formal_crc.sv --top ddb_formal_crc
prep -top ddb_formal_crc

[files]
rtl/ddb_assert.svh
rtl/ddb_pkg.sv
rtl/ddb_crc32.sv
dv/formal/ddb_formal_crc.sv
