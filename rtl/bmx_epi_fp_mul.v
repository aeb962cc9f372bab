`include "bmx_defs.vh"

module bmx_epi_fp_mul (
    input wire clk,

    input wire [`BMX_ACC_W-1:0] in_a,
    input wire [`BMX_ACC_W-1:0] in_b,

    output wire [`BMX_ACC_W-1:0] out_product
);

  localparam W = `BMX_ACC_W;
  localparam FRAC_W = 23;
  localparam SIG_W = FRAC_W + 1;
  localparam HALF_W = SIG_W / 2;
  localparam PART_W = SIG_W + HALF_W;
  localparam PROD_W = 2 * SIG_W;
  localparam FIELD_W = W - 1 - FRAC_W;
  localparam EXP_W = FIELD_W + 2;
  localparam LEAD_W = $clog2(PROD_W);
  localparam [FIELD_W-1:0] FIELD_ZERO = 0;
  localparam [FIELD_W-1:0] FIELD_ONE = 1;
  localparam [FIELD_W-1:0] EXP_ONES = {FIELD_W{1'b1}};
  localparam [EXP_W-1:0] EXP_OFFSET = 126;
  localparam [EXP_W-1:0] EXP_TOP = 254;
  localparam [EXP_W-1:0] EXP_ONE = 1;
  localparam [LEAD_W-1:0] LEAD_NONE = SIG_W;
  localparam [LEAD_W-1:0] LEAD_MAX = SIG_W - 1;
  localparam [LEAD_W-1:0] SHIFT_MAX = PROD_W;

  // stage 1: classify, exponent sum, partial products, leading zeros of the
  // significands
  reg                s1_sign_reg;
  reg                s1_nan_reg;
  reg                s1_inf_reg;
  reg  [  EXP_W-1:0] s1_exp_reg;
  reg  [ LEAD_W-1:0] s1_lead_reg;
  reg  [ PART_W-1:0] s1_low_reg;
  reg  [ PART_W-1:0] s1_high_reg;

  wire [FIELD_W-1:0] a_exp = in_a[W-2-:FIELD_W];
  wire [FIELD_W-1:0] b_exp = in_b[W-2-:FIELD_W];
  wire               a_nan = (a_exp == EXP_ONES) && (|in_a[FRAC_W-1:0]);
  wire               b_nan = (b_exp == EXP_ONES) && (|in_b[FRAC_W-1:0]);
  wire               a_inf = (a_exp == EXP_ONES) && !(|in_a[FRAC_W-1:0]);
  wire               b_inf = (b_exp == EXP_ONES) && !(|in_b[FRAC_W-1:0]);
  wire               a_zero = (in_a[W-2:0] == {(W - 1) {1'b0}});
  wire               b_zero = (in_b[W-2:0] == {(W - 1) {1'b0}});
  wire [  SIG_W-1:0] a_sig = {(a_exp != FIELD_ZERO), in_a[FRAC_W-1:0]};
  wire [  SIG_W-1:0] b_sig = {(b_exp != FIELD_ZERO), in_b[FRAC_W-1:0]};
  wire [FIELD_W-1:0] a_exp_eff = (a_exp == FIELD_ZERO) ? FIELD_ONE : a_exp;
  wire [FIELD_W-1:0] b_exp_eff = (b_exp == FIELD_ZERO) ? FIELD_ONE : b_exp;

  reg  [ LEAD_W-1:0] a_lead;
  reg  [ LEAD_W-1:0] b_lead;

  always @(*) begin : lead_logic
    integer z;
    a_lead = LEAD_NONE;
    b_lead = LEAD_NONE;
    for (z = 0; z < SIG_W; z = z + 1) begin
      if (a_sig[z]) begin
        a_lead = LEAD_MAX - z[LEAD_W-1:0];
      end
      if (b_sig[z]) begin
        b_lead = LEAD_MAX - z[LEAD_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    s1_sign_reg <= in_a[W-1] ^ in_b[W-1];
    s1_nan_reg <= a_nan || b_nan || (a_inf && b_zero) || (b_inf && a_zero);
    s1_inf_reg <= a_inf || b_inf;
    s1_exp_reg <= {{(EXP_W - FIELD_W) {1'b0}}, a_exp_eff} + {{(EXP_W - FIELD_W) {1'b0}}, b_exp_eff};
    s1_lead_reg <= a_lead + b_lead;
    s1_low_reg <= a_sig * b_sig[HALF_W-1:0];
    s1_high_reg <= a_sig * b_sig[SIG_W-1:HALF_W];
  end

  // stage 2: product, and the exponent for the leading one at bit 47
  reg              s2_sign_reg;
  reg              s2_nan_reg;
  reg              s2_inf_reg;
  reg [ EXP_W-1:0] s2_exp_reg;
  reg [LEAD_W-1:0] s2_lead_reg;
  reg [PROD_W-1:0] s2_product_reg;

  always @(posedge clk) begin
    s2_sign_reg    <= s1_sign_reg;
    s2_nan_reg     <= s1_nan_reg;
    s2_inf_reg     <= s1_inf_reg;
    s2_exp_reg     <= s1_exp_reg - EXP_OFFSET - {{(EXP_W - LEAD_W) {1'b0}}, s1_lead_reg};
    s2_lead_reg    <= s1_lead_reg;
    s2_product_reg <= {{HALF_W{1'b0}}, s1_low_reg} + {s1_high_reg, {HALF_W{1'b0}}};
  end

  // stage 3: normalize so that bit 47 is the leading one. The product of two
  // significands has as many leading zeros as the two together, or one more,
  // so the shift by their sum is followed by at most a one-bit step.
  reg               s3_sign_reg;
  reg               s3_nan_reg;
  reg               s3_inf_reg;
  reg               s3_zero_reg;
  reg               s3_over_reg;
  reg  [ EXP_W-1:0] s3_exp_reg;
  reg  [ EXP_W-1:0] s3_shift_reg;
  reg  [PROD_W-1:0] s3_norm_reg;

  wire [PROD_W-1:0] s2_coarse = s2_product_reg << s2_lead_reg;
  wire              s2_top = s2_coarse[PROD_W-1];

  // biased result exponent for either case, signed
  wire [ EXP_W-1:0] s2_exp_high = s2_exp_reg;
  wire [ EXP_W-1:0] s2_exp_low = s2_exp_reg - 1'b1;
  wire              s2_sub_high = s2_exp_high[EXP_W-1] || (s2_exp_high == {EXP_W{1'b0}});
  wire              s2_sub_low = s2_exp_low[EXP_W-1] || (s2_exp_low == {EXP_W{1'b0}});
  wire              s2_over_high = !s2_exp_high[EXP_W-1] && (s2_exp_high > EXP_TOP);
  wire              s2_over_low = !s2_exp_low[EXP_W-1] && (s2_exp_low > EXP_TOP);
  wire [ EXP_W-1:0] s2_exp = s2_top ? s2_exp_high : s2_exp_low;
  wire              s2_subnormal = s2_top ? s2_sub_high : s2_sub_low;
  wire [ EXP_W-1:0] s2_shift = s2_top ? (EXP_ONE - s2_exp_high) : (EXP_ONE - s2_exp_low);

  always @(posedge clk) begin
    s3_sign_reg  <= s2_sign_reg;
    s3_nan_reg   <= s2_nan_reg;
    s3_inf_reg   <= s2_inf_reg;
    s3_zero_reg  <= (s2_product_reg == {PROD_W{1'b0}});
    s3_over_reg  <= s2_top ? s2_over_high : s2_over_low;
    s3_exp_reg   <= s2_subnormal ? {EXP_W{1'b0}} : s2_exp;
    s3_shift_reg <= s2_subnormal ? s2_shift : {EXP_W{1'b0}};
    s3_norm_reg  <= s2_top ? s2_coarse : {s2_coarse[PROD_W-2:0], 1'b0};
  end

  // stage 4: denormalize, round to nearest even, pack
  reg [W-1:0] s4_value_reg;

  wire [LEAD_W-1:0] s3_shift = (s3_shift_reg > {{(EXP_W - LEAD_W) {1'b0}}, SHIFT_MAX}) ? SHIFT_MAX :
      s3_shift_reg[LEAD_W-1:0];
  wire [PROD_W-1:0] s3_shifted = s3_norm_reg >> s3_shift;
  wire [PROD_W-1:0] s3_lost = s3_norm_reg & ~({PROD_W{1'b1}} << s3_shift);
  wire [SIG_W-1:0] s3_mant = s3_shifted[PROD_W-1-:SIG_W];
  wire s3_guard = s3_shifted[FRAC_W];
  wire s3_sticky = (|s3_shifted[FRAC_W-1:0]) || (|s3_lost);
  wire s3_up = s3_guard && (s3_sticky || s3_mant[0]);
  wire [FIELD_W-1:0] s3_exp_field = (s3_exp_reg == {EXP_W{1'b0}}) ? FIELD_ZERO :
      (s3_exp_reg[FIELD_W-1:0] - FIELD_ONE);

  // the hidden bit carries into the exponent field, and so does a rounding carry
  wire [W-2:0] s3_packed = {s3_exp_field, {FRAC_W{1'b0}}} + {{(W - 1 - SIG_W) {1'b0}}, s3_mant} +
      {{(W - 2) {1'b0}}, s3_up};

  always @(posedge clk) begin
    if (s3_nan_reg) begin
      s4_value_reg <= `BMX_FP32_QNAN;
    end else if (s3_inf_reg || s3_over_reg) begin
      s4_value_reg <= {s3_sign_reg, EXP_ONES, {FRAC_W{1'b0}}};
    end else if (s3_zero_reg) begin
      s4_value_reg <= {s3_sign_reg, {(W - 1) {1'b0}}};
    end else begin
      s4_value_reg <= {s3_sign_reg, s3_packed};
    end
  end

  assign out_product = s4_value_reg;

endmodule
