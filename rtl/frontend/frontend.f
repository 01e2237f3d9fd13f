rpa_cmd_frontend.sv
