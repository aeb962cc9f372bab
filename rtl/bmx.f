rtl/bmx_agen.v
rtl/bmx_agen_load.v
rtl/bmx_agen_store.v
rtl/bmx_agen_walk.v
rtl/bmx_array.v
rtl/bmx_array_collect.v
rtl/bmx_array_decode.v
rtl/bmx_axi.v
rtl/bmx_axi_rd_data.v
rtl/bmx_axi_rd_issue.v
rtl/bmx_axi_wr.v
rtl/bmx_epi_int_round.v
rtl/bmx_epi_c_convert.v
rtl/bmx_epi_fp_mul.v
rtl/bmx_epi_convert.v
rtl/bmx_epi_burst.v
rtl/bmx_epi_segment.v
rtl/bmx_epi_word.v
rtl/bmx_epi_read.v
rtl/bmx_epi_pack.v
rtl/bmx_epi.v
rtl/bmx_fifo.v
rtl/bmx_host.v
rtl/bmx_host_core.v
rtl/bmx_host_check.v
rtl/bmx_host_comp.v
rtl/bmx_host_extent.v
rtl/bmx_host_fetch.v
rtl/bmx_host_mul.v
rtl/bmx_host_regs.v
rtl/bmx_kp_table.v
rtl/bmx_mac_cell.v
rtl/bmx_racc.v
rtl/bmx_fp32_round.v
rtl/bmx_racc_convert.v
rtl/bmx_racc_drain.v
rtl/bmx_racc_fp_add.v
rtl/bmx_racc_lzc.v
rtl/bmx_ram_1r1w.v
rtl/bmx_ram_sp.v
rtl/bmx_row_acc.v
rtl/bmx_seq_shape.v
rtl/bmx_seq_jobs.v
rtl/bmx_seq_tags.v
rtl/bmx_seq_retire.v
rtl/bmx_seq_fail.v
rtl/bmx_seq_load.v
rtl/bmx_seq_cmp.v
rtl/bmx_seq_drain.v
rtl/bmx_seq.v
rtl/bmx_spad.v
rtl/bmx_spad_feeder.v
rtl/bmx_spad_scale.v
rtl/bmx_spad_skew.v
rtl/bmx_spad_unpack.v
rtl/bmx_top.v
