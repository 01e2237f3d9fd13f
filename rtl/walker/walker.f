rpa_page_walker_pipe.sv
rpa_page_walker_queue.sv
rpa_page_walker_entries.sv
rpa_page_walker.sv
