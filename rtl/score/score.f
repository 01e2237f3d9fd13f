rpa_score_unit.sv
