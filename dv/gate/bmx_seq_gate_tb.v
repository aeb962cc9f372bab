`timescale 1ns / 1ps
`include "bmx_defs.vh"

module bmx_seq_gate_tb;

  localparam CONTROL_W = 10 + `BMX_JOBS;

  wire clk;
  wire rst_n;

  wire job_ready;
  wire done_valid;
  wire seq_idle;
  wire seq_error;
  wire ctx_valid;
  wire [`BMX_JOBS-1:0] poison;
  wire flush;
  wire ld_valid;
  wire cmp_valid;
  wire dr_valid;
  wire st_valid;

  // data inputs stay unknown, handshakes and flags are idle
  bmx_seq dut (
      .clk(clk),
      .rst_n(rst_n),
      .job_valid(1'b0),
      .job_ready(job_ready),
      .job_desc({`BMX_DESC_W{1'bx}}),
      .job_index({`BMX_INDEX_W{1'bx}}),
      .done_valid(done_valid),
      .done_ready(1'b1),
      .done_code(),
      .done_resp(),
      .rec_ok(1'b0),
      .job_abort(1'b0),
      .seq_idle(seq_idle),
      .seq_error(seq_error),
      .ctx_valid(ctx_valid),
      .ctx_job(),
      .ctx_desc(),
      .poison(poison),
      .flush(flush),
      .ld_valid(ld_valid),
      .ld_ready(1'b1),
      .ld_job(),
      .ld_kind(),
      .ld_half(),
      .ld_tm0(),
      .ld_tn0(),
      .ld_bm(),
      .ld_bn(),
      .ld_k0(),
      .ld_kv(),
      .ld_pitch(),
      .ld_base(),
      .ld_issued(1'b0),
      .ld_issued_half(1'bx),
      .ld_issued_kind({`BMX_KIND_W{1'bx}}),
      .ld_issued_count({`BMX_ISSUE_W{1'bx}}),
      .rdone_valid(1'b0),
      .rdone_dest({`BMX_DEST_W{1'bx}}),
      .rdone_addr({`BMX_DEST_ADDR_W{1'bx}}),
      .rerr_valid(1'b0),
      .rerr_dest({`BMX_DEST_W{1'bx}}),
      .rerr_job({`BMX_JOB_W{1'bx}}),
      .rerr_resp({`BMX_RESP_W{1'bx}}),
      .cmp_valid(cmp_valid),
      .cmp_ready(1'b1),
      .cmp_job(),
      .cmp_half(),
      .cmp_ti(),
      .cmp_tj(),
      .cmp_groups(),
      .cmp_kv_last(),
      .cmp_mv(),
      .cmp_nv(),
      .cmp_slot(),
      .cmp_first(),
      .cmp_last(),
      .cmp_release(),
      .cmp_a_pitch(),
      .cmp_b_pitch(),
      .cmp_b_base(),
      .half_free(1'b0),
      .half_free_id(1'bx),
      .dr_valid(dr_valid),
      .dr_ready(1'b1),
      .dr_job(),
      .dr_slot0(),
      .dr_bn(),
      .dr_mv(),
      .dr_done(1'b0),
      .st_valid(st_valid),
      .st_ready(1'b1),
      .st_job(),
      .st_tm(),
      .st_tn0(),
      .st_bn(),
      .st_first(),
      .st_done(1'b0),
      .st_done_job({`BMX_JOB_W{1'bx}}),
      .wr_pending({`BMX_JOBS{1'b0}}),
      .wdone_valid(1'b0),
      .wdone_job({`BMX_JOB_W{1'bx}}),
      .wdone_resp({`BMX_RESP_W{1'bx}}),
      .agen_idle(1'b1),
      .axi_idle(1'b1),
      .spad_idle(1'b1),
      .racc_idle(1'b1),
      .epi_idle(1'b1)
  );

  bmx_gate_reset #(
      .WIDTH(CONTROL_W),
      .NAMES("job_ready done_valid seq_idle seq_error ctx_valid poison flush ld_valid cmp_valid dr_valid st_valid")
  ) u_reset (
      .clk(clk),
      .rst_n(rst_n),
      .control({
        job_ready,
        done_valid,
        seq_idle,
        seq_error,
        ctx_valid,
        poison,
        flush,
        ld_valid,
        cmp_valid,
        dr_valid,
        st_valid
      })
  );

endmodule
