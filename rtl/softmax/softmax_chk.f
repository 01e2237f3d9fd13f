rpa_softmax_chk.sv
