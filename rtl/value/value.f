rpa_value_tile.sv
rpa_value_strip.sv
rpa_value_lanes.sv
rpa_value_update.sv
rpa_value_acc.sv
