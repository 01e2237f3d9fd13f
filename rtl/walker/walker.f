rpa_page_walker.sv
