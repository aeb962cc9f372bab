`include "bmx_defs.vh"

module bmx_racc_fp_add #(
    parameter TAG_W = 8
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  flush,
    input  wire                  in_valid,
    input  wire [     TAG_W-1:0] in_tag,
    input  wire                  in_int,
    input  wire [`BMX_ACC_W-1:0] in_a,
    input  wire [`BMX_ACC_W-1:0] in_b,
    output wire                  out_valid,
    output wire [     TAG_W-1:0] out_tag,
    output wire [`BMX_ACC_W-1:0] out_sum,
    output wire                  busy
);

  localparam ACC_W = `BMX_ACC_W;
  localparam FRAC_W = 23;
  localparam SIG_W = 24;
  localparam EXT_W = SIG_W + 3;
  localparam SUM_W = EXT_W + 1;
  localparam EXP_FIELD_W = 8;
  localparam EXP_W = EXP_FIELD_W + 1;
  localparam DIFF_W = 5;
  localparam LZ_W = 6;
  localparam [EXP_FIELD_W-1:0] EXP_ONES = {EXP_FIELD_W{1'b1}};
  localparam [EXP_FIELD_W-1:0] EXP_ZERO = 0;
  localparam [EXP_FIELD_W-1:0] EXP_SUBNORMAL = 1;
  localparam [EXP_FIELD_W-1:0] EXP_LIMIT = 32;
  localparam [EXP_W-1:0] EXP_MAX = 255;
  localparam [EXP_W-1:0] DIFF_MAX = (1 << DIFF_W) - 1;

  // stage 1: classify, order by magnitude, exponent difference
  reg s1_valid_reg;
  reg [TAG_W-1:0] s1_tag_reg;
  reg s1_int_reg;
  reg [ACC_W-1:0] s1_int_sum_reg;
  reg s1_sign_reg;
  reg s1_zero_sign_reg;
  reg s1_subtract_reg;
  reg [EXP_FIELD_W-1:0] s1_exp_reg;
  reg [SIG_W-1:0] s1_big_reg;
  reg [SIG_W-1:0] s1_small_reg;
  reg [DIFF_W-1:0] s1_diff_reg;
  reg s1_nan_reg;
  reg s1_inf_reg;
  reg s1_inf_sign_reg;

  wire [EXP_FIELD_W-1:0] a_exp = in_a[ACC_W-2-:EXP_FIELD_W];
  wire [EXP_FIELD_W-1:0] b_exp = in_b[ACC_W-2-:EXP_FIELD_W];
  wire a_sign = in_a[ACC_W-1];
  wire b_sign = in_b[ACC_W-1];
  wire a_special = (a_exp == EXP_ONES);
  wire b_special = (b_exp == EXP_ONES);
  wire a_nan = a_special && (|in_a[FRAC_W-1:0]);
  wire b_nan = b_special && (|in_b[FRAC_W-1:0]);
  wire a_inf = a_special && !(|in_a[FRAC_W-1:0]);
  wire b_inf = b_special && !(|in_b[FRAC_W-1:0]);

  // subnormals take exponent 1 with no hidden bit
  wire [EXP_FIELD_W-1:0] a_exp_eff = (a_exp == EXP_ZERO) ? EXP_SUBNORMAL : a_exp;
  wire [EXP_FIELD_W-1:0] b_exp_eff = (b_exp == EXP_ZERO) ? EXP_SUBNORMAL : b_exp;
  wire [SIG_W-1:0] a_sig = {(a_exp != EXP_ZERO), in_a[FRAC_W-1:0]};
  wire [SIG_W-1:0] b_sig = {(b_exp != EXP_ZERO), in_b[FRAC_W-1:0]};

  wire a_larger = (in_a[ACC_W-2:0] >= in_b[ACC_W-2:0]);
  wire [EXP_W-1:0] a_minus_b = {1'b0, a_exp_eff} - {1'b0, b_exp_eff};
  wire [EXP_W-1:0] b_minus_a = {1'b0, b_exp_eff} - {1'b0, a_exp_eff};
  wire [EXP_W-1:0] exp_diff = a_larger ? a_minus_b : b_minus_a;
  wire [DIFF_W-1:0] diff_clamped = (exp_diff > DIFF_MAX) ? DIFF_MAX[DIFF_W-1:0] : exp_diff[DIFF_W-1:0];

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
    s1_int_sum_reg   <= in_a + in_b;
    s1_sign_reg      <= a_larger ? a_sign : b_sign;
    s1_zero_sign_reg <= a_sign && b_sign;
    s1_subtract_reg  <= a_sign ^ b_sign;
    s1_exp_reg       <= a_larger ? a_exp_eff : b_exp_eff;
    s1_big_reg       <= a_larger ? a_sig : b_sig;
    s1_small_reg     <= a_larger ? b_sig : a_sig;
    s1_diff_reg      <= diff_clamped;
    s1_nan_reg       <= a_nan || b_nan || (a_inf && b_inf && (a_sign != b_sign));
    s1_inf_reg       <= a_inf || b_inf;
    s1_inf_sign_reg  <= a_inf ? a_sign : b_sign;
  end

  // stage 2: align the smaller operand, keeping guard, round and sticky
  reg                    s2_valid_reg;
  reg  [      TAG_W-1:0] s2_tag_reg;
  reg                    s2_int_reg;
  reg  [      ACC_W-1:0] s2_int_sum_reg;
  reg                    s2_sign_reg;
  reg                    s2_zero_sign_reg;
  reg                    s2_subtract_reg;
  reg  [EXP_FIELD_W-1:0] s2_exp_reg;
  reg  [      EXT_W-1:0] s2_big_reg;
  reg  [      EXT_W-1:0] s2_small_reg;
  reg                    s2_nan_reg;
  reg                    s2_inf_reg;
  reg                    s2_inf_sign_reg;

  wire [   EXT_W+31-1:0] small_wide = {s1_small_reg, 3'b000, 31'd0} >> s1_diff_reg;
  wire                   small_sticky = |small_wide[30:0];
  wire [      EXT_W-1:0] small_aligned = {small_wide[EXT_W+30:32], small_wide[31] | small_sticky};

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
    s2_int_sum_reg   <= s1_int_sum_reg;
    s2_sign_reg      <= s1_sign_reg;
    s2_zero_sign_reg <= s1_zero_sign_reg;
    s2_subtract_reg  <= s1_subtract_reg;
    s2_exp_reg       <= s1_exp_reg;
    s2_big_reg       <= {s1_big_reg, 3'b000};
    s2_small_reg     <= small_aligned;
    s2_nan_reg       <= s1_nan_reg;
    s2_inf_reg       <= s1_inf_reg;
    s2_inf_sign_reg  <= s1_inf_sign_reg;
  end

  // stage 3: add or subtract magnitudes, never negative
  reg s3_valid_reg;
  reg [TAG_W-1:0] s3_tag_reg;
  reg s3_int_reg;
  reg [ACC_W-1:0] s3_int_sum_reg;
  reg s3_sign_reg;
  reg s3_zero_sign_reg;
  reg [EXP_FIELD_W-1:0] s3_exp_reg;
  reg [SUM_W-1:0] s3_sum_reg;
  reg s3_nan_reg;
  reg s3_inf_reg;
  reg s3_inf_sign_reg;

  wire [SUM_W-1:0] big_ext = {1'b0, s2_big_reg};
  wire [SUM_W-1:0] small_ext = {1'b0, s2_small_reg};
  wire [SUM_W-1:0] s3_sum_next = s2_subtract_reg ? (big_ext - small_ext) : (big_ext + small_ext);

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
    s3_int_sum_reg   <= s2_int_sum_reg;
    s3_sign_reg      <= s2_sign_reg;
    s3_zero_sign_reg <= s2_zero_sign_reg;
    s3_exp_reg       <= s2_exp_reg;
    s3_sum_reg       <= s3_sum_next;
    s3_nan_reg       <= s2_nan_reg;
    s3_inf_reg       <= s2_inf_reg;
    s3_inf_sign_reg  <= s2_inf_sign_reg;
  end

  // stage 4: normalization amount, held at exponent 1 for subnormal results
  reg              s4_valid_reg;
  reg  [TAG_W-1:0] s4_tag_reg;
  reg              s4_int_reg;
  reg  [ACC_W-1:0] s4_int_sum_reg;
  reg              s4_sign_reg;
  reg              s4_zero_sign_reg;
  reg  [SUM_W-1:0] s4_sum_reg;
  reg              s4_carry_reg;
  reg  [ LZ_W-1:0] s4_shift_reg;
  reg  [EXP_W-1:0] s4_exp_reg;
  reg              s4_zero_reg;
  reg              s4_nan_reg;
  reg              s4_inf_reg;
  reg              s4_inf_sign_reg;

  wire [ LZ_W-1:0] lz;
  wire             low_zero;

  bmx_racc_lzc #(
      .WIDTH  (EXT_W),
      .COUNT_W(LZ_W)
  ) u_lzc (
      .value(s3_sum_reg[EXT_W-1:0]),
      .count(lz),
      .zero (low_zero)
  );


  wire             carry = s3_sum_reg[SUM_W-1];
  wire             sum_zero = low_zero && !carry;
  wire [ LZ_W-1:0] shift_limit = s3_exp_reg[LZ_W-1:0] - 1'b1;
  wire             limit_small = (s3_exp_reg < EXP_LIMIT);
  wire             use_limit = limit_small && (lz > shift_limit);
  wire [ LZ_W-1:0] left_shift = use_limit ? shift_limit : lz;
  wire [EXP_W-1:0] exp_up = {1'b0, s3_exp_reg} + 1'b1;
  wire [EXP_W-1:0] exp_down = {1'b0, s3_exp_reg} - {{(EXP_W - LZ_W) {1'b0}}, left_shift};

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
    s4_int_sum_reg   <= s3_int_sum_reg;
    s4_sign_reg      <= s3_sign_reg;
    s4_zero_sign_reg <= s3_zero_sign_reg;
    s4_sum_reg       <= s3_sum_reg;
    s4_carry_reg     <= carry;
    s4_shift_reg     <= left_shift;
    s4_exp_reg       <= carry ? exp_up : exp_down;
    s4_zero_reg      <= sum_zero;
    s4_nan_reg       <= s3_nan_reg;
    s4_inf_reg       <= s3_inf_reg;
    s4_inf_sign_reg  <= s3_inf_sign_reg;
  end

  // stage 5: normalize
  reg              s5_valid_reg;
  reg  [TAG_W-1:0] s5_tag_reg;
  reg              s5_int_reg;
  reg  [ACC_W-1:0] s5_int_sum_reg;
  reg              s5_sign_reg;
  reg              s5_zero_sign_reg;
  reg  [EXT_W-1:0] s5_norm_reg;
  reg  [EXP_W-1:0] s5_exp_reg;
  reg              s5_zero_reg;
  reg              s5_nan_reg;
  reg              s5_inf_reg;
  reg              s5_inf_sign_reg;

  wire [EXT_W-1:0] carried = {s4_sum_reg[SUM_W-1:2], s4_sum_reg[1] | s4_sum_reg[0]};
  wire [EXT_W-1:0] shifted = s4_sum_reg[EXT_W-1:0] << s4_shift_reg;
  wire [EXT_W-1:0] s5_norm_next = s4_carry_reg ? carried : shifted;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      s5_valid_reg <= 1'b0;
    end else begin
      s5_valid_reg <= s4_valid_reg;
    end
  end

  always @(posedge clk) begin
    s5_tag_reg       <= s4_tag_reg;
    s5_int_reg       <= s4_int_reg;
    s5_int_sum_reg   <= s4_int_sum_reg;
    s5_sign_reg      <= s4_sign_reg;
    s5_zero_sign_reg <= s4_zero_sign_reg;
    s5_norm_reg      <= s5_norm_next;
    s5_exp_reg       <= s4_exp_reg;
    s5_zero_reg      <= s4_zero_reg;
    s5_nan_reg       <= s4_nan_reg;
    s5_inf_reg       <= s4_inf_reg;
    s5_inf_sign_reg  <= s4_inf_sign_reg;
  end

  // stage 6: round bit and packed fields
  reg                    s6_valid_reg;
  reg  [      TAG_W-1:0] s6_tag_reg;
  reg                    s6_int_reg;
  reg  [      ACC_W-1:0] s6_int_sum_reg;
  reg                    s6_sign_reg;
  reg                    s6_zero_sign_reg;
  reg  [      ACC_W-2:0] s6_packed_reg;
  reg                    s6_round_reg;
  reg                    s6_overflow_reg;
  reg                    s6_zero_reg;
  reg                    s6_nan_reg;
  reg                    s6_inf_reg;
  reg                    s6_inf_sign_reg;

  // a result without the hidden bit is subnormal and takes exponent field 0
  wire                   hidden = s5_norm_reg[EXT_W-1];
  wire [EXP_FIELD_W-1:0] exp_field = hidden ? s5_exp_reg[EXP_FIELD_W-1:0] : EXP_ZERO;
  wire                   guard = s5_norm_reg[2];
  wire                   sticky = s5_norm_reg[1] || s5_norm_reg[0];
  wire                   lsb = s5_norm_reg[3];

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      s6_valid_reg <= 1'b0;
    end else begin
      s6_valid_reg <= s5_valid_reg;
    end
  end

  always @(posedge clk) begin
    s6_tag_reg       <= s5_tag_reg;
    s6_int_reg       <= s5_int_reg;
    s6_int_sum_reg   <= s5_int_sum_reg;
    s6_sign_reg      <= s5_sign_reg;
    s6_zero_sign_reg <= s5_zero_sign_reg;
    s6_packed_reg    <= {exp_field, s5_norm_reg[EXT_W-2:3]};
    s6_round_reg     <= guard && (sticky || lsb);
    s6_overflow_reg  <= (s5_exp_reg >= EXP_MAX);
    s6_zero_reg      <= s5_zero_reg;
    s6_nan_reg       <= s5_nan_reg;
    s6_inf_reg       <= s5_inf_reg;
    s6_inf_sign_reg  <= s5_inf_sign_reg;
  end

  // stage 7: round and select
  reg              s7_valid_reg;
  reg  [TAG_W-1:0] s7_tag_reg;
  reg  [ACC_W-1:0] s7_sum_reg;
  reg  [ACC_W-1:0] s7_sum_next;

  wire [ACC_W-2:0] rounded = s6_packed_reg + {{(ACC_W - 2) {1'b0}}, s6_round_reg};

  always @(*) begin
    if (s6_int_reg) begin
      s7_sum_next = s6_int_sum_reg;
    end else if (s6_nan_reg) begin
      s7_sum_next = `BMX_FP32_QNAN;
    end else if (s6_inf_reg) begin
      s7_sum_next = {s6_inf_sign_reg, EXP_ONES, {FRAC_W{1'b0}}};
    end else if (s6_zero_reg) begin
      s7_sum_next = {s6_zero_sign_reg, {(ACC_W - 1) {1'b0}}};
    end else if (s6_overflow_reg) begin
      s7_sum_next = {s6_sign_reg, EXP_ONES, {FRAC_W{1'b0}}};
    end else begin
      s7_sum_next = {s6_sign_reg, rounded};
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      s7_valid_reg <= 1'b0;
    end else begin
      s7_valid_reg <= s6_valid_reg;
    end
  end

  always @(posedge clk) begin
    s7_tag_reg <= s6_tag_reg;
    s7_sum_reg <= s7_sum_next;
  end

  assign out_valid = s7_valid_reg;
  assign out_tag = s7_tag_reg;
  assign out_sum = s7_sum_reg;
  assign busy = s1_valid_reg || s2_valid_reg || s3_valid_reg || s4_valid_reg || s5_valid_reg ||
      s6_valid_reg || s7_valid_reg;

endmodule
