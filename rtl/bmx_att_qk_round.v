`include "bmx_att_defs.vh"

module bmx_att_qk_round #(
    parameter TAG_W = 8
) (
    input wire clk,
    input wire rst_n,

    // dot * 2^(top - 166), top being the biased exponent of bit 39
    input wire                      in_valid,
    input wire [         TAG_W-1:0] in_tag,
    input wire [`BMX_ATT_DOT_W-1:0] in_dot,
    input wire [              10:0] in_top,
    input wire                      in_nan,
    input wire                      in_pinf,
    input wire                      in_ninf,

    // five cycles later
    output wire                  out_valid,
    output wire [     TAG_W-1:0] out_tag,
    output wire [`BMX_ACC_W-1:0] out_value,

    output wire busy
);

  localparam LZ_W = 6;

  bmx_fp32_round #(
      .TAG_W(TAG_W),
      .SUM_W(`BMX_ATT_DOT_W),
      .LZ_W (LZ_W)
  ) u_round (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (in_valid),
      .in_tag   (in_tag),
      .in_int   (1'b0),
      .in_sum   (in_dot),
      .in_top   (in_top),
      .in_nan   (in_nan),
      .in_pinf  (in_pinf),
      .in_ninf  (in_ninf),
      .out_valid(out_valid),
      .out_tag  (out_tag),
      .out_value(out_value),
      .busy     (busy)
  );

endmodule
