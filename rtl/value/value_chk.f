rpa_value_acc_chk.sv
