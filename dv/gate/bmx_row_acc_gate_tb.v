`timescale 1ns / 1ps
`include "bmx_defs.vh"

module bmx_row_acc_gate_tb;

  localparam CONTROL_W = 1 + `BMX_SLOTS;

  wire clk;
  wire rst_n;

  wire [`BMX_SLOTS-1:0] slot_final;
  wire idle;

  // data inputs stay unknown, handshakes and flags are idle
  bmx_row_acc dut (
      .clk(clk),
      .rst_n(rst_n),
      .flush(1'b0),
      .poison({`BMX_JOBS{1'b0}}),
      .frame_phase({`BMX_PHASE_W{1'b0}}),
      .tk_valid(1'b0),
      .tk_job({`BMX_JOB_W{1'bx}}),
      .tk_slot({`BMX_SLOT_W{1'bx}}),
      .tk_first(1'bx),
      .tk_last(1'bx),
      .tk_fmt({`BMX_GRP_FMT_W{1'bx}}),
      .tk_ascale({`BMX_SCALE_W{1'bx}}),
      .row_sum({`BMX_GSUM_W{1'bx}}),
      .row_nan(1'bx),
      .row_pinf(1'bx),
      .row_ninf(1'bx),
      .col_bscale({`BMX_SCALE_W{1'bx}}),
      .drain_read(1'b0),
      .drain_addr({`BMX_ACC_AW{1'bx}}),
      .rd_data(),
      .final_clear(1'b0),
      .final_clear_mask({`BMX_SLOTS{1'bx}}),
      .slot_final(slot_final),
      .idle(idle)
  );

  bmx_gate_reset #(
      .WIDTH(CONTROL_W),
      .NAMES("slot_final idle")
  ) u_reset (
      .clk(clk),
      .rst_n(rst_n),
      .control({slot_final, idle})
  );

endmodule
