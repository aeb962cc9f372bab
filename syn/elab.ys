# elaboration check of the design that the caller has read: no latch, no
# combinational loop, no undriven or multiply driven net
hierarchy -check
proc
opt_clean
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
check -assert -allow-tbuf
