[options]
timeout 600
mode bmc
depth 20

[engines]
smtbmc bitwuzla

[script]
read_slang -I include cj_sch_queue.v cj_ram_dp.v cj_fifo.v cj_sch_queue_fv.sv --top cj_sch_queue_fv
prep -top cj_sch_queue_fv

[files]
include/cj_defs.vh ../rtl/include/cj_defs.vh
../rtl/cj_sch_queue.v
../rtl/cj_ram_dp.v
../rtl/cj_fifo.v
sch_queue/cj_sch_queue_fv.sv
