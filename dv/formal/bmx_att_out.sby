[tasks]
own
gate
reset

[options]
mode bmc
depth 20

[engines]
abc bmc3

[script]
own: read_slang bmx_att_out.v bmx_att_out_addr.v bmx_att_out_append.v bmx_att_out_factor.v bmx_att_out_lanes.v bmx_att_out_rcp.v bmx_att_out_write.v bmx_att_rcp_table.v bmx_epi_fp_mul.v bmx_fifo.v bmx_ram_1r1w.v bmx_att_out_formal.sv --top bmx_att_out_formal
gate: read_slang -DFORMAL_GATE bmx_att_out.v bmx_att_out_addr.v bmx_att_out_append.v bmx_att_out_factor.v bmx_att_out_lanes.v bmx_att_out_rcp.v bmx_att_out_write.v bmx_att_rcp_table.v bmx_epi_fp_mul.v bmx_fifo.v bmx_ram_1r1w.v bmx_att_out_formal.sv --top bmx_att_out_formal
reset: read_slang -DFORMAL_RESET_STATE bmx_att_out.v bmx_att_out_addr.v bmx_att_out_append.v bmx_att_out_factor.v bmx_att_out_lanes.v bmx_att_out_rcp.v bmx_att_out_write.v bmx_att_rcp_table.v bmx_epi_fp_mul.v bmx_fifo.v bmx_ram_1r1w.v bmx_att_out_formal.sv --top bmx_att_out_formal
prep -top bmx_att_out_formal
flatten
select -set cone t:$check t:$assert %u t:$assume %u %ci*
delete bmx_att_out_formal/* @cone %d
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
delete bmx_att_out_formal/* @cone %d
select -clear
opt_clean
setundef -anyseq

[files]
rtl/bmx_att_out.v
rtl/bmx_att_out_addr.v
rtl/bmx_att_out_append.v
rtl/bmx_att_out_factor.v
rtl/bmx_att_out_lanes.v
rtl/bmx_att_out_rcp.v
rtl/bmx_att_out_write.v
rtl/bmx_att_rcp_table.v
rtl/bmx_epi_fp_mul.v
rtl/bmx_fifo.v
rtl/bmx_ram_1r1w.v
rtl/include/bmx_defs.vh
rtl/include/bmx_att_defs.vh
dv/formal/bmx_formal_reset.vh
dv/formal/bmx_att_out_formal.sv
