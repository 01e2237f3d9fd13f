rpa_softmax_pkg.sv
rpa_exp2_table.sv
rpa_softmax_exp.sv
rpa_softmax_intake.sv
rpa_softmax_reader.sv
rpa_softmax_sum.sv
rpa_softmax.sv
