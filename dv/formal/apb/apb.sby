[tasks]
prove
cover

[options]
prove: mode prove
# Depth 8 lets the base case reach two staging writes and a doorbell, which a fault
# in a descriptor check needs before it can show.
prove: depth 8
cover: mode cover
cover: depth 60

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang rpa_pkg.sv rpa_job_if.sv rpa_cjob_if.sv rpa_ram_1r1w.sv rpa_cmd_frontend_check.sv rpa_cmd_frontend_regs.sv rpa_cmd_frontend.sv rpa_cmd_frontend_apb_formal.sv --top rpa_cmd_frontend_apb_formal
prep -top rpa_cmd_frontend_apb_formal
memory_map
opt_clean

[files]
../../../rtl/pkg/rpa_pkg.sv
../../../rtl/if/rpa_job_if.sv
../../../rtl/if/rpa_cjob_if.sv
../../../rtl/common/rpa_ram_1r1w.sv
../../../rtl/frontend/rpa_cmd_frontend_check.sv
../../../rtl/frontend/rpa_cmd_frontend_regs.sv
../../../rtl/frontend/rpa_cmd_frontend.sv
rpa_cmd_frontend_apb_formal.sv
