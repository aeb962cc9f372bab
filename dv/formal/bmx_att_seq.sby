[options]
mode prove

[engines]
abc pdr

[script]
read_slang bmx_att_seq.v bmx_seq_tags.v bmx_seq_fail.v bmx_att_seq_formal.sv --top bmx_att_seq_formal
prep -top bmx_att_seq_formal
flatten
select -set cone t:$check t:$assert %u t:$assume %u %ci*
delete bmx_att_seq_formal/* @cone %d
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
delete bmx_att_seq_formal/* @cone %d
select -clear
opt_clean
setundef -anyseq

[files]
rtl/bmx_att_seq.v
rtl/bmx_seq_tags.v
rtl/bmx_seq_fail.v
rtl/include/bmx_defs.vh
rtl/include/bmx_att_defs.vh
dv/formal/bmx_formal_reset.vh
dv/formal/bmx_att_seq_formal.sv
