[tasks]
own
clean

[options]
mode bmc
depth 20

[engines]
abc bmc3

[script]
own: read_slang bmx_seq.v bmx_seq_jobs.v bmx_seq_tags.v bmx_seq_retire.v bmx_seq_fail.v bmx_seq_shape.v bmx_kp_table.v bmx_seq_load.v bmx_seq_cmp.v bmx_seq_drain.v bmx_fifo.v bmx_seq_formal.sv --top bmx_seq_formal
clean: read_slang -DFORMAL_CLEAN bmx_seq.v bmx_seq_jobs.v bmx_seq_tags.v bmx_seq_retire.v bmx_seq_fail.v bmx_seq_shape.v bmx_kp_table.v bmx_seq_load.v bmx_seq_cmp.v bmx_seq_drain.v bmx_fifo.v bmx_seq_formal.sv --top bmx_seq_formal
prep -top bmx_seq_formal
flatten
select -set cone t:$check t:$assert %u t:$assume %u %ci*
delete bmx_seq_formal/* @cone %d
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
delete bmx_seq_formal/* @cone %d
select -clear
opt_clean
setundef -anyseq

[files]
rtl/bmx_seq.v
rtl/bmx_seq_jobs.v
rtl/bmx_seq_tags.v
rtl/bmx_seq_retire.v
rtl/bmx_seq_fail.v
rtl/bmx_seq_shape.v
rtl/bmx_kp_table.v
rtl/bmx_seq_load.v
rtl/bmx_seq_cmp.v
rtl/bmx_seq_drain.v
rtl/bmx_fifo.v
rtl/include/bmx_defs.vh
dv/formal/bmx_formal_reset.vh
dv/formal/bmx_seq_formal.sv
