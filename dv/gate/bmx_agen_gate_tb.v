`timescale 1ns / 1ps
`include "bmx_defs.vh"

module bmx_agen_gate_tb;

  localparam CONTROL_W = 6;

  wire clk;
  wire rst_n;

  wire ld_ready;
  wire ld_issued;
  wire st_ready;
  wire rq_valid;
  wire seg_valid;
  wire agen_idle;

  // data inputs stay unknown, handshakes and flags are idle
  bmx_agen dut (
      .clk(clk),
      .rst_n(rst_n),
      .ctx_valid(1'b0),
      .ctx_job({`BMX_JOB_W{1'bx}}),
      .ctx_desc({`BMX_DESC_W{1'bx}}),
      .poison({`BMX_JOBS{1'b0}}),
      .flush(1'b0),
      .ld_valid(1'b0),
      .ld_ready(ld_ready),
      .ld_job({`BMX_JOB_W{1'bx}}),
      .ld_kind({`BMX_KIND_W{1'bx}}),
      .ld_half(1'bx),
      .ld_tm0({`BMX_TILE_IDX_W{1'bx}}),
      .ld_tn0({`BMX_TILE_IDX_W{1'bx}}),
      .ld_bm({`BMX_BLOCK_W{1'bx}}),
      .ld_bn({`BMX_BLOCK_W{1'bx}}),
      .ld_k0({`BMX_DIM_W{1'bx}}),
      .ld_kv({`BMX_KP_W{1'bx}}),
      .ld_pitch({`BMX_PITCH_W{1'bx}}),
      .ld_base({`BMX_BANK_AW{1'bx}}),
      .ld_issued(ld_issued),
      .ld_issued_half(),
      .ld_issued_kind(),
      .ld_issued_count(),
      .st_valid(1'b0),
      .st_ready(st_ready),
      .st_job({`BMX_JOB_W{1'bx}}),
      .st_tm({`BMX_TILE_IDX_W{1'bx}}),
      .st_tn0({`BMX_TILE_IDX_W{1'bx}}),
      .st_bn({`BMX_BLOCK_W{1'bx}}),
      .st_first(1'bx),
      .rq_valid(rq_valid),
      .rq_ready(1'b1),
      .rq_addr(),
      .rq_bytes(),
      .rq_job(),
      .rq_dest(),
      .rq_dest_addr(),
      .rq_pitch(),
      .rq_wrap_bank(),
      .seg_valid(seg_valid),
      .seg_ready(1'b1),
      .seg_job(),
      .seg_addr(),
      .seg_bytes(),
      .seg_row(),
      .seg_last(),
      .seg_vector(),
      .cin_free_valid(1'b0),
      .cin_free_words({`BMX_ROW_BEATS_W{1'bx}}),
      .vec_idle(1'b1),
      .agen_idle(agen_idle)
  );

  bmx_gate_reset #(
      .WIDTH(CONTROL_W),
      .NAMES("ld_ready ld_issued st_ready rq_valid seg_valid agen_idle")
  ) u_reset (
      .clk(clk),
      .rst_n(rst_n),
      .control({ld_ready, ld_issued, st_ready, rq_valid, seg_valid, agen_idle})
  );

endmodule
