[tasks]
prove: default
cover: default
bmc

[options]
prove: mode prove
prove: depth 6
bmc: mode bmc
bmc: depth 20
cover: mode cover
cover: depth 30

[engines]
prove: smtbmc bitwuzla
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang rpa_pkg.sv rpa_wb_axi.sv rpa_wb_axi_formal.sv --top rpa_wb_axi_formal
prep -top rpa_wb_axi_formal
memory_map
opt_clean

[files]
../../../rtl/pkg/rpa_pkg.sv
../../../rtl/writeback/rpa_wb_axi.sv
rpa_wb_axi_formal.sv
