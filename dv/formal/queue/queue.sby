[tasks]
bmc : default
cover : default
prove

[options]
bmc: mode bmc
bmc: depth 20
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 60

[engines]
bmc: abc bmc3
prove: smtbmc yices
cover: smtbmc yices

[script]
prove: read_slang rpa_pkg.sv rpa_job_if.sv rpa_cjob_if.sv rpa_ram_1r1w.sv rpa_cmd_frontend_check.sv rpa_cmd_frontend_regs.sv rpa_cmd_frontend.sv rpa_cmd_frontend_queue_formal.sv --top rpa_cmd_frontend_queue_formal
bmc: read_slang rpa_pkg.sv rpa_job_if.sv rpa_cjob_if.sv rpa_ram_1r1w.sv rpa_cmd_frontend_check.sv rpa_cmd_frontend_regs.sv rpa_cmd_frontend.sv rpa_cmd_frontend_queue_formal.sv --top rpa_cmd_frontend_queue_formal -G Invariants=0
cover: read_slang rpa_pkg.sv rpa_job_if.sv rpa_cjob_if.sv rpa_ram_1r1w.sv rpa_cmd_frontend_check.sv rpa_cmd_frontend_regs.sv rpa_cmd_frontend.sv rpa_cmd_frontend_queue_formal.sv --top rpa_cmd_frontend_queue_formal -G Invariants=0
prep -top rpa_cmd_frontend_queue_formal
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
rpa_cmd_frontend_queue_formal.sv
