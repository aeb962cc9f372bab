rtl/bmx_fifo.v
rtl/bmx_ram_sp.v
rtl/bmx_ram_1r1w.v
rtl/bmx_axi.v
rtl/bmx_axi_rd_data.v
rtl/bmx_axi_rd_issue.v
rtl/bmx_axi_wr.v
rtl/bmx_host_regs.v
rtl/bmx_host_fetch.v
rtl/bmx_host_comp.v
rtl/bmx_host_mul.v
rtl/bmx_host_extent.v
rtl/bmx_racc_fp_add.v
rtl/bmx_racc_lzc.v
rtl/bmx_fp32_round.v
rtl/bmx_racc_convert.v
rtl/bmx_epi_fp_mul.v
rtl/bmx_epi_int_round.v
rtl/bmx_att_exp2_table.v
rtl/bmx_att_fixed_fp32.v
rtl/bmx_att_host.v
rtl/bmx_host_core.v
rtl/bmx_att_host_check.v
rtl/bmx_att_kv.v
rtl/bmx_att_kv_align.v
rtl/bmx_att_kv_beat_exp.v
rtl/bmx_att_kv_decode.v
rtl/bmx_att_kv_exp_max.v
rtl/bmx_att_kv_ktrack.v
rtl/bmx_att_kv_ring.v
rtl/bmx_att_kv_vtrack.v
rtl/bmx_att_out.v
rtl/bmx_att_out_addr.v
rtl/bmx_att_out_append.v
rtl/bmx_att_out_factor.v
rtl/bmx_att_out_lanes.v
rtl/bmx_att_out_rcp.v
rtl/bmx_att_out_write.v
rtl/bmx_att_pv.v
rtl/bmx_att_pv_acc.v
rtl/bmx_att_pv_mac.v
rtl/bmx_att_qk.v
rtl/bmx_att_qk_issue.v
rtl/bmx_att_qk_lane.v
rtl/bmx_att_qk_qbuf.v
rtl/bmx_att_qk_round.v
rtl/bmx_att_qk_score.v
rtl/bmx_att_rcp_table.v
rtl/bmx_att_seq.v
rtl/bmx_seq_fail.v
rtl/bmx_seq_tags.v
rtl/bmx_att_softmax.v
rtl/bmx_att_softmax_collect.v
rtl/bmx_att_softmax_exp2.v
rtl/bmx_att_softmax_gather.v
rtl/bmx_att_softmax_issue.v
rtl/bmx_att_softmax_rows.v
rtl/bmx_att_softmax_sum.v
rtl/bmx_att_top.v
rtl/bmx_att_walk.v
rtl/bmx_att_walk_append.v
rtl/bmx_att_walk_issue.v
rtl/bmx_att_walk_job.v
rtl/bmx_att_walk_kv.v
rtl/bmx_att_walk_land.v
rtl/bmx_att_walk_page.v
rtl/bmx_att_walk_q.v
rtl/bmx_att_walk_table.v
