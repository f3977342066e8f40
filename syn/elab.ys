read_slang -f rtl/cj_roe_top.f --top cj_roe_top
hierarchy -check -top cj_roe_top
proc
opt_clean
check -assert
select -assert-none t:$dlatch t:$adlatch t:$sr t:$dlatchsr
stat -top cj_roe_top
