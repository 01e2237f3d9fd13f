[tasks]
ring : default
read : default
compute : default
merge : default
bmc : default
cover : default

[options]
ring: mode prove
read: mode prove
read: depth 1
compute: mode prove
compute: depth 1
merge: mode prove
merge: depth 1
bmc: mode bmc
bmc: depth 20
cover: mode cover
cover: depth 60

[engines]
ring: abc pdr
read: smtbmc bitwuzla
compute: smtbmc bitwuzla
merge: smtbmc bitwuzla
bmc: abc bmc3
cover: smtbmc yices

[script]
ring: read_slang rpa_pkg.sv rpa_job_if.sv rpa_cjob_if.sv rpa_ram_1r1w.sv rpa_cmd_frontend_check.sv rpa_cmd_frontend_regs.sv rpa_cmd_frontend.sv rpa_cmd_frontend_queue_formal.sv --top rpa_cmd_frontend_queue_formal -G ReadOrder=0 -G ComputeOrder=0 -G MergeOrder=0
read: read_slang rpa_pkg.sv rpa_job_if.sv rpa_cjob_if.sv rpa_ram_1r1w.sv rpa_cmd_frontend_check.sv rpa_cmd_frontend_regs.sv rpa_cmd_frontend.sv rpa_cmd_frontend_queue_formal.sv --top rpa_cmd_frontend_queue_formal -G ComputeOrder=0 -G MergeOrder=0
compute: read_slang rpa_pkg.sv rpa_job_if.sv rpa_cjob_if.sv rpa_ram_1r1w.sv rpa_cmd_frontend_check.sv rpa_cmd_frontend_regs.sv rpa_cmd_frontend.sv rpa_cmd_frontend_queue_formal.sv --top rpa_cmd_frontend_queue_formal -G ReadOrder=0 -G MergeOrder=0
merge: read_slang rpa_pkg.sv rpa_job_if.sv rpa_cjob_if.sv rpa_ram_1r1w.sv rpa_cmd_frontend_check.sv rpa_cmd_frontend_regs.sv rpa_cmd_frontend.sv rpa_cmd_frontend_queue_formal.sv --top rpa_cmd_frontend_queue_formal -G ReadOrder=0 -G ComputeOrder=0
bmc: read_slang rpa_pkg.sv rpa_job_if.sv rpa_cjob_if.sv rpa_ram_1r1w.sv rpa_cmd_frontend_check.sv rpa_cmd_frontend_regs.sv rpa_cmd_frontend.sv rpa_cmd_frontend_queue_formal.sv --top rpa_cmd_frontend_queue_formal -G Invariants=0
cover: read_slang rpa_pkg.sv rpa_job_if.sv rpa_cjob_if.sv rpa_ram_1r1w.sv rpa_cmd_frontend_check.sv rpa_cmd_frontend_regs.sv rpa_cmd_frontend.sv rpa_cmd_frontend_queue_formal.sv --top rpa_cmd_frontend_queue_formal -G Invariants=0
prep -top rpa_cmd_frontend_queue_formal
flatten
memory_map
opt_clean

# Store words are split into single flops so that the descriptor bits no property reads are
# removed. With whole words in the model, induction does not finish.
techmap t:$dff r:WIDTH>=64 %i
opt_clean
splitcells
opt_clean
opt -fast
opt_clean
stat -width

[files]
../../../rtl/pkg/rpa_pkg.sv
../../../rtl/if/rpa_job_if.sv
../../../rtl/if/rpa_cjob_if.sv
../../../rtl/common/rpa_ram_1r1w.sv
../../../rtl/frontend/rpa_cmd_frontend_check.sv
../../../rtl/frontend/rpa_cmd_frontend_regs.sv
../../../rtl/frontend/rpa_cmd_frontend.sv
rpa_cmd_frontend_queue_formal.sv
