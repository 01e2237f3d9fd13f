[tasks]
ownership prove
placement_linear prove placement linear
placement_skewed prove placement skewed
cover

[options]
prove: mode prove
ownership: depth 1
cover: mode cover
cover: depth 40

[engines]
ownership: smtbmc bitwuzla
placement: abc pdr
cover: smtbmc yices

[script]
ownership: read_slang rpa_pkg.sv rpa_page_if.sv rpa_stage_if.sv rpa_fifo.sv rpa_ram_1r1w.sv rpa_kv_reader_pkg.sv rpa_kv_reader_stage.sv rpa_kv_reader_stage_formal.sv --top rpa_kv_reader_stage_formal
cover: read_slang rpa_pkg.sv rpa_page_if.sv rpa_stage_if.sv rpa_fifo.sv rpa_ram_1r1w.sv rpa_kv_reader_pkg.sv rpa_kv_reader_stage.sv rpa_kv_reader_stage_formal.sv --top rpa_kv_reader_stage_formal
linear: read_slang rpa_pkg.sv rpa_page_if.sv rpa_stage_if.sv rpa_fifo.sv rpa_ram_1r1w.sv rpa_kv_reader_pkg.sv rpa_kv_reader_stage.sv rpa_kv_reader_stage_formal.sv --top rpa_kv_reader_stage_formal -G Placement=1 -G Skewed=0
skewed: read_slang rpa_pkg.sv rpa_page_if.sv rpa_stage_if.sv rpa_fifo.sv rpa_ram_1r1w.sv rpa_kv_reader_pkg.sv rpa_kv_reader_stage.sv rpa_kv_reader_stage_formal.sv --top rpa_kv_reader_stage_formal -G Placement=1 -G Skewed=1
prep -top rpa_kv_reader_stage_formal
memory_map
opt_clean

[files]
../../../rtl/pkg/rpa_pkg.sv
../../../rtl/if/rpa_page_if.sv
../../../rtl/if/rpa_stage_if.sv
../../../rtl/common/rpa_fifo.sv
../../../rtl/common/rpa_ram_1r1w.sv
../../../rtl/reader/rpa_kv_reader_pkg.sv
../../../rtl/reader/rpa_kv_reader_stage.sv
rpa_kv_reader_stage_formal.sv
