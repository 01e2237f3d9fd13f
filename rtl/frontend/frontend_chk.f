rpa_cmd_frontend_chk.sv
