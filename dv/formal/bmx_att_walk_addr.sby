[options]
mode bmc
depth 16

[engines]
abc bmc3

[script]
read_slang bmx_att_walk_page.v bmx_host_mul.v bmx_att_walk_kv.v bmx_att_walk_addr_formal.sv --top bmx_att_walk_addr_formal
prep -top bmx_att_walk_addr_formal
flatten
select -set cone t:$check t:$assert %u t:$assume %u %ci*
delete bmx_att_walk_addr_formal/* @cone %d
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
delete bmx_att_walk_addr_formal/* @cone %d
select -clear
opt_clean
setundef -anyseq

[files]
rtl/bmx_att_walk_page.v
rtl/bmx_host_mul.v
rtl/bmx_att_walk_kv.v
rtl/include/bmx_defs.vh
rtl/include/bmx_att_defs.vh
dv/formal/bmx_formal_reset.vh
dv/formal/bmx_att_walk_addr_formal.sv
