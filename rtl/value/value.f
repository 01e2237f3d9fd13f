rpa_value_ripple.sv
rpa_value_maxexp.sv
rpa_value_pack.sv
rpa_value_add.sv
rpa_value_tile.sv
rpa_value_front.sv
rpa_value_align.sv
rpa_value_round.sv
rpa_value_update.sv
rpa_value_acc.sv
