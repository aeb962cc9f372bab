`include "bmx_defs.vh"

module bmx_epi_c_convert (
    input wire clk,

    input wire [    `BMX_ACC_W-1:0] in_bits,
    input wire [`BMX_OUT_FMT_W-1:0] in_out_fmt,
    input wire                      in_to_fp,

    output wire [`BMX_ACC_W-1:0] out_value
);

  localparam W = `BMX_ACC_W;
  localparam EXP_W = `BMX_FP32_EXP_W;
  localparam FRAC_W = `BMX_FP32_FRAC_W;
  localparam LEAD_W = $clog2(W);
  localparam BYTE_W = 8;
  localparam HALF_W = 2 * BYTE_W;
  localparam E4M3_EXP_W = 4;
  localparam E4M3_MANT_W = 3;
  localparam [EXP_W-1:0] EXP_ZERO = 0;
  localparam [EXP_W-1:0] EXP_INT_TOP = 158;
  localparam [EXP_W-1:0] EXP_E4M3_OFFSET = 120;
  localparam [EXP_W-1:0] EXP_E4M3_SUB_MID = EXP_E4M3_OFFSET - 1;
  localparam [EXP_W-1:0] EXP_E4M3_SUB_LOW = EXP_E4M3_OFFSET - 2;
  localparam [E4M3_EXP_W-1:0] E4M3_ONES = {E4M3_EXP_W{1'b1}};
  localparam [LEAD_W-1:0] LEAD_MAX = {LEAD_W{1'b1}};

  // stage 1: integer magnitude, narrow float decode
  reg [W-1:0] s1_value_reg;
  reg s1_sign_reg;
  reg s1_int_to_fp_reg;

  wire in_int = (in_out_fmt == `BMX_OUT_INT32) || (in_out_fmt == `BMX_OUT_INT8);
  wire [W-1:0] in_int_value = (in_out_fmt == `BMX_OUT_INT8) ? {{(W - BYTE_W) {in_bits[BYTE_W-1]}}, in_bits[BYTE_W-1:0]} :
      in_bits;
  wire [W-1:0] in_magnitude = in_int_value[W-1] ? (~in_int_value + 1'b1) : in_int_value;

  // e4m3 subnormals are normalized here, because the code is only three bits
  wire e4m3_sign = in_bits[BYTE_W-1];
  wire [E4M3_EXP_W-1:0] e4m3_exp = in_bits[E4M3_MANT_W+:E4M3_EXP_W];
  wire [E4M3_MANT_W-1:0] e4m3_mant = in_bits[E4M3_MANT_W-1:0];
  reg [W-1:0] e4m3_value;

  always @(*) begin
    if ((e4m3_exp == E4M3_ONES) && (e4m3_mant == {E4M3_MANT_W{1'b1}})) begin
      e4m3_value = `BMX_FP32_QNAN;
    end else if (e4m3_exp != {E4M3_EXP_W{1'b0}}) begin
      e4m3_value = {
        e4m3_sign,
        EXP_E4M3_OFFSET + {{(EXP_W - E4M3_EXP_W) {1'b0}}, e4m3_exp},
        e4m3_mant,
        {(FRAC_W - E4M3_MANT_W) {1'b0}}
      };
    end else if (e4m3_mant[2]) begin
      e4m3_value = {e4m3_sign, EXP_E4M3_OFFSET, e4m3_mant[1:0], {(FRAC_W - 2) {1'b0}}};
    end else if (e4m3_mant[1]) begin
      e4m3_value = {e4m3_sign, EXP_E4M3_SUB_MID, e4m3_mant[0], {(FRAC_W - 1) {1'b0}}};
    end else if (e4m3_mant[0]) begin
      e4m3_value = {e4m3_sign, EXP_E4M3_SUB_LOW, {FRAC_W{1'b0}}};
    end else begin
      e4m3_value = {e4m3_sign, {(W - 1) {1'b0}}};
    end
  end

  always @(posedge clk) begin
    s1_sign_reg      <= in_int_value[W-1];
    s1_int_to_fp_reg <= in_int && in_to_fp;
    case (in_out_fmt)
      `BMX_OUT_BF16: s1_value_reg <= {in_bits[HALF_W-1:0], {(W - HALF_W) {1'b0}}};
      `BMX_OUT_E4M3: s1_value_reg <= e4m3_value;
      `BMX_OUT_INT32, `BMX_OUT_INT8: s1_value_reg <= in_to_fp ? in_magnitude : in_int_value;
      default: s1_value_reg <= in_bits;
    endcase
  end

  // stage 2: normalize
  reg [W-1:0] s2_value_reg;
  reg [EXP_W-1:0] s2_exp_reg;
  reg s2_sign_reg;
  reg s2_int_to_fp_reg;

  reg [LEAD_W-1:0] s1_lead;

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
  end

  // stage 3: round to fp32
  reg  [W-1:0] s3_value_reg;

  wire [W-1:0] s2_from_int;

  bmx_epi_int_round u_round (
      .value   (s2_value_reg),
      .exponent(s2_exp_reg),
      .sign    (s2_sign_reg),
      .number  (s2_from_int)
  );

  always @(posedge clk) begin
    s3_value_reg <= s2_int_to_fp_reg ? s2_from_int : s2_value_reg;
  end

  assign out_value = s3_value_reg;

endmodule
