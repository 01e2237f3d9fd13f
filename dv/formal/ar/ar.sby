[tasks]
channel
alloc
bursts
ports
cover

[options]
channel: mode prove
alloc: mode prove
bursts: mode prove
bursts: depth 8
ports: mode prove
ports: depth 1
cover: mode cover
cover: depth 30

[engines]
channel: abc pdr
alloc: abc pdr
bursts: smtbmc yices
ports: smtbmc yices
cover: smtbmc yices

[script]
channel: read_slang rpa_pkg.sv rpa_fifo.sv rpa_ram_1r1w.sv rpa_kv_reader_pkg.sv rpa_kv_reader_issue.sv rpa_kv_reader_rob.sv rpa_kv_reader_issue_model.sv rpa_kv_reader_ar_formal.sv --top rpa_kv_reader_ar_formal -G Group=0
alloc: read_slang rpa_pkg.sv rpa_fifo.sv rpa_ram_1r1w.sv rpa_kv_reader_pkg.sv rpa_kv_reader_issue.sv rpa_kv_reader_rob.sv rpa_kv_reader_issue_model.sv rpa_kv_reader_ar_formal.sv --top rpa_kv_reader_ar_formal -G Group=1
bursts: read_slang rpa_pkg.sv rpa_fifo.sv rpa_ram_1r1w.sv rpa_kv_reader_pkg.sv rpa_kv_reader_issue.sv rpa_kv_reader_rob.sv rpa_kv_reader_issue_model.sv rpa_kv_reader_ar_formal.sv --top rpa_kv_reader_ar_formal -G Group=2
cover: read_slang rpa_pkg.sv rpa_fifo.sv rpa_ram_1r1w.sv rpa_kv_reader_pkg.sv rpa_kv_reader_issue.sv rpa_kv_reader_rob.sv rpa_kv_reader_issue_model.sv rpa_kv_reader_ar_formal.sv --top rpa_kv_reader_ar_formal -G Group=3
ports: read_slang rpa_pkg.sv rpa_rdcmd_if.sv rpa_beat_if.sv rpa_page_if.sv rpa_stage_if.sv rpa_fifo.sv rpa_ram_1r1w.sv rpa_kv_reader_pkg.sv rpa_kv_reader_issue.sv rpa_kv_reader_rob.sv rpa_kv_reader_stream.sv rpa_kv_reader_stage.sv rpa_kv_reader_release.sv rpa_kv_reader.sv rpa_kv_reader_ar_ports_formal.sv --top rpa_kv_reader_ar_ports_formal
ports: prep -top rpa_kv_reader_ar_ports_formal
~ports: prep -top rpa_kv_reader_ar_formal
~ports: memory_map
opt_clean

[files]
../../../rtl/pkg/rpa_pkg.sv
../../../rtl/if/rpa_rdcmd_if.sv
../../../rtl/if/rpa_beat_if.sv
../../../rtl/if/rpa_page_if.sv
../../../rtl/if/rpa_stage_if.sv
../../../rtl/common/rpa_fifo.sv
../../../rtl/common/rpa_ram_1r1w.sv
../../../rtl/reader/rpa_kv_reader_pkg.sv
../../../rtl/reader/rpa_kv_reader_issue.sv
../../../rtl/reader/rpa_kv_reader_rob.sv
../../../rtl/reader/rpa_kv_reader_stream.sv
../../../rtl/reader/rpa_kv_reader_stage.sv
../../../rtl/reader/rpa_kv_reader_release.sv
../../../rtl/reader/rpa_kv_reader.sv
../../../rtl/reader/rpa_kv_reader_issue_model.sv
rpa_kv_reader_ar_formal.sv
rpa_kv_reader_ar_ports_formal.sv
