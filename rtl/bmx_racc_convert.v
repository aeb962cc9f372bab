`include "bmx_defs.vh"

module bmx_racc_convert #(
    parameter TAG_W = 8
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      flush,
    input  wire                      in_valid,
    input  wire [         TAG_W-1:0] in_tag,
    input  wire [`BMX_GRP_FMT_W-1:0] in_fmt,
    input  wire [   `BMX_GSUM_W-1:0] in_sum,
    input  wire                      in_nan,
    input  wire                      in_pinf,
    input  wire                      in_ninf,
    input  wire [  `BMX_SCALE_W-1:0] in_ascale,
    input  wire [  `BMX_SCALE_W-1:0] in_bscale,
    output wire                      out_valid,
    output wire [         TAG_W-1:0] out_tag,
    output wire [    `BMX_ACC_W-1:0] out_value,
    output wire                      busy
);

  localparam SUM_W = `BMX_GSUM_W;
  localparam EXP_W = 11;
  localparam FMT_W = `BMX_GRP_FMT_W;
  localparam SCALE_W = `BMX_SCALE_W;
  localparam LZ_W = 7;
  localparam [FMT_W-1:0] FMT_INT8 = `BMX_GRP_INT8;
  localparam [FMT_W-1:0] FMT_E4M3 = `BMX_GRP_E4M3;
  localparam [FMT_W-1:0] FMT_E5M2 = `BMX_GRP_E5M2;

  // biased FP32 exponent of a leading one at bit 53 with both scales at
  // zero: 53 + lsb - 127, lsb being -18 (E4M3), -16 (E5M2) or -2 (MXFP4)
  localparam [EXP_W-1:0] TOP_E4M3 = 11'h7A4;
  localparam [EXP_W-1:0] TOP_E5M2 = 11'h7A6;
  localparam [EXP_W-1:0] TOP_MXFP4 = 11'h7B4;

  // exponent of the group from the format and both block scales
  reg [EXP_W-1:0] top_base;

  always @(*) begin
    case (in_fmt)
      FMT_E4M3: top_base = TOP_E4M3;
      FMT_E5M2: top_base = TOP_E5M2;
      default:  top_base = TOP_MXFP4;
    endcase
  end

  wire scale_nan = (in_ascale == `BMX_E8M0_NAN) || (in_bscale == `BMX_E8M0_NAN);
  wire [EXP_W-1:0] top = {{(EXP_W - SCALE_W) {1'b0}}, in_ascale} +
      {{(EXP_W - SCALE_W) {1'b0}}, in_bscale} + top_base;

  bmx_fp32_round #(
      .TAG_W(TAG_W),
      .SUM_W(SUM_W),
      .LZ_W (LZ_W)
  ) u_round (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (in_valid),
      .in_tag   (in_tag),
      .in_int   (in_fmt == FMT_INT8),
      .in_sum   (in_sum),
      .in_top   (top),
      .in_nan   (in_nan || scale_nan),
      .in_pinf  (in_pinf),
      .in_ninf  (in_ninf),
      .out_valid(out_valid),
      .out_tag  (out_tag),
      .out_value(out_value),
      .busy     (busy)
  );

endmodule
