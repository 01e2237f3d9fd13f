rpa_page_walker_chk.sv
