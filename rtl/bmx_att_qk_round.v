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

  localparam DOT_W = `BMX_ATT_DOT_W;
  localparam ACC_W = `BMX_ACC_W;
  localparam EXP_W = 11;
  localparam FIELD_W = `BMX_FP32_EXP_W;
  localparam FRAC_W = `BMX_FP32_FRAC_W;
  localparam SIG_W = FRAC_W + 1;
  localparam LZ_W = 6;
  localparam SHIFT_W = 5;
  localparam [EXP_W-1:0] EXP_ONE = 11'd1;
  localparam [EXP_W-1:0] EXP_MAX = 11'd255;
  localparam [EXP_W-1:0] SUB_SHIFT_MAX = 11'd26;
  localparam [FIELD_W-1:0] FIELD_ONES = {FIELD_W{1'b1}};

  // stage 1: magnitude and special values
  reg             s1_valid_reg;
  reg [TAG_W-1:0] s1_tag_reg;
  reg             s1_sign_reg;
  reg [DOT_W-1:0] s1_mag_reg;
  reg [EXP_W-1:0] s1_top_reg;
  reg             s1_nan_reg;
  reg             s1_inf_reg;

  always @(posedge clk) begin
    if (in_valid) begin
      s1_tag_reg  <= in_tag;
      s1_sign_reg <= (in_pinf || in_ninf) ? in_ninf : in_dot[DOT_W-1];
      s1_mag_reg  <= in_dot[DOT_W-1] ? (~in_dot + 1'b1) : in_dot;
      s1_top_reg  <= in_top;
      s1_nan_reg  <= in_nan || (in_pinf && in_ninf);
      s1_inf_reg  <= in_pinf || in_ninf;
    end
  end

  // stage 2: leading zeros
  reg              s2_valid_reg;
  reg  [TAG_W-1:0] s2_tag_reg;
  reg              s2_sign_reg;
  reg  [DOT_W-1:0] s2_mag_reg;
  reg  [EXP_W-1:0] s2_top_reg;
  reg  [EXP_W-1:0] s2_sub_base_reg;
  reg  [ LZ_W-1:0] s2_lz_reg;
  reg              s2_zero_reg;
  reg              s2_nan_reg;
  reg              s2_inf_reg;

  wire [ LZ_W-1:0] lz;
  wire             mag_zero;

  bmx_racc_lzc #(
      .WIDTH  (DOT_W),
      .COUNT_W(LZ_W)
  ) u_lzc (
      .value(s1_mag_reg),
      .count(lz),
      .zero (mag_zero)
  );

  always @(posedge clk) begin
    if (s1_valid_reg) begin
      s2_tag_reg      <= s1_tag_reg;
      s2_sign_reg     <= s1_sign_reg;
      s2_mag_reg      <= s1_mag_reg;
      s2_top_reg      <= s1_top_reg;
      s2_sub_base_reg <= EXP_ONE - s1_top_reg;
      s2_lz_reg       <= lz;
      s2_zero_reg     <= mag_zero;
      s2_nan_reg      <= s1_nan_reg;
      s2_inf_reg      <= s1_inf_reg;
    end
  end

  // stage 3: normalize, exponent and subnormal shift
  reg              s3_valid_reg;
  reg  [TAG_W-1:0] s3_tag_reg;
  reg              s3_sign_reg;
  reg  [DOT_W-1:0] s3_norm_reg;
  reg  [EXP_W-1:0] s3_exp_reg;
  reg  [EXP_W-1:0] s3_sub_shift_reg;
  reg              s3_zero_reg;
  reg              s3_nan_reg;
  reg              s3_inf_reg;

  wire [EXP_W-1:0] lz_wide = {{(EXP_W - LZ_W) {1'b0}}, s2_lz_reg};

  always @(posedge clk) begin
    if (s2_valid_reg) begin
      s3_tag_reg       <= s2_tag_reg;
      s3_sign_reg      <= s2_sign_reg;
      s3_norm_reg      <= s2_mag_reg << s2_lz_reg;
      s3_exp_reg       <= s2_top_reg - lz_wide;
      s3_sub_shift_reg <= s2_sub_base_reg + lz_wide;
      s3_zero_reg      <= s2_zero_reg;
      s3_nan_reg       <= s2_nan_reg;
      s3_inf_reg       <= s2_inf_reg;
    end
  end

  // stage 4: subnormal shift with sticky, overflow
  reg s4_valid_reg;
  reg [TAG_W-1:0] s4_tag_reg;
  reg s4_sign_reg;
  reg [FIELD_W-1:0] s4_field_reg;
  reg [FRAC_W-1:0] s4_frac_reg;
  reg s4_guard_reg;
  reg s4_sticky_reg;
  reg s4_zero_reg;
  reg s4_nan_reg;
  reg s4_inf_reg;

  wire exp_negative = s3_exp_reg[EXP_W-1];
  wire subnormal = exp_negative || (s3_exp_reg == {EXP_W{1'b0}});
  wire overflow = !exp_negative && (s3_exp_reg >= EXP_MAX);
  wire [SHIFT_W-1:0] sub_shift = (s3_sub_shift_reg > SUB_SHIFT_MAX) ? SUB_SHIFT_MAX[SHIFT_W-1:0] :
      s3_sub_shift_reg[SHIFT_W-1:0];
  wire [SHIFT_W-1:0] right_shift = subnormal ? sub_shift : {SHIFT_W{1'b0}};
  wire [DOT_W-1:0] shifted = s3_norm_reg >> right_shift;
  wire lost = |(s3_norm_reg & ~({DOT_W{1'b1}} << right_shift));

  always @(posedge clk) begin
    if (s3_valid_reg) begin
      s4_tag_reg    <= s3_tag_reg;
      s4_sign_reg   <= s3_sign_reg;
      s4_field_reg  <= subnormal ? {FIELD_W{1'b0}} : s3_exp_reg[FIELD_W-1:0];
      s4_frac_reg   <= shifted[DOT_W-2-:FRAC_W];
      s4_guard_reg  <= shifted[DOT_W-1-SIG_W];
      s4_sticky_reg <= (|shifted[DOT_W-2-SIG_W:0]) || lost;
      s4_zero_reg   <= s3_zero_reg;
      s4_nan_reg    <= s3_nan_reg;
      s4_inf_reg    <= s3_inf_reg || (overflow && !s3_zero_reg);
    end
  end

  // stage 5: round to nearest even and pack; a rounding carry may reach the
  // exponent field, up to infinity
  reg s5_valid_reg;
  reg [TAG_W-1:0] s5_tag_reg;
  reg [ACC_W-1:0] s5_value_reg;

  wire round_up = s4_guard_reg && (s4_sticky_reg || s4_frac_reg[0]);
  wire [ACC_W-2:0] rounded = {s4_field_reg, s4_frac_reg} + {{(ACC_W - 2) {1'b0}}, round_up};

  always @(posedge clk) begin
    if (s4_valid_reg) begin
      s5_tag_reg <= s4_tag_reg;
      if (s4_nan_reg) begin
        s5_value_reg <= `BMX_ATT_FP32_QNAN;
      end else if (s4_inf_reg) begin
        s5_value_reg <= {s4_sign_reg, FIELD_ONES, {FRAC_W{1'b0}}};
      end else if (s4_zero_reg) begin
        s5_value_reg <= {ACC_W{1'b0}};
      end else begin
        s5_value_reg <= {s4_sign_reg, rounded};
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
      s2_valid_reg <= 1'b0;
      s3_valid_reg <= 1'b0;
      s4_valid_reg <= 1'b0;
      s5_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= in_valid;
      s2_valid_reg <= s1_valid_reg;
      s3_valid_reg <= s2_valid_reg;
      s4_valid_reg <= s3_valid_reg;
      s5_valid_reg <= s4_valid_reg;
    end
  end

  assign out_valid = s5_valid_reg;
  assign out_tag = s5_tag_reg;
  assign out_value = s5_value_reg;
  assign busy = s1_valid_reg || s2_valid_reg || s3_valid_reg || s4_valid_reg || s5_valid_reg;

endmodule
