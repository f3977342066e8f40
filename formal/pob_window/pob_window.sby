[tasks]
set
once
fresh
reach

[options]
set: mode bmc
set: depth 26
once: mode prove
fresh: mode prove
reach: mode bmc
reach: depth 26
timeout 900

[engines]
set: abc bmc3
once: abc pdr
fresh: abc pdr
reach: abc bmc3

[script]
set: read_slang -D POB_ONE -D POB_SET -D POB_FREE_READER -I include cj_pob_wr.v cj_pob_wr_run.v cj_pob_wr_close.v cj_pob_rd.v cj_fifo.v cj_pob_window_fv.sv --top cj_pob_window_fv
once: read_slang -D POB_ONE -D POB_ONCE -I include cj_pob_wr.v cj_pob_wr_run.v cj_pob_wr_close.v cj_pob_rd.v cj_fifo.v cj_pob_window_fv.sv --top cj_pob_window_fv
fresh: read_slang -D POB_ONE -D POB_FRESH -I include cj_pob_wr.v cj_pob_wr_run.v cj_pob_wr_close.v cj_pob_rd.v cj_fifo.v cj_pob_window_fv.sv --top cj_pob_window_fv
reach: read_slang -D POB_ONE -D POB_REACH -I include cj_pob_wr.v cj_pob_wr_run.v cj_pob_wr_close.v cj_pob_rd.v cj_fifo.v cj_pob_window_fv.sv --top cj_pob_window_fv
prep -top cj_pob_window_fv
# The close stage may set a slot in any cycle, not only once its words are written
cutpoint cj_pob_wr_close/w:*ready
# The writer's window task takes any published reader position in range
set: cutpoint cj_pob_window_fv/w:rd_f cj_pob_window_fv/w:rd_sf cj_pob_window_fv/w:rd_lf cj_pob_window_fv/w:rd_run
flatten
techmap
setundef -undriven -anyseq
setundef -anyseq
opt_clean

[files]
include/cj_defs.vh ../rtl/include/cj_defs.vh
../rtl/cj_pob_wr.v
../rtl/cj_pob_wr_run.v
../rtl/cj_pob_wr_close.v
../rtl/cj_pob_rd.v
../rtl/cj_fifo.v
pob_window/cj_pob_window_fv.sv
