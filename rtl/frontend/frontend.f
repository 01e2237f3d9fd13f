rpa_cmd_frontend_check.sv
rpa_cmd_frontend_regs.sv
rpa_cmd_frontend.sv
