rpa_kv_reader.sv
