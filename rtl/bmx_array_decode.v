`include "bmx_defs.vh"

module bmx_array_decode (
    input  wire [     `BMX_CODE_W-1:0] code,
    input  wire [  `BMX_GRP_FMT_W-1:0] fmt,
    output reg                         sign,
    output wire [      `BMX_MAG_W-1:0] magnitude,
    output wire [`BMX_MAG_SHIFT_W-1:0] scale,
    output wire                        is_nan,
    output wire                        is_inf,
    output wire                        is_zero
);

  localparam FMT_W = `BMX_GRP_FMT_W;
  localparam EXP_W = 5;
  localparam MAN_W = 3;
  localparam SIG_W = MAN_W + 1;
  localparam MAG_W = `BMX_MAG_W;
  localparam [FMT_W-1:0] FMT_E4M3 = `BMX_GRP_E4M3;
  localparam [FMT_W-1:0] FMT_E5M2 = `BMX_GRP_E5M2;
  localparam [FMT_W-1:0] FMT_E2M1 = `BMX_GRP_MXFP4;

  reg [EXP_W-1:0] exponent;
  reg [MAN_W-1:0] mantissa;
  reg             exponent_ones;
  reg             nan_mantissa;
  reg             is_float;
  reg             has_inf;

  // field split per format
  always @(*) begin
    sign          = 1'b0;
    exponent      = {EXP_W{1'b0}};
    mantissa      = {MAN_W{1'b0}};
    exponent_ones = 1'b0;
    nan_mantissa  = 1'b0;
    is_float      = 1'b0;
    has_inf       = 1'b0;
    case (fmt)
      FMT_E4M3: begin
        sign          = code[7];
        exponent      = {1'b0, code[6:3]};
        mantissa      = code[2:0];
        exponent_ones = &code[6:3];
        nan_mantissa  = &code[2:0];
        is_float      = 1'b1;
      end
      FMT_E5M2: begin
        sign          = code[7];
        exponent      = code[6:2];
        mantissa      = {1'b0, code[1:0]};
        exponent_ones = &code[6:2];
        nan_mantissa  = |code[1:0];
        is_float      = 1'b1;
        has_inf       = 1'b1;
      end
      FMT_E2M1: begin
        sign     = code[3];
        exponent = {3'd0, code[2:1]};
        mantissa = {2'd0, code[0]};
        is_float = 1'b1;
      end
      default: begin
        sign = 1'b0;
      end
    endcase
  end

  // special values
  wire special = exponent_ones && (has_inf || nan_mantissa);
  assign is_nan  = special && nan_mantissa;
  assign is_inf  = special && !nan_mantissa;
  assign is_zero = is_float && (exponent == {EXP_W{1'b0}}) && (mantissa == {MAN_W{1'b0}});

  // significand and its position above the smallest subnormal
  // The two low position bits shift the significand here, and the rest leave as
  // a shift in nibbles, which keeps the shifter after the multiply short.
  wire             hidden = |exponent;
  wire [EXP_W-1:0] position = exponent - {{(EXP_W - 1) {1'b0}}, hidden};
  reg  [SIG_W-1:0] significand;

  always @(*) begin
    case (fmt)
      FMT_E4M3: significand = {hidden, mantissa};
      FMT_E5M2: significand = {1'b0, hidden, mantissa[1:0]};
      FMT_E2M1: significand = {2'd0, hidden, mantissa[0]};
      default:  significand = {SIG_W{1'b0}};
    endcase
  end

  wire [MAG_W-1:0] kept = special ? {MAG_W{1'b0}} : {{(MAG_W - SIG_W) {1'b0}}, significand};
  assign magnitude = kept << position[1:0];
  assign scale     = position[EXP_W-1:2];

endmodule
