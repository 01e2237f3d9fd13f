rpa_wb_recip.sv
rpa_wb_weight.sv
rpa_wb_lanes.sv
rpa_wb_merge.sv
rpa_wb_stream.sv
rpa_wb_axi.sv
rpa_merge_wb.sv
