rpa_value_acc.sv
