[options]
mode prove

[engines]
abc pdr

[script]
read_slang bmx_att_pv.v bmx_att_pv_mac.v bmx_att_pv_acc.v bmx_att_fixed_fp32.v bmx_racc_convert.v bmx_fp32_round.v bmx_racc_fp_add.v bmx_racc_lzc.v bmx_epi_fp_mul.v bmx_fifo.v bmx_ram_sp.v bmx_att_pv_formal.sv --top bmx_att_pv_formal
prep -top bmx_att_pv_formal
flatten
select -set cone t:$check t:$assert %u t:$assume %u %ci*
delete bmx_att_pv_formal/* @cone %d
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
delete bmx_att_pv_formal/* @cone %d
select -clear
opt_clean
setundef -anyseq

[files]
rtl/bmx_att_pv.v
rtl/bmx_att_pv_mac.v
rtl/bmx_att_pv_acc.v
rtl/bmx_att_fixed_fp32.v
rtl/bmx_racc_convert.v
rtl/bmx_fp32_round.v
rtl/bmx_racc_fp_add.v
rtl/bmx_racc_lzc.v
rtl/bmx_epi_fp_mul.v
rtl/bmx_fifo.v
rtl/bmx_ram_sp.v
rtl/include/bmx_defs.vh
rtl/include/bmx_att_defs.vh
dv/formal/bmx_formal_reset.vh
dv/formal/bmx_att_pv_formal.sv
