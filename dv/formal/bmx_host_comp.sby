[options]
mode prove

[engines]
abc pdr

[script]
read_slang bmx_host_comp.v bmx_host_comp_formal.sv --top bmx_host_comp_formal
prep -top bmx_host_comp_formal
flatten
select -set cone t:$check t:$assert %u t:$assume %u %ci*
delete bmx_host_comp_formal/* @cone %d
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
delete bmx_host_comp_formal/* @cone %d
select -clear
opt_clean
setundef -anyseq

[files]
rtl/bmx_host_comp.v
dv/formal/bmx_formal_reset.vh
dv/formal/bmx_host_comp_formal.sv
rtl/include/bmx_defs.vh
