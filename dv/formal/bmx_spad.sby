[options]
mode prove

[engines]
abc pdr

[script]
read_slang bmx_spad.v bmx_spad_feeder.v bmx_spad_scale.v bmx_spad_skew.v bmx_spad_unpack.v bmx_ram_sp.v bmx_ram_1r1w.v bmx_fifo.v bmx_spad_formal.sv --top bmx_spad_formal
prep -top bmx_spad_formal
flatten
select -set cone t:$check t:$assert %u t:$assume %u %ci*
delete bmx_spad_formal/* @cone %d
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
delete bmx_spad_formal/* @cone %d
select -clear
opt_clean
setundef -anyseq

[files]
rtl/bmx_spad.v
rtl/bmx_spad_feeder.v
rtl/bmx_spad_scale.v
rtl/bmx_spad_skew.v
rtl/bmx_spad_unpack.v
rtl/bmx_ram_sp.v
rtl/bmx_ram_1r1w.v
rtl/bmx_fifo.v
rtl/include/bmx_defs.vh
dv/formal/bmx_formal_reset.vh
dv/formal/bmx_spad_formal.sv
