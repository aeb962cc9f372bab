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

    input wire [`BMX_ACC_W-1:0] scale,
    input wire [`BMX_ACC_W-1:0] bias,
    input wire [`BMX_ACC_W-1:0] c_value,

    output wire [`BMX_ACC_W-1:0] out_value
);

  localparam W = `BMX_ACC_W;
  localparam [7:0] EXP_INT_TOP = 8'd158;
  localparam [7:0] EXP_HALF = 8'd126;
  localparam [7:0] EXP_E4M3_NORMAL = 8'd121;
  localparam [7:0] EXP_E4M3_OVER = 8'd136;
  localparam [3:0] EXP_E4M3_BIAS = 4'd8;
  localparam [7:0] EXP_E4M3_SUB = 8'd141;
  localparam [5:0] EXP_FIX_SHIFT = 6'd54;
  localparam [6:0] E4M3_MAX = 7'h7E;

  // stage 1: magnitude of an integer bound for fp32
  reg  [W-1:0] s1_value_reg;
  reg          s1_sign_reg;
  reg          s1_int_to_fp_reg;
  reg          s1_fp_reg;
  reg  [  2:0] s1_fmt_reg;
  reg          s1_relu_reg;
  reg  [  2:0] s1_steps_reg;

  wire         in_int_to_fp = !in_fp && in_to_fp;
  wire [W-1:0] in_magnitude = in_value[W-1] ? (~in_value + 1'b1) : in_value;

  always @(posedge clk) begin
    s1_value_reg     <= in_int_to_fp ? in_magnitude : in_value;
    s1_sign_reg      <= in_value[W-1];
    s1_int_to_fp_reg <= in_int_to_fp;
    s1_fp_reg        <= in_fp || in_to_fp;
    s1_fmt_reg       <= in_out_fmt;
    s1_relu_reg      <= in_relu;
    s1_steps_reg     <= {in_scale_en, in_bias_en, in_c_en};
  end

  // stage 2: normalize
  reg [W-1:0] s2_value_reg;
  reg [  7:0] s2_exp_reg;
  reg         s2_sign_reg;
  reg         s2_int_to_fp_reg;
  reg         s2_fp_reg;
  reg [  2:0] s2_fmt_reg;
  reg         s2_relu_reg;
  reg [  2:0] s2_steps_reg;

  reg [  4:0] s1_lead;

  always @(*) begin : s1_lead_logic
    integer b;
    s1_lead = 5'd0;
    for (b = 0; b < W; b = b + 1) begin
      if (s1_value_reg[b]) begin
        s1_lead = 5'd31 - b[4:0];
      end
    end
  end

  always @(posedge clk) begin
    s2_value_reg     <= s1_int_to_fp_reg ? (s1_value_reg << s1_lead) : s1_value_reg;
    s2_exp_reg       <= (s1_value_reg == {W{1'b0}}) ? 8'd0 : (EXP_INT_TOP - {3'd0, s1_lead});
    s2_sign_reg      <= s1_sign_reg;
    s2_int_to_fp_reg <= s1_int_to_fp_reg;
    s2_fp_reg        <= s1_fp_reg;
    s2_fmt_reg       <= s1_fmt_reg;
    s2_relu_reg      <= s1_relu_reg;
    s2_steps_reg     <= s1_steps_reg;
  end

  // stage 3: round to fp32, canonical nan
  reg  [W-1:0] s3_value_reg;
  reg          s3_fp_reg;
  reg  [  2:0] s3_fmt_reg;
  reg          s3_relu_reg;
  reg  [  2:0] s3_steps_reg;

  wire         s2_round = s2_value_reg[7] && ((|s2_value_reg[6:0]) || s2_value_reg[8]);
  wire [ 24:0] s2_mant = {1'b0, s2_value_reg[31:8]} + {24'd0, s2_round};
  wire [  7:0] s2_exp = s2_exp_reg + {7'd0, s2_mant[24]};
  wire [ 22:0] s2_frac = s2_mant[24] ? s2_mant[23:1] : s2_mant[22:0];
  wire [W-1:0] s2_from_int = (s2_exp_reg == 8'd0) ? {W{1'b0}} : {s2_sign_reg, s2_exp, s2_frac};
  wire [W-1:0] s2_number = s2_int_to_fp_reg ? s2_from_int : s2_value_reg;
  wire         s2_nan = s2_fp_reg && (s2_number[30:23] == 8'hFF) && (s2_number[22:0] != 23'd0);

  always @(posedge clk) begin
    s3_value_reg <= s2_nan ? `BMX_FP32_QNAN : s2_number;
    s3_fp_reg    <= s2_fp_reg;
    s3_fmt_reg   <= s2_fmt_reg;
    s3_relu_reg  <= s2_relu_reg;
    s3_steps_reg <= s2_steps_reg;
  end

  // controls alongside the scale, bias and c input steps
  localparam STEP_LAT = 19;
  localparam MUL_LAT = 4;
  localparam ADD_LAT = 7;
  localparam CTL_W = 8;

  reg [CTL_W-1:0] ctl_reg[0:STEP_LAT-1];

  always @(posedge clk) begin : ctl_update
    integer d;
    ctl_reg[0] <= {s3_fp_reg, s3_fmt_reg, s3_relu_reg, s3_steps_reg};
    for (d = 1; d < STEP_LAT; d = d + 1) begin
      ctl_reg[d] <= ctl_reg[d-1];
    end
  end

  wire mul_scale_en = ctl_reg[MUL_LAT-1][2];
  wire bias_fp = ctl_reg[MUL_LAT-1][7];
  wire bias_en = ctl_reg[MUL_LAT-1][1];
  wire c_fp = ctl_reg[MUL_LAT+ADD_LAT-1][7];
  wire c_en = ctl_reg[MUL_LAT+ADD_LAT-1][0];
  wire relu_fp = ctl_reg[STEP_LAT-2][7];
  wire relu_en = ctl_reg[STEP_LAT-2][3];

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

  // c input, the integer sum saturates ahead of the adder
  wire [W:0] c_wide = {bias_sum[W-1], bias_sum} + {c_value[W-1], c_value};
  wire c_over = (c_wide[W] != c_wide[W-1]);
  wire [W-1:0] c_int_sum = c_over ? {c_wide[W], {(W - 1) {!c_wide[W]}}} : c_wide[W-1:0];
  wire c_add_fp = c_fp && c_en;
  wire c_add_int = !c_fp && c_en;
  wire [W-1:0] c_result;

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
      .in_a     (c_add_int ? c_int_sum : bias_sum),
      .in_b     (c_add_fp ? c_value : {W{1'b0}}),
      .out_valid(),
      .out_tag  (),
      .out_sum  (c_result),
      .busy     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // relu
  reg [W-1:0] relu_value_reg;

  wire c_nan = relu_fp && (c_result[30:23] == 8'hFF) && (c_result[22:0] != 23'd0);

  always @(posedge clk) begin
    if (relu_en && c_result[W-1] && !c_nan) begin
      relu_value_reg <= {W{1'b0}};
    end else begin
      relu_value_reg <= c_result;
    end
  end

  wire [W-1:0] step_value = relu_value_reg;
  wire         step_fp = ctl_reg[STEP_LAT-1][7];
  wire [  2:0] step_fmt = ctl_reg[STEP_LAT-1][6:4];

  // stage 4: alignment for the narrow and integer formats
  reg  [W-1:0] s4_value_reg;
  reg          s4_fp_reg;
  reg  [  2:0] s4_fmt_reg;
  reg          s4_sign_reg;
  reg          s4_nan_reg;
  reg          s4_int_over_reg;
  reg  [W-1:0] s4_int_reg;
  reg          s4_int_guard_reg;
  reg          s4_int_sticky_reg;
  reg  [  6:0] s4_e4m3_reg;
  reg          s4_e4m3_guard_reg;
  reg          s4_e4m3_sticky_reg;
  reg          s4_e4m3_over_reg;

  wire [  7:0] s3_exp = step_value[30:23];
  wire [ 23:0] s3_sig = {(s3_exp != 8'd0), step_value[22:0]};
  wire         s3_nan = (s3_exp == 8'hFF) && (step_value[22:0] != 23'd0);

  // fixed point with 32 fraction bits, valid for exponents 126 to 157 (shift is exponent - 118)
  wire [  5:0] s3_fix_shift = s3_exp[5:0] - EXP_FIX_SHIFT;
  wire [ 63:0] s3_fixed = {40'd0, s3_sig} << s3_fix_shift;
  wire         s3_int_zero = (s3_exp < EXP_HALF);
  wire         s3_int_over = (s3_exp >= EXP_INT_TOP);

  // e4m3 code before rounding, normal and subnormal
  wire         s3_e4m3_normal = (s3_exp >= EXP_E4M3_NORMAL);
  wire [  3:0] s3_e4m3_exp = s3_exp[3:0] - EXP_E4M3_BIAS;
  wire [  7:0] s3_sub_shift_raw = EXP_E4M3_SUB - s3_exp;
  wire [  4:0] s3_sub_shift = (s3_sub_shift_raw > 8'd31) ? 5'd31 : s3_sub_shift_raw[4:0];
  wire [ 31:0] s3_sub_wide = {s3_sig, 8'd0};
  /* verilator lint_off UNUSEDSIGNAL */
  // a subnormal code has three bits, so the upper bits are always zero
  wire [ 31:0] s3_sub_shifted = s3_sub_wide >> s3_sub_shift;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ 31:0] s3_sub_lost = s3_sub_wide & ~({32{1'b1}} << s3_sub_shift);

  always @(posedge clk) begin
    s4_value_reg      <= step_value;
    s4_fp_reg         <= step_fp;
    s4_fmt_reg        <= step_fmt;
    s4_sign_reg       <= step_value[W-1];
    s4_nan_reg        <= step_fp && s3_nan;
    s4_int_over_reg   <= s3_int_over;
    s4_int_reg        <= s3_int_zero ? {W{1'b0}} : s3_fixed[63:32];
    s4_int_guard_reg  <= !s3_int_zero && s3_fixed[31];
    s4_int_sticky_reg <= !s3_int_zero && (|s3_fixed[30:0]);
    s4_e4m3_over_reg  <= (s3_exp >= EXP_E4M3_OVER);
    if (s3_e4m3_normal) begin
      s4_e4m3_reg        <= {s3_e4m3_exp, s3_sig[22:20]};
      s4_e4m3_guard_reg  <= s3_sig[19];
      s4_e4m3_sticky_reg <= |s3_sig[18:0];
    end else begin
      s4_e4m3_reg        <= {4'd0, s3_sub_shifted[10:8]};
      s4_e4m3_guard_reg  <= s3_sub_shifted[7];
      s4_e4m3_sticky_reg <= (|s3_sub_shifted[6:0]) || (|s3_sub_lost);
    end
  end

  // stage 5: rounding
  reg [W-1:0] s5_value_reg;
  reg [2:0] s5_fmt_reg;

  wire s4_int_up = s4_int_guard_reg && (s4_int_sticky_reg || s4_int_reg[0]);
  wire [W-1:0] s4_int_rounded = s4_sign_reg ? (~s4_int_reg + {31'd0, !s4_int_up}) :
      (s4_int_reg + {31'd0, s4_int_up});
  wire s4_int_sat = s4_int_over_reg || (!s4_sign_reg && s4_int_up && (s4_int_reg == 32'h7FFF_FFFF));
  wire [W-1:0] s4_int_value = s4_nan_reg ? {W{1'b0}} :
      s4_int_sat ? (s4_sign_reg ? 32'h8000_0000 : 32'h7FFF_FFFF) : s4_int_rounded;

  wire s4_bf16_up = s4_value_reg[15] && ((|s4_value_reg[14:0]) || s4_value_reg[16]);
  wire [15:0] s4_bf16 = s4_nan_reg ? `BMX_BF16_QNAN : (s4_value_reg[31:16] + {15'd0, s4_bf16_up});

  wire s4_e4m3_up = s4_e4m3_guard_reg && (s4_e4m3_sticky_reg || s4_e4m3_reg[0]);
  wire [7:0] s4_e4m3_sum = {1'b0, s4_e4m3_reg} + {7'd0, s4_e4m3_up};
  wire [  6:0] s4_e4m3_mag = (s4_e4m3_over_reg || (s4_e4m3_sum > {1'b0, E4M3_MAX})) ? E4M3_MAX :
      s4_e4m3_sum[6:0];
  wire [7:0] s4_e4m3 = s4_nan_reg ? `BMX_E4M3_QNAN : {s4_sign_reg, s4_e4m3_mag};

  always @(posedge clk) begin
    case (s4_fmt_reg)
      `BMX_OUT_BF16: s5_value_reg <= {16'd0, s4_bf16};
      `BMX_OUT_E4M3: s5_value_reg <= {24'd0, s4_e4m3};
      `BMX_OUT_INT32, `BMX_OUT_INT8: s5_value_reg <= s4_fp_reg ? s4_int_value : s4_value_reg;
      default: s5_value_reg <= s4_value_reg;
    endcase
    s5_fmt_reg <= s4_fmt_reg;
  end

  // stage 6: int8 saturation
  reg  [W-1:0] s6_value_reg;

  wire         s5_below = s5_value_reg[W-1] && (s5_value_reg[W-2:7] != {(W - 8) {1'b1}});
  wire         s5_above = !s5_value_reg[W-1] && (s5_value_reg[W-2:7] != {(W - 8) {1'b0}});

  always @(posedge clk) begin
    if (s5_fmt_reg == `BMX_OUT_INT8) begin
      if (s5_below) begin
        s6_value_reg <= 32'h0000_0080;
      end else if (s5_above) begin
        s6_value_reg <= 32'h0000_007F;
      end else begin
        s6_value_reg <= {24'd0, s5_value_reg[7:0]};
      end
    end else begin
      s6_value_reg <= s5_value_reg;
    end
  end

  assign out_value = s6_value_reg;

endmodule
