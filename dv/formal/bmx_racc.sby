[options]
mode prove

[engines]
abc pdr

[script]
read_slang bmx_racc.v bmx_row_acc.v bmx_racc_convert.v bmx_racc_drain.v bmx_racc_fp_add.v bmx_racc_lzc.v bmx_ram_sp.v bmx_fifo.v bmx_racc_formal.sv --top bmx_racc_formal
prep -top bmx_racc_formal
flatten
select -set cone t:$check t:$assert %u t:$assume %u %ci*
delete bmx_racc_formal/* @cone %d
select -clear
opt_clean
memory_map
bmuxmap
demuxmap
opt -fast
setundef -anyseq

[files]
rtl/bmx_racc.v
rtl/bmx_row_acc.v
rtl/bmx_racc_convert.v
rtl/bmx_racc_drain.v
rtl/bmx_racc_fp_add.v
rtl/bmx_racc_lzc.v
rtl/bmx_ram_sp.v
rtl/bmx_fifo.v
rtl/include/bmx_defs.vh
dv/formal/bmx_racc_formal.sv
