`include "bmx_defs.vh"

module bmx_epi_fp_mul (
    input wire clk,

    input wire [`BMX_ACC_W-1:0] in_a,
    input wire [`BMX_ACC_W-1:0] in_b,

    output wire [`BMX_ACC_W-1:0] out_product
);

  localparam W = `BMX_ACC_W;
  localparam FRAC_W = 23;
  localparam SIG_W = 24;
  localparam HALF_W = 12;
  localparam PART_W = SIG_W + HALF_W;
  localparam PROD_W = 2 * SIG_W;
  localparam EXP_W = 10;
  localparam [7:0] EXP_ONES = 8'hFF;
  localparam [EXP_W-1:0] EXP_OFFSET = 10'd126;
  localparam [EXP_W-1:0] EXP_TOP = 10'd254;

  // stage 1: classify, exponent sum, partial products
  reg               s1_sign_reg;
  reg               s1_nan_reg;
  reg               s1_inf_reg;
  reg  [ EXP_W-1:0] s1_exp_reg;
  reg  [PART_W-1:0] s1_low_reg;
  reg  [PART_W-1:0] s1_high_reg;

  wire [       7:0] a_exp = in_a[W-2-:8];
  wire [       7:0] b_exp = in_b[W-2-:8];
  wire              a_nan = (a_exp == EXP_ONES) && (|in_a[FRAC_W-1:0]);
  wire              b_nan = (b_exp == EXP_ONES) && (|in_b[FRAC_W-1:0]);
  wire              a_inf = (a_exp == EXP_ONES) && !(|in_a[FRAC_W-1:0]);
  wire              b_inf = (b_exp == EXP_ONES) && !(|in_b[FRAC_W-1:0]);
  wire              a_zero = (in_a[W-2:0] == {(W - 1) {1'b0}});
  wire              b_zero = (in_b[W-2:0] == {(W - 1) {1'b0}});
  wire [ SIG_W-1:0] a_sig = {(a_exp != 8'd0), in_a[FRAC_W-1:0]};
  wire [ SIG_W-1:0] b_sig = {(b_exp != 8'd0), in_b[FRAC_W-1:0]};
  wire [       7:0] a_exp_eff = (a_exp == 8'd0) ? 8'd1 : a_exp;
  wire [       7:0] b_exp_eff = (b_exp == 8'd0) ? 8'd1 : b_exp;

  always @(posedge clk) begin
    s1_sign_reg <= in_a[W-1] ^ in_b[W-1];
    s1_nan_reg  <= a_nan || b_nan || (a_inf && b_zero) || (b_inf && a_zero);
    s1_inf_reg  <= a_inf || b_inf;
    s1_exp_reg  <= {2'd0, a_exp_eff} + {2'd0, b_exp_eff};
    s1_low_reg  <= a_sig * b_sig[HALF_W-1:0];
    s1_high_reg <= a_sig * b_sig[SIG_W-1:HALF_W];
  end

  // stage 2: product
  reg              s2_sign_reg;
  reg              s2_nan_reg;
  reg              s2_inf_reg;
  reg [ EXP_W-1:0] s2_exp_reg;
  reg [PROD_W-1:0] s2_product_reg;

  always @(posedge clk) begin
    s2_sign_reg    <= s1_sign_reg;
    s2_nan_reg     <= s1_nan_reg;
    s2_inf_reg     <= s1_inf_reg;
    s2_exp_reg     <= s1_exp_reg - EXP_OFFSET;
    s2_product_reg <= {{HALF_W{1'b0}}, s1_low_reg} + {s1_high_reg, {HALF_W{1'b0}}};
  end

  // stage 3: normalize so that bit 47 is the leading one
  reg              s3_sign_reg;
  reg              s3_nan_reg;
  reg              s3_inf_reg;
  reg              s3_zero_reg;
  reg              s3_over_reg;
  reg [ EXP_W-1:0] s3_exp_reg;
  reg [ EXP_W-1:0] s3_shift_reg;
  reg [PROD_W-1:0] s3_norm_reg;

  reg [       5:0] s2_lead;

  always @(*) begin : s2_lead_logic
    integer b;
    s2_lead = 6'd0;
    for (b = 0; b < PROD_W; b = b + 1) begin
      if (s2_product_reg[b]) begin
        s2_lead = 6'd47 - b[5:0];
      end
    end
  end

  // biased result exponent, signed
  wire [EXP_W-1:0] s2_exp = s2_exp_reg - {4'd0, s2_lead};
  wire s2_subnormal = s2_exp[EXP_W-1] || (s2_exp == {EXP_W{1'b0}});

  always @(posedge clk) begin
    s3_sign_reg  <= s2_sign_reg;
    s3_nan_reg   <= s2_nan_reg;
    s3_inf_reg   <= s2_inf_reg;
    s3_zero_reg  <= (s2_product_reg == {PROD_W{1'b0}});
    s3_over_reg  <= !s2_exp[EXP_W-1] && (s2_exp > EXP_TOP);
    s3_exp_reg   <= s2_subnormal ? {EXP_W{1'b0}} : s2_exp;
    s3_shift_reg <= s2_subnormal ? (10'd1 - s2_exp) : {EXP_W{1'b0}};
    s3_norm_reg  <= s2_product_reg << s2_lead;
  end

  // stage 4: denormalize, round to nearest even, pack
  reg [W-1:0] s4_value_reg;

  wire [5:0] s3_shift = (s3_shift_reg > 10'd48) ? 6'd48 : s3_shift_reg[5:0];
  wire [PROD_W-1:0] s3_shifted = s3_norm_reg >> s3_shift;
  wire [PROD_W-1:0] s3_lost = s3_norm_reg & ~({PROD_W{1'b1}} << s3_shift);
  wire [SIG_W-1:0] s3_mant = s3_shifted[PROD_W-1-:SIG_W];
  wire s3_guard = s3_shifted[FRAC_W];
  wire s3_sticky = (|s3_shifted[FRAC_W-1:0]) || (|s3_lost);
  wire s3_up = s3_guard && (s3_sticky || s3_mant[0]);
  wire [7:0] s3_exp_field = (s3_exp_reg == {EXP_W{1'b0}}) ? 8'd0 : (s3_exp_reg[7:0] - 8'd1);

  // the hidden bit carries into the exponent field, and so does a rounding carry
  wire [W-2:0] s3_packed = {s3_exp_field, {FRAC_W{1'b0}}} + {7'd0, s3_mant} + {30'd0, s3_up};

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
