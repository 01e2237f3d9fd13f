rpa_elem_decode.sv
rpa_score_query.sv
rpa_score_issue.sv
rpa_score_maxexp.sv
rpa_score_lanes.sv
rpa_score_scale.sv
rpa_score_array.sv
rpa_score_outq.sv
rpa_score_unit.sv
