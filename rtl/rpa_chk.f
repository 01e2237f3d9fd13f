checkers/rpa_handshake_chk.sv
checkers/rpa_fifo_chk.sv
checkers/rpa_skid_chk.sv
checkers/rpa_ram_1r1w_chk.sv
checkers/rpa_score_link_chk.sv
-F frontend/frontend_chk.f
-F walker/walker_chk.f
-F reader/reader_chk.f
-F score/score_chk.f
-F softmax/softmax_chk.f
-F value/value_chk.f
-F writeback/writeback_chk.f
