rpa_kv_reader_pkg.sv
rpa_kv_reader_issue.sv
rpa_kv_reader_rob.sv
rpa_kv_reader_stream.sv
rpa_kv_reader_stage.sv
rpa_kv_reader_release.sv
rpa_kv_reader.sv
