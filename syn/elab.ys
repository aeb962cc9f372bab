# whole-design elaboration check: no latch, no combinational loop, no
# undriven or multiply driven net
read_slang -Irtl/include -f rtl/bmx.f --top bmx_top
hierarchy -check -top bmx_top
proc
opt_clean
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
check -assert -allow-tbuf
