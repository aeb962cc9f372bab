`timescale 1ns / 1ps
`include "bmx_defs.vh"

module bmx_array_gate_tb;

  localparam ROWS = 4;
  localparam COLS = 4;
  localparam CONTROL_W = ROWS;

  wire clk;
  wire rst_n;

  wire [ROWS-1:0] row_valid;

  // data inputs stay unknown, handshakes and flags are idle
  bmx_array dut (
      .clk(clk),
      .rst_n(rst_n),
      .arr_a_code({ROWS * 8{1'bx}}),
      .arr_b_code({COLS * 8{1'bx}}),
      .arr_a_fmt({ROWS * 2{1'bx}}),
      .arr_a_last({ROWS{1'b0}}),
      .row_valid(row_valid),
      .row_sum(),
      .row_nan(),
      .row_pinf(),
      .row_ninf()
  );

  bmx_gate_reset #(
      .WIDTH(CONTROL_W),
      .NAMES("row_valid")
  ) u_reset (
      .clk(clk),
      .rst_n(rst_n),
      .control({row_valid})
  );

endmodule
