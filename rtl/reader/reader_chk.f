rpa_kv_reader_rob_chk.sv
rpa_kv_reader_stage_chk.sv
rpa_kv_reader_chk.sv
rpa_kv_reader_issue_model.sv
rpa_kv_reader_issue_chk.sv
