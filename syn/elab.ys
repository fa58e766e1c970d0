# A run reads one build, then runs the checks and that build's macro counts.
# The ASAP7 macros come in as black boxes from their Liberty files, read first.
full:
read_slang -D APF_ASAP7 -f rtl/apf.f --top apf_top

small:
read_slang -D APF_ASAP7 -D APF_SMALL -f rtl/apf.f --top apf_top

checks:
hierarchy -check -top apf_top
proc
flatten
opt_clean
memory_collect
check -assert
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
select -assert-none t:$mem t:$mem_v2

full_macros:
select -assert-count 1 t:fakeram7_2048x39
select -assert-count 16 t:fakeram_256x128
stat

small_macros:
# Every table of the reduced build is in flops.
select -assert-none t:fakeram*
stat
