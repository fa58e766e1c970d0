# The ASAP7 macros come in as black boxes from their Liberty files, read first.
read_slang -D APF_ASAP7 -f rtl/apf.f --top apf_top
hierarchy -check -top apf_top
proc
flatten
opt_clean
memory_collect
check -assert
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
select -assert-none t:$mem t:$mem_v2
select -assert-count 1 t:fakeram7_2048x39
select -assert-min 1 t:fakeram_256x128
stat
