[tasks]
prove
own

[options]
prove: mode prove
own: mode bmc
own: depth 24

[engines]
# abc pdr takes from seconds to over 20 minutes on this same model from run to
# run, so three copies race and the first result ends the task
prove: abc pdr
prove: abc pdr
prove: abc pdr
own: abc bmc3

[script]
prove: read_slang bmx_fifo.v bmx_ram_1r1w.v bmx_host_mul.v bmx_att_walk_job.v bmx_att_walk_table.v bmx_att_walk_page.v bmx_att_walk_kv.v bmx_att_walk_q.v bmx_att_walk_append.v bmx_att_walk_issue.v bmx_att_walk_land.v bmx_att_walk.v bmx_att_walk_order_formal.sv --top bmx_att_walk_order_formal
own: read_slang -DORDER_OWN bmx_fifo.v bmx_ram_1r1w.v bmx_host_mul.v bmx_att_walk_job.v bmx_att_walk_table.v bmx_att_walk_page.v bmx_att_walk_kv.v bmx_att_walk_q.v bmx_att_walk_append.v bmx_att_walk_issue.v bmx_att_walk_land.v bmx_att_walk.v bmx_att_walk_order_formal.sv --top bmx_att_walk_order_formal
prep -top bmx_att_walk_order_formal
cutpoint w:dut.u_table.page_reserve w:dut.u_table.page_valid w:dut.u_table.done w:dut.u_table.idle
cutpoint w:dut.u_page.out_valid w:dut.u_page.out_push w:dut.u_page.out_index w:dut.u_page.out_k w:dut.u_page.out_v w:dut.u_page.out_fail w:dut.u_page.busy
cutpoint w:dut.u_land.done_valid w:dut.u_land.done_v w:dut.u_land.done_addr w:dut.u_land.qload_valid w:dut.u_land.qload_ctx w:dut.u_land.idle
flatten
select -set cone t:$check t:$assert %u t:$assume %u %ci*
delete bmx_att_walk_order_formal/* @cone %d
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
delete bmx_att_walk_order_formal/* @cone %d
select -clear
opt_clean
setundef -anyseq

[files]
rtl/bmx_fifo.v
rtl/bmx_ram_1r1w.v
rtl/bmx_host_mul.v
rtl/bmx_att_walk_job.v
rtl/bmx_att_walk_table.v
rtl/bmx_att_walk_page.v
rtl/bmx_att_walk_kv.v
rtl/bmx_att_walk_q.v
rtl/bmx_att_walk_append.v
rtl/bmx_att_walk_issue.v
rtl/bmx_att_walk_land.v
rtl/bmx_att_walk.v
rtl/include/bmx_defs.vh
rtl/include/bmx_att_defs.vh
dv/formal/bmx_formal_reset.vh
dv/formal/bmx_att_walk_order_formal.sv
