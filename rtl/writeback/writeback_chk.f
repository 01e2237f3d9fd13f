rpa_merge_wb_chk.sv
rpa_wb_axi_chk.sv
