`timescale 1ns / 1ps
`include "bmx_defs.vh"
`include "bmx_att_defs.vh"

module bmx_att_seq_gate_tb;

  localparam CONTROL_W = 8 + 2 * `BMX_JOBS;

  wire clk;
  wire rst_n;

  wire job_ready;
  wire done_valid;
  wire seq_idle;
  wire seq_error;
  wire ctx_valid;
  wire [`BMX_JOBS-1:0] poison;
  wire flush;
  wire [`BMX_JOBS-1:0] write_open;
  wire walk_valid;

  // data inputs stay unknown, handshakes and flags are idle
  bmx_att_seq dut (
      .clk(clk),
      .rst_n(rst_n),
      .job_valid(1'b0),
      .job_ready(job_ready),
      .job_desc({`BMX_ATT_DESC_W{1'bx}}),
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
      .ctx_ctx(),
      .ctx_job(),
      .ctx_desc(),
      .poison(poison),
      .flush(flush),
      .write_open(write_open),
      .walk_valid(walk_valid),
      .walk_ready(1'b1),
      .walk_ctx(),
      .rerr_valid(1'b0),
      .rerr_dest({`BMX_DEST_W{1'bx}}),
      .rerr_job({`BMX_JOB_W{1'bx}}),
      .rerr_resp({`BMX_RESP_W{1'bx}}),
      .perr_valid(1'b0),
      .perr_job({`BMX_JOB_W{1'bx}}),
      .werr_valid(1'b0),
      .werr_job({`BMX_JOB_W{1'bx}}),
      .werr_code({`BMX_ERR_W{1'bx}}),
      .werr_resp({`BMX_RESP_W{1'bx}}),
      .odone_valid(1'b0),
      .odone_job({`BMX_JOB_W{1'bx}}),
      .ctx_free_valid(1'b0),
      .ctx_free_ctx({`BMX_ATT_CTX_W{1'bx}}),
      .wr_pending({`BMX_JOBS{1'b0}}),
      .walk_idle(1'b1),
      .kv_idle(1'b1),
      .qk_idle(1'b1),
      .softmax_idle(1'b1),
      .pv_idle(1'b1),
      .out_idle(1'b1),
      .axi_idle(1'b1)
  );

  bmx_gate_reset #(
      .WIDTH(CONTROL_W),
      .NAMES("job_ready done_valid seq_idle seq_error ctx_valid poison flush write_open walk_valid")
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
        write_open,
        walk_valid
      })
  );

endmodule
