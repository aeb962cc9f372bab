`include "bmx_defs.vh"

module bmx_epi_convert (
    input wire clk,

    input wire [    `BMX_ACC_W-1:0] in_value,
    input wire                      in_fp,
    input wire                      in_to_fp,
    input wire [`BMX_OUT_FMT_W-1:0] in_out_fmt,
    input wire                      in_relu,
    input wire                      in_scale_en,
    input wire                      in_bias_en,
    input wire                      in_c_en,
    input wire                      in_skip_steps,
    input wire                      in_skip_fp,

    input wire [`BMX_ACC_W-1:0] scale,
    input wire [`BMX_ACC_W-1:0] bias,
    input wire [`BMX_ACC_W-1:0] c_value,

    output wire [`BMX_ACC_W-1:0] out_value
);

  localparam W = `BMX_ACC_W;
  localparam FMT_W = `BMX_OUT_FMT_W;
  localparam STEPS_W = 3;
  localparam EXP_W = `BMX_FP32_EXP_W;
  localparam FRAC_W = `BMX_FP32_FRAC_W;
  localparam SIG_W = FRAC_W + 1;
  localparam ROUND_W = W - SIG_W;
  localparam LEAD_W = $clog2(W);
  localparam FIX_W = 2 * W;
  localparam FIX_SHIFT_W = $clog2(FIX_W);
  localparam BYTE_W = 8;
  localparam HALF_W = 2 * BYTE_W;
  localparam E4M3_EXP_W = 4;
  localparam E4M3_MANT_W = 3;
  localparam E4M3_MAG_W = E4M3_EXP_W + E4M3_MANT_W;
  localparam [EXP_W-1:0] EXP_ZERO = 0;
  localparam [EXP_W-1:0] EXP_ONES = {EXP_W{1'b1}};
  localparam [EXP_W-1:0] EXP_INT_TOP = 158;
  localparam [EXP_W-1:0] EXP_HALF = 126;
  localparam [EXP_W-1:0] EXP_E4M3_NORMAL = 121;
  localparam [EXP_W-1:0] EXP_E4M3_OVER = 136;
  localparam [E4M3_EXP_W-1:0] EXP_E4M3_BIAS = 8;
  localparam [EXP_W-1:0] EXP_E4M3_SUB = 141;
  localparam [FIX_SHIFT_W-1:0] EXP_FIX_SHIFT = 54;
  localparam [E4M3_MAG_W-1:0] E4M3_MAX = 7'h7E;
  localparam [LEAD_W-1:0] LEAD_MAX = {LEAD_W{1'b1}};
  localparam [W-1:0] INT32_MAX = {1'b0, {(W - 1) {1'b1}}};
  localparam [W-1:0] INT32_MIN = {1'b1, {(W - 1) {1'b0}}};
  localparam [BYTE_W-1:0] INT8_MAX = {1'b0, {(BYTE_W - 1) {1'b1}}};
  localparam [BYTE_W-1:0] INT8_MIN = {1'b1, {(BYTE_W - 1) {1'b0}}};

  // stage 1: magnitude of an integer bound for fp32
  reg  [      W-1:0] s1_value_reg;
  reg                s1_sign_reg;
  reg                s1_int_to_fp_reg;
  reg                s1_fp_reg;
  reg  [  FMT_W-1:0] s1_fmt_reg;
  reg                s1_relu_reg;
  reg  [STEPS_W-1:0] s1_steps_reg;
  reg                s1_skip_reg;

  wire               in_int_to_fp = !in_fp && in_to_fp;
  wire [      W-1:0] in_magnitude = in_value[W-1] ? (~in_value + 1'b1) : in_value;

  always @(posedge clk) begin
    s1_value_reg     <= in_int_to_fp ? in_magnitude : in_value;
    s1_sign_reg      <= in_value[W-1];
    s1_int_to_fp_reg <= in_int_to_fp;
    s1_fp_reg        <= in_fp || in_to_fp;
    s1_fmt_reg       <= in_out_fmt;
    s1_relu_reg      <= in_relu;
    s1_steps_reg     <= {in_scale_en, in_bias_en, in_c_en};
    s1_skip_reg      <= in_skip_steps && !in_skip_fp;
  end

  // stage 2: normalize
  reg [      W-1:0] s2_value_reg;
  reg [  EXP_W-1:0] s2_exp_reg;
  reg               s2_sign_reg;
  reg               s2_int_to_fp_reg;
  reg               s2_fp_reg;
  reg [  FMT_W-1:0] s2_fmt_reg;
  reg               s2_relu_reg;
  reg [STEPS_W-1:0] s2_steps_reg;
  reg               s2_skip_reg;

  reg [ LEAD_W-1:0] s1_lead;

  always @(*) begin : s1_lead_logic
    integer b;
    s1_lead = {LEAD_W{1'b0}};
    for (b = 0; b < W; b = b + 1) begin
      if (s1_value_reg[b]) begin
        s1_lead = LEAD_MAX - b[LEAD_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    s2_value_reg <= s1_int_to_fp_reg ? (s1_value_reg << s1_lead) : s1_value_reg;
    s2_exp_reg       <= (s1_value_reg == {W{1'b0}}) ? EXP_ZERO :
        (EXP_INT_TOP - {{(EXP_W - LEAD_W) {1'b0}}, s1_lead});
    s2_sign_reg <= s1_sign_reg;
    s2_int_to_fp_reg <= s1_int_to_fp_reg;
    s2_fp_reg <= s1_fp_reg;
    s2_fmt_reg <= s1_fmt_reg;
    s2_relu_reg <= s1_relu_reg;
    s2_steps_reg <= s1_steps_reg;
    s2_skip_reg <= s1_skip_reg;
  end

  // stage 3: round to fp32, canonical nan
  reg [W-1:0] s3_value_reg;
  reg s3_fp_reg;
  reg [FMT_W-1:0] s3_fmt_reg;
  reg s3_relu_reg;
  reg [STEPS_W-1:0] s3_steps_reg;
  reg s3_skip_reg;

  wire [W-1:0] s2_from_int;

  bmx_epi_int_round u_round (
      .value   (s2_value_reg),
      .exponent(s2_exp_reg),
      .sign    (s2_sign_reg),
      .number  (s2_from_int)
  );
  wire [W-1:0] s2_number = s2_int_to_fp_reg ? s2_from_int : s2_value_reg;
  wire s2_nan = s2_fp_reg && (s2_number[W-2-:EXP_W] == EXP_ONES) &&
      (s2_number[FRAC_W-1:0] != {FRAC_W{1'b0}});

  always @(posedge clk) begin
    s3_value_reg <= s2_nan ? `BMX_FP32_QNAN : s2_number;
    s3_fp_reg    <= s2_fp_reg;
    s3_fmt_reg   <= s2_fmt_reg;
    s3_relu_reg  <= s2_relu_reg;
    s3_steps_reg <= s2_steps_reg;
    s3_skip_reg  <= s2_skip_reg;
  end

  // controls alongside the scale, bias and c input steps
  localparam STEP_LAT = 18;
  localparam MUL_LAT = 4;
  localparam ADD_LAT = 7;
  localparam CTL_W = 1 + FMT_W + 1 + STEPS_W;
  localparam CTL_C = 0;
  localparam CTL_BIAS = 1;
  localparam CTL_SCALE = 2;
  localparam CTL_RELU = STEPS_W;
  localparam CTL_FMT = CTL_RELU + 1;
  localparam CTL_FP = CTL_FMT + FMT_W;

  reg [CTL_W-1:0] ctl_reg[0:STEP_LAT-1];

  always @(posedge clk) begin : ctl_update
    integer d;
    ctl_reg[0] <= {s3_fp_reg, s3_fmt_reg, s3_relu_reg, s3_steps_reg};
    for (d = 1; d < STEP_LAT; d = d + 1) begin
      ctl_reg[d] <= ctl_reg[d-1];
    end
  end

  wire mul_scale_en = ctl_reg[MUL_LAT-1][CTL_SCALE];
  wire bias_fp = ctl_reg[MUL_LAT-1][CTL_FP];
  wire bias_en = ctl_reg[MUL_LAT-1][CTL_BIAS];
  wire c_fp = ctl_reg[MUL_LAT+ADD_LAT-1][CTL_FP];
  wire c_en = ctl_reg[MUL_LAT+ADD_LAT-1][CTL_C];
  wire c_int_out = !ctl_reg[STEP_LAT-1][CTL_FP] && ctl_reg[STEP_LAT-1][CTL_C];

  // column scale
  wire [W-1:0] mul_product;
  reg [W-1:0] mul_bypass_reg[0:MUL_LAT-1];

  bmx_epi_fp_mul u_mul (
      .clk        (clk),
      .in_a       (s3_value_reg),
      .in_b       (scale),
      .out_product(mul_product)
  );

  always @(posedge clk) begin : mul_bypass_update
    integer d;
    mul_bypass_reg[0] <= s3_value_reg;
    for (d = 1; d < MUL_LAT; d = d + 1) begin
      mul_bypass_reg[d] <= mul_bypass_reg[d-1];
    end
  end

  wire [W-1:0] mul_value = mul_scale_en ? mul_product : mul_bypass_reg[MUL_LAT-1];

  // bias, passed through the adder as an integer add of zero when disabled
  wire [W-1:0] bias_sum;
  wire bias_add_fp = bias_fp && bias_en;

  /* verilator lint_off PINCONNECTEMPTY */
  // the adders run every cycle, so their valid and tag are not needed
  bmx_racc_fp_add #(
      .TAG_W(1)
  ) u_bias_add (
      .clk      (clk),
      .rst_n    (1'b1),
      .flush    (1'b0),
      .in_valid (1'b0),
      .in_tag   (1'b0),
      .in_int   (!bias_add_fp),
      .in_a     (mul_value),
      .in_b     (bias_add_fp ? bias : {W{1'b0}}),
      .out_valid(),
      .out_tag  (),
      .out_sum  (bias_sum),
      .busy     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // c input. An integer sum wraps in the adder and saturates after it, from
  // the operand signs carried alongside, to keep one add in its first stage.
  wire c_add_fp = c_fp && c_en;
  wire [W-1:0] c_operand = c_en ? c_value : {W{1'b0}};
  wire [W-1:0] c_sum;
  reg [1:0] c_sign_reg[0:ADD_LAT-1];

  /* verilator lint_off PINCONNECTEMPTY */
  // the adders run every cycle, so their valid and tag are not needed
  bmx_racc_fp_add #(
      .TAG_W(1)
  ) u_c_add (
      .clk      (clk),
      .rst_n    (1'b1),
      .flush    (1'b0),
      .in_valid (1'b0),
      .in_tag   (1'b0),
      .in_int   (!c_add_fp),
      .in_a     (bias_sum),
      .in_b     (c_operand),
      .out_valid(),
      .out_tag  (),
      .out_sum  (c_sum),
      .busy     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always @(posedge clk) begin : c_sign_update
    integer d;
    c_sign_reg[0] <= {bias_sum[W-1], c_operand[W-1]};
    for (d = 1; d < ADD_LAT; d = d + 1) begin
      c_sign_reg[d] <= c_sign_reg[d-1];
    end
  end

  wire c_sign_a = c_sign_reg[ADD_LAT-1][1];
  wire c_sign_b = c_sign_reg[ADD_LAT-1][0];
  wire c_over = c_int_out && (c_sign_a == c_sign_b) && (c_sum[W-1] != c_sign_a);
  wire [W-1:0] c_result = c_over ? {c_sign_a, {(W - 1) {!c_sign_a}}} : c_sum;

  // output stages, entered from the c input step, from stage 3 by a word that
  // skips the steps, or straight from the input by an integer word that also
  // skips the fp32 conversion
  reg [W-1:0] step_value;
  reg step_fp;
  reg [FMT_W-1:0] step_fmt;
  reg step_relu;

  always @(*) begin
    if (in_skip_fp) begin
      step_value = in_value;
      step_fp    = 1'b0;
      step_fmt   = in_out_fmt;
      step_relu  = in_relu;
    end else if (s3_skip_reg) begin
      step_value = s3_value_reg;
      step_fp    = s3_fp_reg;
      step_fmt   = s3_fmt_reg;
      step_relu  = s3_relu_reg;
    end else begin
      step_value = c_result;
      step_fp    = ctl_reg[STEP_LAT-1][CTL_FP];
      step_fmt   = ctl_reg[STEP_LAT-1][CTL_FMT+:FMT_W];
      step_relu  = ctl_reg[STEP_LAT-1][CTL_RELU];
    end
  end

  // stage 4: alignment for the narrow and integer formats
  reg [W-1:0] s4_value_reg;
  reg s4_fp_reg;
  reg [FMT_W-1:0] s4_fmt_reg;
  reg s4_relu_reg;
  reg s4_sign_reg;
  reg s4_nan_reg;
  reg s4_int_over_reg;
  reg [W-1:0] s4_int_reg;
  reg s4_int_guard_reg;
  reg s4_int_sticky_reg;
  reg [E4M3_MAG_W-1:0] s4_e4m3_reg;
  reg s4_e4m3_guard_reg;
  reg s4_e4m3_sticky_reg;
  reg s4_e4m3_over_reg;

  wire [EXP_W-1:0] s3_exp = step_value[W-2-:EXP_W];
  wire [SIG_W-1:0] s3_sig = {(s3_exp != EXP_ZERO), step_value[FRAC_W-1:0]};
  wire s3_nan = (s3_exp == EXP_ONES) && (step_value[FRAC_W-1:0] != {FRAC_W{1'b0}});

  // fixed point with 32 fraction bits, valid for exponents 126 to 157 (shift is exponent - 118)
  wire [FIX_SHIFT_W-1:0] s3_fix_shift = s3_exp[FIX_SHIFT_W-1:0] - EXP_FIX_SHIFT;
  wire [FIX_W-1:0] s3_fixed = {{(FIX_W - SIG_W) {1'b0}}, s3_sig} << s3_fix_shift;
  wire s3_int_zero = (s3_exp < EXP_HALF);
  wire s3_int_over = (s3_exp >= EXP_INT_TOP);

  // e4m3 code before rounding, normal and subnormal
  wire s3_e4m3_normal = (s3_exp >= EXP_E4M3_NORMAL);
  wire [E4M3_EXP_W-1:0] s3_e4m3_exp = s3_exp[E4M3_EXP_W-1:0] - EXP_E4M3_BIAS;
  wire [EXP_W-1:0] s3_sub_shift_raw = EXP_E4M3_SUB - s3_exp;
  wire [LEAD_W-1:0] s3_sub_shift = (s3_sub_shift_raw > {{(EXP_W - LEAD_W) {1'b0}}, LEAD_MAX}) ?
      LEAD_MAX : s3_sub_shift_raw[LEAD_W-1:0];
  wire [W-1:0] s3_sub_wide = {s3_sig, {ROUND_W{1'b0}}};
  /* verilator lint_off UNUSEDSIGNAL */
  // a subnormal code has three bits, so the upper bits are always zero
  wire [W-1:0] s3_sub_shifted = s3_sub_wide >> s3_sub_shift;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [W-1:0] s3_sub_lost = s3_sub_wide & ~({W{1'b1}} << s3_sub_shift);

  always @(posedge clk) begin
    s4_value_reg      <= step_value;
    s4_fp_reg         <= step_fp;
    s4_fmt_reg        <= step_fmt;
    s4_relu_reg       <= step_relu;
    s4_sign_reg       <= step_value[W-1];
    s4_nan_reg        <= step_fp && s3_nan;
    s4_int_over_reg   <= s3_int_over;
    s4_int_reg        <= s3_int_zero ? {W{1'b0}} : s3_fixed[FIX_W-1:W];
    s4_int_guard_reg  <= !s3_int_zero && s3_fixed[W-1];
    s4_int_sticky_reg <= !s3_int_zero && (|s3_fixed[W-2:0]);
    s4_e4m3_over_reg  <= (s3_exp >= EXP_E4M3_OVER);
    if (s3_e4m3_normal) begin
      s4_e4m3_reg        <= {s3_e4m3_exp, s3_sig[FRAC_W-1-:E4M3_MANT_W]};
      s4_e4m3_guard_reg  <= s3_sig[FRAC_W-E4M3_MANT_W-1];
      s4_e4m3_sticky_reg <= |s3_sig[FRAC_W-E4M3_MANT_W-2:0];
    end else begin
      s4_e4m3_reg        <= {{E4M3_EXP_W{1'b0}}, s3_sub_shifted[ROUND_W+:E4M3_MANT_W]};
      s4_e4m3_guard_reg  <= s3_sub_shifted[ROUND_W-1];
      s4_e4m3_sticky_reg <= (|s3_sub_shifted[ROUND_W-2:0]) || (|s3_sub_lost);
    end
  end

  // stage 5: rounding, saturation and relu. A negative value that is not NaN
  // gives the zero code of every output format, so relu acts on the result.
  reg [W-1:0] s5_value_reg;

  wire s4_int_up = s4_int_guard_reg && (s4_int_sticky_reg || s4_int_reg[0]);
  wire [W-1:0] s4_int_rounded = s4_sign_reg ? (~s4_int_reg + {{(W - 1) {1'b0}}, !s4_int_up}) :
      (s4_int_reg + {{(W - 1) {1'b0}}, s4_int_up});
  wire s4_int_sat = s4_int_over_reg || (!s4_sign_reg && s4_int_up && (s4_int_reg == INT32_MAX));
  wire [W-1:0] s4_int_value = s4_nan_reg ? {W{1'b0}} :
      s4_int_sat ? (s4_sign_reg ? INT32_MIN : INT32_MAX) : s4_int_rounded;

  // int8 limits from the magnitude before rounding, beside the rounding add
  wire s4_fp_above = s4_int_over_reg ||
      (s4_int_reg[W-1:BYTE_W-1] != {(W - BYTE_W + 1) {1'b0}}) ||
      ((s4_int_reg[BYTE_W-2:0] == INT8_MAX[BYTE_W-2:0]) && s4_int_up);
  wire s4_fp_below = s4_int_over_reg || (s4_int_reg[W-1:BYTE_W] != {(W - BYTE_W) {1'b0}}) ||
      (s4_int_reg[BYTE_W-1] && ((s4_int_reg[BYTE_W-2:0] != {(BYTE_W - 1) {1'b0}}) || s4_int_up));
  wire s4_fp_limit = s4_sign_reg ? s4_fp_below : s4_fp_above;
  wire s4_int_below = s4_value_reg[W-1] && (s4_value_reg[W-2:BYTE_W-1] != {(W - BYTE_W) {1'b1}});
  wire s4_int_above = !s4_value_reg[W-1] && (s4_value_reg[W-2:BYTE_W-1] != {(W - BYTE_W) {1'b0}});
  wire [BYTE_W-1:0] s4_int8_fp = s4_nan_reg ? {BYTE_W{1'b0}} :
      s4_fp_limit ? (s4_sign_reg ? INT8_MIN : INT8_MAX) : s4_int_rounded[BYTE_W-1:0];
  wire [BYTE_W-1:0] s4_int8_int = s4_int_below ? INT8_MIN : s4_int_above ? INT8_MAX :
      s4_value_reg[BYTE_W-1:0];
  wire [BYTE_W-1:0] s4_int8 = s4_fp_reg ? s4_int8_fp : s4_int8_int;

  wire s4_bf16_up = s4_value_reg[HALF_W-1] && ((|s4_value_reg[HALF_W-2:0]) || s4_value_reg[HALF_W]);
  wire [HALF_W-1:0] s4_bf16 = s4_nan_reg ? `BMX_BF16_QNAN :
      (s4_value_reg[W-1:HALF_W] + {{(HALF_W - 1) {1'b0}}, s4_bf16_up});

  wire s4_e4m3_up = s4_e4m3_guard_reg && (s4_e4m3_sticky_reg || s4_e4m3_reg[0]);
  wire [E4M3_MAG_W:0] s4_e4m3_sum = {1'b0, s4_e4m3_reg} + {{E4M3_MAG_W{1'b0}}, s4_e4m3_up};
  wire [E4M3_MAG_W-1:0] s4_e4m3_mag = (s4_e4m3_over_reg || (s4_e4m3_sum > {1'b0, E4M3_MAX})) ?
      E4M3_MAX : s4_e4m3_sum[E4M3_MAG_W-1:0];
  wire [BYTE_W-1:0] s4_e4m3 = s4_nan_reg ? `BMX_E4M3_QNAN : {s4_sign_reg, s4_e4m3_mag};

  wire s4_relu_zero = s4_relu_reg && s4_sign_reg && !s4_nan_reg;

  always @(posedge clk) begin
    if (s4_relu_zero) begin
      s5_value_reg <= {W{1'b0}};
    end else begin
      case (s4_fmt_reg)
        `BMX_OUT_BF16: s5_value_reg <= {{(W - HALF_W) {1'b0}}, s4_bf16};
        `BMX_OUT_E4M3: s5_value_reg <= {{(W - BYTE_W) {1'b0}}, s4_e4m3};
        `BMX_OUT_INT32: s5_value_reg <= s4_fp_reg ? s4_int_value : s4_value_reg;
        `BMX_OUT_INT8: s5_value_reg <= {{(W - BYTE_W) {1'b0}}, s4_int8};
        default: s5_value_reg <= s4_value_reg;
      endcase
    end
  end

  assign out_value = s5_value_reg;

endmodule
