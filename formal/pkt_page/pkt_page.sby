[tasks]
own
count

[options]
timeout 240
mode prove
own: depth 2
count: depth 4

[engines]
smtbmc bitwuzla

[script]
own: read_slang -I include cj_pkt_page.v cj_ram_dp.v cj_pkt_page_fv.sv --top cj_pkt_page_fv
count: read_slang -I include -D PAGE_COUNT cj_pkt_page.v cj_ram_dp.v cj_pkt_page_fv.sv --top cj_pkt_page_fv
prep -top cj_pkt_page_fv

[files]
include/cj_defs.vh ../rtl/include/cj_defs.vh
../rtl/cj_pkt_page.v
../rtl/cj_ram_dp.v
pkt_page/cj_pkt_page_fv.sv
