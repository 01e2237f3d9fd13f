pkg/rpa_pkg.sv
if/rpa_job_if.sv
if/rpa_cjob_if.sv
if/rpa_rdcmd_if.sv
if/rpa_beat_if.sv
if/rpa_page_if.sv
if/rpa_stage_if.sv
if/rpa_score_if.sv
if/rpa_ptile_if.sv
if/rpa_head_if.sv
if/rpa_acc_if.sv
common/rpa_fifo.sv
common/rpa_skid.sv
common/rpa_ram_1r1w.sv
-F arith/arith.f
-F frontend/frontend.f
-F walker/walker.f
-F reader/reader.f
-F score/score.f
-F softmax/softmax.f
-F value/value.f
-F writeback/writeback.f
top/rpa_top.sv
