[tasks]
read
write

[options]
mode bmc
read: depth 12
write: depth 10

[engines]
abc bmc3

[script]
read: read_slang -DFORMAL_READ bmx_axi.v bmx_axi_rd_issue.v bmx_axi_rd_data.v bmx_axi_wr.v bmx_fifo.v bmx_ram_1r1w.v bmx_ram_sp.v bmx_axi_formal.sv --top bmx_axi_formal
write: read_slang bmx_axi.v bmx_axi_rd_issue.v bmx_axi_rd_data.v bmx_axi_wr.v bmx_fifo.v bmx_ram_1r1w.v bmx_ram_sp.v bmx_axi_formal.sv --top bmx_axi_formal
prep -top bmx_axi_formal
flatten
select -set cone t:$check t:$assert %u t:$assume %u %ci*
delete bmx_axi_formal/* @cone %d
select -clear
opt_clean
memory_map
bmuxmap
demuxmap
techmap t:$shiftx t:$shift
opt -fast
pmuxtree
simplemap
opt_clean
select -set cone t:$check t:$assert %u t:$assume %u %ci*
delete bmx_axi_formal/* @cone %d
select -clear
opt_clean
setundef -anyseq

[files]
rtl/bmx_axi.v
rtl/bmx_axi_rd_issue.v
rtl/bmx_axi_rd_data.v
rtl/bmx_axi_wr.v
rtl/bmx_fifo.v
rtl/bmx_ram_1r1w.v
rtl/bmx_ram_sp.v
rtl/include/bmx_defs.vh
dv/formal/bmx_formal_reset.vh
dv/formal/bmx_axi_formal.sv
