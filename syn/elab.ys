# The RAM wrapper maps its arrays to the ASAP7 macros, which stay black boxes here.
read_slang -D APF_ASAP7 -f rtl/apf.f -f rtl/asap7.f --top apf_top
blackbox fakeram7_2048x39 fakeram_256x128
hierarchy -check -top apf_top
proc
flatten
opt_clean
check -assert
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
select -assert-none t:$mem t:$mem_v2
stat
