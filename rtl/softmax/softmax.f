rpa_softmax.sv
