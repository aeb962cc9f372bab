`timescale 1ns / 1ps
`include "bmx_defs.vh"

module bmx_racc_gate_tb;

  localparam ROWS = 8;
  localparam CONTROL_W = 4;

  wire clk;
  wire rst_n;

  wire dr_ready;
  wire dr_done;
  wire ep_valid;
  wire racc_idle;

  // data inputs stay unknown, handshakes and flags are idle
  bmx_racc dut (
      .clk(clk),
      .rst_n(rst_n),
      .poison({`BMX_JOBS{1'b0}}),
      .flush(1'b0),
      .row_valid({ROWS{1'b0}}),
      .row_sum({ROWS * `BMX_GSUM_W{1'bx}}),
      .row_nan({ROWS{1'bx}}),
      .row_pinf({ROWS{1'bx}}),
      .row_ninf({ROWS{1'bx}}),
      .grp_valid(1'b0),
      .grp_job({`BMX_JOB_W{1'bx}}),
      .grp_slot({`BMX_SLOT_W{1'bx}}),
      .grp_first(1'bx),
      .grp_last(1'bx),
      .grp_fmt({`BMX_GRP_FMT_W{1'bx}}),
      .grp_ascale({ROWS * 8{1'bx}}),
      .grp_bscale({`BMX_SCALE_W{1'bx}}),
      .dr_valid(1'b0),
      .dr_ready(dr_ready),
      .dr_job({`BMX_JOB_W{1'bx}}),
      .dr_slot0({`BMX_SLOT_W{1'bx}}),
      .dr_bn({`BMX_BLOCK_W{1'bx}}),
      .dr_mv({`BMX_VALID_W{1'bx}}),
      .dr_done(dr_done),
      .ep_valid(ep_valid),
      .ep_ready(1'b1),
      .ep_job(),
      .ep_row(),
      .ep_word(),
      .ep_fp(),
      .ep_data(),
      .ep_last(),
      .racc_idle(racc_idle)
  );

  bmx_gate_reset #(
      .WIDTH(CONTROL_W),
      .NAMES("dr_ready dr_done ep_valid racc_idle")
  ) u_reset (
      .clk(clk),
      .rst_n(rst_n),
      .control({dr_ready, dr_done, ep_valid, racc_idle})
  );

endmodule
