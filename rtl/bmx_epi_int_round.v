`include "bmx_defs.vh"

module bmx_epi_int_round (
    input wire [`BMX_ACC_W-1:0] value,
    input wire [`BMX_FP32_EXP_W-1:0] exponent,
    input wire sign,

    output wire [`BMX_ACC_W-1:0] number
);

  localparam W = `BMX_ACC_W;
  localparam EXP_W = `BMX_FP32_EXP_W;
  localparam FRAC_W = `BMX_FP32_FRAC_W;
  localparam SIG_W = FRAC_W + 1;
  localparam ROUND_W = W - SIG_W;
  localparam [EXP_W-1:0] EXP_ZERO = 0;

  // round to nearest even on the bits below the significand
  wire round_up = value[ROUND_W-1] && ((|value[ROUND_W-2:0]) || value[ROUND_W]);
  wire [SIG_W:0] mant = {1'b0, value[W-1:ROUND_W]} + {{SIG_W{1'b0}}, round_up};
  wire [EXP_W-1:0] exp_rounded = exponent + {{(EXP_W - 1) {1'b0}}, mant[SIG_W]};
  wire [FRAC_W-1:0] frac = mant[SIG_W] ? mant[SIG_W-1:1] : mant[FRAC_W-1:0];

  assign number = (exponent == EXP_ZERO) ? {W{1'b0}} : {sign, exp_rounded, frac};

endmodule
