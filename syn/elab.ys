read_slang -f rtl/apf.f --top apf_top
hierarchy -check -top apf_top
proc
flatten
opt_clean
check -assert
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
select -assert-none t:$mem t:$mem_v2
stat
