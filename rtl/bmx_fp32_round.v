`include "bmx_defs.vh"

module bmx_fp32_round #(
    parameter TAG_W = 8,
    parameter SUM_W = `BMX_GSUM_W,
    parameter LZ_W  = 7
) (
    input wire clk,
    input wire rst_n,
    input wire flush,

    // in_top is the biased exponent of bit SUM_W-1, and in_int passes an INT32 in the low bits
    input wire             in_valid,
    input wire [TAG_W-1:0] in_tag,
    input wire             in_int,
    input wire [SUM_W-1:0] in_sum,
    input wire [     10:0] in_top,
    input wire             in_nan,
    input wire             in_pinf,
    input wire             in_ninf,

    // five cycles later
    output wire                  out_valid,
    output wire [     TAG_W-1:0] out_tag,
    output wire [`BMX_ACC_W-1:0] out_value,
    output wire                  busy
);

  localparam ACC_W = `BMX_ACC_W;
  localparam EXP_W = 11;
  localparam EXP_FIELD_W = `BMX_FP32_EXP_W;
  localparam FRAC_W = `BMX_FP32_FRAC_W;
  localparam SIG_W = FRAC_W + 1;
  localparam SHIFT_W = 5;
  localparam [EXP_W-1:0] EXP_ONE = 11'd1;
  localparam [EXP_W-1:0] EXP_MAX = 11'd255;
  localparam [EXP_W-1:0] SUB_SHIFT_MAX = 11'd26;
  localparam [EXP_FIELD_W-1:0] EXP_ONES = {EXP_FIELD_W{1'b1}};

  // stage 1: magnitude and special values
  reg              s1_valid_reg;
  reg  [TAG_W-1:0] s1_tag_reg;
  reg              s1_int_reg;
  reg  [ACC_W-1:0] s1_int_value_reg;
  reg              s1_sign_reg;
  reg  [SUM_W-1:0] s1_mag_reg;
  reg  [EXP_W-1:0] s1_top_reg;
  reg              s1_nan_reg;
  reg              s1_inf_reg;

  wire             in_inf = in_pinf || in_ninf;

  wire [ACC_W-1:0] s1_int_value_next = in_sum[ACC_W-1:0];
  wire             s1_sign_next = in_inf ? in_ninf : in_sum[SUM_W-1];
  wire [SUM_W-1:0] s1_mag_next = in_sum[SUM_W-1] ? (~in_sum + 1'b1) : in_sum;
  wire             s1_nan_next = in_nan || (in_pinf && in_ninf);

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= in_valid;
    end
  end

  always @(posedge clk) begin
    s1_tag_reg       <= in_tag;
    s1_int_reg       <= in_int;
    s1_int_value_reg <= s1_int_value_next;
    s1_sign_reg      <= s1_sign_next;
    s1_mag_reg       <= s1_mag_next;
    s1_top_reg       <= in_top;
    s1_nan_reg       <= s1_nan_next;
    s1_inf_reg       <= in_inf;
  end

  // stage 2: leading zeros
  reg              s2_valid_reg;
  reg  [TAG_W-1:0] s2_tag_reg;
  reg              s2_int_reg;
  reg  [ACC_W-1:0] s2_int_value_reg;
  reg              s2_sign_reg;
  reg  [SUM_W-1:0] s2_mag_reg;
  reg  [EXP_W-1:0] s2_top_reg;
  reg  [EXP_W-1:0] s2_sub_base_reg;
  reg  [ LZ_W-1:0] s2_lz_reg;
  reg              s2_zero_reg;
  reg              s2_nan_reg;
  reg              s2_inf_reg;

  wire [ LZ_W-1:0] s2_lz_next;
  wire             s2_zero_next;

  bmx_racc_lzc #(
      .WIDTH  (SUM_W),
      .COUNT_W(LZ_W)
  ) u_lzc (
      .value(s1_mag_reg),
      .count(s2_lz_next),
      .zero (s2_zero_next)
  );

  wire [EXP_W-1:0] s2_sub_base_next = EXP_ONE - s1_top_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      s2_valid_reg <= 1'b0;
    end else begin
      s2_valid_reg <= s1_valid_reg;
    end
  end

  always @(posedge clk) begin
    s2_tag_reg       <= s1_tag_reg;
    s2_int_reg       <= s1_int_reg;
    s2_int_value_reg <= s1_int_value_reg;
    s2_sign_reg      <= s1_sign_reg;
    s2_mag_reg       <= s1_mag_reg;
    s2_top_reg       <= s1_top_reg;
    s2_sub_base_reg  <= s2_sub_base_next;
    s2_lz_reg        <= s2_lz_next;
    s2_zero_reg      <= s2_zero_next;
    s2_nan_reg       <= s1_nan_reg;
    s2_inf_reg       <= s1_inf_reg;
  end

  // stage 3: normalize, exponent and subnormal shift
  reg              s3_valid_reg;
  reg  [TAG_W-1:0] s3_tag_reg;
  reg              s3_int_reg;
  reg  [ACC_W-1:0] s3_int_value_reg;
  reg              s3_sign_reg;
  reg  [SUM_W-1:0] s3_norm_reg;
  reg  [EXP_W-1:0] s3_exp_reg;
  reg  [EXP_W-1:0] s3_sub_shift_reg;
  reg              s3_zero_reg;
  reg              s3_nan_reg;
  reg              s3_inf_reg;

  wire [EXP_W-1:0] lz_wide = {{(EXP_W - LZ_W) {1'b0}}, s2_lz_reg};
  wire [SUM_W-1:0] s3_norm_next = s2_mag_reg << s2_lz_reg;
  wire [EXP_W-1:0] s3_exp_next = s2_top_reg - lz_wide;
  wire [EXP_W-1:0] s3_sub_shift_next = s2_sub_base_reg + lz_wide;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      s3_valid_reg <= 1'b0;
    end else begin
      s3_valid_reg <= s2_valid_reg;
    end
  end

  always @(posedge clk) begin
    s3_tag_reg       <= s2_tag_reg;
    s3_int_reg       <= s2_int_reg;
    s3_int_value_reg <= s2_int_value_reg;
    s3_sign_reg      <= s2_sign_reg;
    s3_norm_reg      <= s3_norm_next;
    s3_exp_reg       <= s3_exp_next;
    s3_sub_shift_reg <= s3_sub_shift_next;
    s3_zero_reg      <= s2_zero_reg;
    s3_nan_reg       <= s2_nan_reg;
    s3_inf_reg       <= s2_inf_reg;
  end

  // stage 4: subnormal shift with sticky, overflow
  reg s4_valid_reg;
  reg [TAG_W-1:0] s4_tag_reg;
  reg s4_int_reg;
  reg [ACC_W-1:0] s4_int_value_reg;
  reg s4_sign_reg;
  reg [EXP_FIELD_W-1:0] s4_exp_field_reg;
  reg [FRAC_W-1:0] s4_frac_reg;
  reg s4_guard_reg;
  reg s4_sticky_reg;
  reg s4_zero_reg;
  reg s4_nan_reg;
  reg s4_inf_reg;

  wire exp_negative = s3_exp_reg[EXP_W-1];
  wire subnormal = exp_negative || (s3_exp_reg == {EXP_W{1'b0}});
  wire overflow = !exp_negative && (s3_exp_reg >= EXP_MAX);
  wire [SHIFT_W-1:0] sub_shift_clamped = (s3_sub_shift_reg > SUB_SHIFT_MAX) ?
      SUB_SHIFT_MAX[SHIFT_W-1:0] : s3_sub_shift_reg[SHIFT_W-1:0];
  wire [SHIFT_W-1:0] right_shift = subnormal ? sub_shift_clamped : {SHIFT_W{1'b0}};
  wire [SUM_W-1:0] shifted = s3_norm_reg >> right_shift;
  wire [SUM_W-1:0] lost_mask = ~({SUM_W{1'b1}} << right_shift);
  wire lost = |(s3_norm_reg & lost_mask);

  wire [EXP_FIELD_W-1:0] s4_exp_field_next = subnormal ? {EXP_FIELD_W{1'b0}} :
      s3_exp_reg[EXP_FIELD_W-1:0];
  wire [FRAC_W-1:0] s4_frac_next = shifted[SUM_W-2-:FRAC_W];
  wire s4_guard_next = shifted[SUM_W-1-SIG_W];
  wire s4_sticky_next = (|shifted[SUM_W-2-SIG_W:0]) || lost;
  wire s4_inf_next = s3_inf_reg || (overflow && !s3_zero_reg);

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      s4_valid_reg <= 1'b0;
    end else begin
      s4_valid_reg <= s3_valid_reg;
    end
  end

  always @(posedge clk) begin
    s4_tag_reg       <= s3_tag_reg;
    s4_int_reg       <= s3_int_reg;
    s4_int_value_reg <= s3_int_value_reg;
    s4_sign_reg      <= s3_sign_reg;
    s4_exp_field_reg <= s4_exp_field_next;
    s4_frac_reg      <= s4_frac_next;
    s4_guard_reg     <= s4_guard_next;
    s4_sticky_reg    <= s4_sticky_next;
    s4_zero_reg      <= s3_zero_reg;
    s4_nan_reg       <= s3_nan_reg;
    s4_inf_reg       <= s4_inf_next;
  end

  // stage 5: round to nearest even and pack; a rounding carry may reach the
  // exponent field, up to infinity
  reg s5_valid_reg;
  reg [TAG_W-1:0] s5_tag_reg;
  reg [ACC_W-1:0] s5_value_reg;
  reg [ACC_W-1:0] s5_value_next;

  wire round_up = s4_guard_reg && (s4_sticky_reg || s4_frac_reg[0]);
  wire [ACC_W-2:0] rounded = {s4_exp_field_reg, s4_frac_reg} + {{(ACC_W - 2) {1'b0}}, round_up};

  always @(*) begin
    if (s4_int_reg) begin
      s5_value_next = s4_int_value_reg;
    end else if (s4_nan_reg) begin
      s5_value_next = `BMX_FP32_QNAN;
    end else if (s4_inf_reg) begin
      s5_value_next = {s4_sign_reg, EXP_ONES, {FRAC_W{1'b0}}};
    end else if (s4_zero_reg) begin
      s5_value_next = {ACC_W{1'b0}};
    end else begin
      s5_value_next = {s4_sign_reg, rounded};
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      s5_valid_reg <= 1'b0;
    end else begin
      s5_valid_reg <= s4_valid_reg;
    end
  end

  always @(posedge clk) begin
    s5_tag_reg   <= s4_tag_reg;
    s5_value_reg <= s5_value_next;
  end

  assign out_valid = s5_valid_reg;
  assign out_tag = s5_tag_reg;
  assign out_value = s5_value_reg;
  assign busy = s1_valid_reg || s2_valid_reg || s3_valid_reg || s4_valid_reg || s5_valid_reg;

endmodule
