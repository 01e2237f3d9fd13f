rpa_merge_wb.sv
