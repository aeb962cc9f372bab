`timescale 1ns / 1ps
`include "bmx_defs.vh"

module bmx_epi_gate_tb;

  localparam CONTROL_W = 8;

  wire clk;
  wire rst_n;

  wire ep_ready;
  wire seg_ready;
  wire cin_free_valid;
  wire vec_idle;
  wire wq_valid;
  wire wd_valid;
  wire st_done;
  wire epi_idle;

  // data inputs stay unknown, handshakes and flags are idle
  bmx_epi dut (
      .clk(clk),
      .rst_n(rst_n),
      .ctx_valid(1'b0),
      .ctx_job({`BMX_JOB_W{1'bx}}),
      .ctx_desc({`BMX_DESC_W{1'bx}}),
      .poison({`BMX_JOBS{1'b0}}),
      .flush(1'b0),
      .ep_valid(1'b0),
      .ep_ready(ep_ready),
      .ep_job({`BMX_JOB_W{1'bx}}),
      .ep_row({`BMX_ROW_W{1'bx}}),
      .ep_word({`BMX_ACC_AW{1'bx}}),
      .ep_fp(1'bx),
      .ep_data({`BMX_DATA_W{1'bx}}),
      .ep_last(1'bx),
      .seg_valid(1'b0),
      .seg_ready(seg_ready),
      .seg_job({`BMX_JOB_W{1'bx}}),
      .seg_addr({`BMX_ADDR_W{1'bx}}),
      .seg_bytes({`BMX_BYTES_W{1'bx}}),
      .seg_row({`BMX_ROW_W{1'bx}}),
      .seg_last(1'bx),
      .seg_vector(1'bx),
      .cin_free_valid(cin_free_valid),
      .cin_free_words(),
      .vec_idle(vec_idle),
      .rw_valid(1'b0),
      .rw_dest({`BMX_DEST_W{1'bx}}),
      .rw_addr({`BMX_DEST_ADDR_W{1'bx}}),
      .rw_data({`BMX_DATA_W{1'bx}}),
      .wq_valid(wq_valid),
      .wq_ready(1'b1),
      .wq_addr(),
      .wq_len(),
      .wq_job(),
      .wq_drop(),
      .wd_valid(wd_valid),
      .wd_ready(1'b1),
      .wd_data(),
      .wd_strb(),
      .st_done(st_done),
      .st_done_job(),
      .epi_idle(epi_idle)
  );

  bmx_gate_reset #(
      .WIDTH(CONTROL_W),
      .NAMES("ep_ready seg_ready cin_free_valid vec_idle wq_valid wd_valid st_done epi_idle")
  ) u_reset (
      .clk(clk),
      .rst_n(rst_n),
      .control({
        ep_ready, seg_ready, cin_free_valid, vec_idle, wq_valid, wd_valid, st_done, epi_idle
      })
  );

endmodule
