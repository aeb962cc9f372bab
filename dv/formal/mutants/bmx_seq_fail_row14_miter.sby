[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 40

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang bmx_host_comp.v bmx_seq_tags.v bmx_seq_fail_gold.v bmx_seq_fail_mutant.v bmx_seq_fail_row14_miter.sv --top bmx_seq_fail_row14_miter
prep -top bmx_seq_fail_row14_miter
flatten
memory_map
opt -fast
setundef -anyseq

[files]
rtl/bmx_host_comp.v
rtl/bmx_seq_tags.v
bmx_seq_fail_gold.v
bmx_seq_fail_mutant.v
rtl/include/bmx_defs.vh
dv/formal/bmx_formal_reset.vh
dv/formal/mutants/bmx_seq_fail_row14_miter.sv
