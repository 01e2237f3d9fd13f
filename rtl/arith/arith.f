rpa_fp32_pkg.sv
rpa_csa_pkg.sv
rpa_csa_tree.sv
rpa_fp32_round.sv
rpa_fp32_mul.sv
rpa_fp32_scale_add.sv
