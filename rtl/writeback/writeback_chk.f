rpa_merge_wb_chk.sv
