[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang -I include cj_pkt_page.v cj_ram_dp.v cj_pkt_page_fv.sv --top cj_pkt_page_fv
prep -top cj_pkt_page_fv

[files]
include/cj_defs.vh ../rtl/include/cj_defs.vh
../rtl/cj_pkt_page.v
../rtl/cj_ram_dp.v
pkt_page/cj_pkt_page_fv.sv
