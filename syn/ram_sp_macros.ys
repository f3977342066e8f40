# One-port wrapper at each size the design uses, with the macros it must take

read_verilog -lib syn/models/fakeram7_2048x39.v syn/models/fakeram_256x64.v syn/models/fakeregfile_128x64.v syn/models/fakeregfile_64x64.v
read_verilog -D CJ_SYNTH_MACROS rtl/cj_ram_sp.v rtl/cj_ram_tile.v

# TX buffer, cj_pkt_buf at 256 pages
hierarchy -check -top cj_ram_sp -chparam DW 128 -chparam AW 12
proc
flatten
check -assert
select -assert-count 8 t:fakeram7_2048x39
select -assert-none t:fakeram_256x64 t:fakeregfile_128x64 t:fakeregfile_64x64
stat

# Playout ring bank, cj_pob at 64 KB
design -reset
read_verilog -lib syn/models/fakeram7_2048x39.v syn/models/fakeram_256x64.v syn/models/fakeregfile_128x64.v syn/models/fakeregfile_64x64.v
read_verilog -D CJ_SYNTH_MACROS rtl/cj_ram_sp.v rtl/cj_ram_tile.v
hierarchy -check -top cj_ram_sp -chparam DW 64 -chparam AW 12
proc
flatten
check -assert
select -assert-count 4 t:fakeram7_2048x39
select -assert-none t:fakeram_256x64 t:fakeregfile_128x64 t:fakeregfile_64x64
stat
