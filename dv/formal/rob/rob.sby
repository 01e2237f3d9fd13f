[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 30

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang rpa_pkg.sv rpa_fifo.sv rpa_ram_1r1w.sv rpa_kv_reader_rob.sv rpa_kv_reader_rob_formal.sv --top rpa_kv_reader_rob_formal
prep -top rpa_kv_reader_rob_formal
memory_map
opt_clean

[files]
../../../rtl/pkg/rpa_pkg.sv
../../../rtl/common/rpa_fifo.sv
../../../rtl/common/rpa_ram_1r1w.sv
../../../rtl/reader/rpa_kv_reader_rob.sv
rpa_kv_reader_rob_formal.sv
