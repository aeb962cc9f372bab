[tasks]
k
v

[options]
mode bmc
depth 20

[engines]
abc bmc3

[script]
k: read_slang -DFORMAL_RING=0 bmx_att_kv.v bmx_att_kv_ring.v bmx_att_kv_ktrack.v bmx_att_kv_vtrack.v bmx_att_kv_exp_max.v bmx_att_kv_beat_exp.v bmx_att_kv_decode.v bmx_att_kv_align.v bmx_fifo.v bmx_ram_sp.v bmx_ram_1r1w.v bmx_att_kv_formal.sv --top bmx_att_kv_formal
v: read_slang -DFORMAL_RING=1 bmx_att_kv.v bmx_att_kv_ring.v bmx_att_kv_ktrack.v bmx_att_kv_vtrack.v bmx_att_kv_exp_max.v bmx_att_kv_beat_exp.v bmx_att_kv_decode.v bmx_att_kv_align.v bmx_fifo.v bmx_ram_sp.v bmx_ram_1r1w.v bmx_att_kv_formal.sv --top bmx_att_kv_formal
prep -top bmx_att_kv_formal
flatten
select -set cone t:$check t:$assert %u t:$assume %u %ci*
delete bmx_att_kv_formal/* @cone %d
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
delete bmx_att_kv_formal/* @cone %d
select -clear
opt_clean
setundef -anyseq

[files]
rtl/bmx_att_kv.v
rtl/bmx_att_kv_ring.v
rtl/bmx_att_kv_ktrack.v
rtl/bmx_att_kv_vtrack.v
rtl/bmx_att_kv_exp_max.v
rtl/bmx_att_kv_beat_exp.v
rtl/bmx_att_kv_decode.v
rtl/bmx_att_kv_align.v
rtl/bmx_fifo.v
rtl/bmx_ram_sp.v
rtl/bmx_ram_1r1w.v
rtl/include/bmx_defs.vh
rtl/include/bmx_att_defs.vh
dv/formal/bmx_formal_reset.vh
dv/formal/bmx_att_kv_formal.sv
