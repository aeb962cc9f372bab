[options]
mode bmc
depth 14

[engines]
abc bmc3

[script]
read_slang bmx_racc_drain.v bmx_fifo.v bmx_racc_drain_formal.sv --top bmx_racc_drain_formal
prep -top bmx_racc_drain_formal
flatten
select -set cone t:$check t:$assert %u t:$assume %u %ci*
delete bmx_racc_drain_formal/* @cone %d
select -clear
opt_clean
memory_map
bmuxmap
demuxmap
opt -fast
pmuxtree
simplemap
opt_clean
select -set cone t:$check t:$assert %u t:$assume %u %ci*
delete bmx_racc_drain_formal/* @cone %d
select -clear
opt_clean
setundef -anyseq

[files]
rtl/bmx_racc_drain.v
rtl/bmx_fifo.v
rtl/include/bmx_defs.vh
dv/formal/bmx_formal_reset.vh
dv/formal/bmx_racc_drain_formal.sv
