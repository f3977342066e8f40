[options]
timeout 900
mode bmc
depth 32

[engines]
smtbmc bitwuzla

[script]
read_slang -I include cj_prs_rxq.v cj_ram_dp.v cj_prs_rxq_fv.sv --top cj_prs_rxq_fv
prep -top cj_prs_rxq_fv
# Any frame may pass or fail the FCS check
cutpoint cj_prs_rxq_fv/w:u_dut.wr_crc_ok
opt_clean
# Memories start at zero, which keeps the solver fast at this depth
memory_map
opt_clean
setundef -zero -init

[files]
include/cj_defs.vh ../rtl/include/cj_defs.vh
include/cj_crc32_rows.vh ../rtl/include/cj_crc32_rows.vh
../rtl/cj_prs_rxq.v
../rtl/cj_ram_dp.v
prs_rxq/cj_prs_rxq_fv.sv
