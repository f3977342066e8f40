[tasks]
own
count
walk

[options]
timeout 240
mode prove
own: depth 2
count: depth 4
walk: depth 4

[engines]
smtbmc bitwuzla

[script]
own: read_slang cj_pkt_page.v cj_ram_dp.v cj_fifo.v cj_pkt_page_fv.sv --top cj_pkt_page_fv
count: read_slang -D PAGE_COUNT cj_pkt_page.v cj_ram_dp.v cj_fifo.v cj_pkt_page_fv.sv --top cj_pkt_page_fv
walk: read_slang -D PAGE_WALK cj_pkt_page.v cj_ram_dp.v cj_fifo.v cj_pkt_page_fv.sv --top cj_pkt_page_fv
prep -top cj_pkt_page_fv

[files]
../rtl/cj_pkt_page.v
../rtl/cj_ram_dp.v
../rtl/cj_fifo.v
pkt_page/cj_pkt_page_fv.sv
