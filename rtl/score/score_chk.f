rpa_score_unit_chk.sv
