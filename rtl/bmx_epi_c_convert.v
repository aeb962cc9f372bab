`include "bmx_defs.vh"

module bmx_epi_c_convert (
    input wire clk,

    input wire [    `BMX_ACC_W-1:0] in_bits,
    input wire [`BMX_OUT_FMT_W-1:0] in_out_fmt,
    input wire                      in_to_fp,

    output wire [`BMX_ACC_W-1:0] out_value
);

  localparam W = `BMX_ACC_W;
  localparam FRAC_W = 23;
  localparam [7:0] EXP_INT_TOP = 8'd158;
  localparam [7:0] EXP_E4M3_OFFSET = 8'd120;
  localparam [3:0] E4M3_ONES = 4'hF;

  // stage 1: integer magnitude, narrow float decode
  reg [W-1:0] s1_value_reg;
  reg s1_sign_reg;
  reg s1_int_to_fp_reg;

  wire in_int = (in_out_fmt == `BMX_OUT_INT32) || (in_out_fmt == `BMX_OUT_INT8);
  wire [W-1:0] in_int_value = (in_out_fmt == `BMX_OUT_INT8) ? {{(W - 8) {in_bits[7]}}, in_bits[7:0]} :
      in_bits;
  wire [W-1:0] in_magnitude = in_int_value[W-1] ? (~in_int_value + 1'b1) : in_int_value;

  // e4m3 subnormals are normalized here, because the code is only three bits
  wire [3:0] e4m3_exp = in_bits[6:3];
  wire [2:0] e4m3_mant = in_bits[2:0];
  reg [W-1:0] e4m3_value;

  always @(*) begin
    if ((e4m3_exp == E4M3_ONES) && (e4m3_mant == 3'b111)) begin
      e4m3_value = `BMX_FP32_QNAN;
    end else if (e4m3_exp != 4'd0) begin
      e4m3_value = {in_bits[7], EXP_E4M3_OFFSET + {4'd0, e4m3_exp}, e4m3_mant, 20'd0};
    end else if (e4m3_mant[2]) begin
      e4m3_value = {in_bits[7], 8'd120, e4m3_mant[1:0], 21'd0};
    end else if (e4m3_mant[1]) begin
      e4m3_value = {in_bits[7], 8'd119, e4m3_mant[0], 22'd0};
    end else if (e4m3_mant[0]) begin
      e4m3_value = {in_bits[7], 8'd118, 23'd0};
    end else begin
      e4m3_value = {in_bits[7], 31'd0};
    end
  end

  always @(posedge clk) begin
    s1_sign_reg      <= in_int_value[W-1];
    s1_int_to_fp_reg <= in_int && in_to_fp;
    case (in_out_fmt)
      `BMX_OUT_BF16: s1_value_reg <= {in_bits[15:0], 16'd0};
      `BMX_OUT_E4M3: s1_value_reg <= e4m3_value;
      `BMX_OUT_INT32, `BMX_OUT_INT8: s1_value_reg <= in_to_fp ? in_magnitude : in_int_value;
      default: s1_value_reg <= in_bits;
    endcase
  end

  // stage 2: normalize
  reg [W-1:0] s2_value_reg;
  reg [7:0] s2_exp_reg;
  reg s2_sign_reg;
  reg s2_int_to_fp_reg;

  reg [4:0] s1_lead;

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
  end

  // stage 3: round to fp32
  reg  [     W-1:0] s3_value_reg;

  wire              s2_round = s2_value_reg[7] && ((|s2_value_reg[6:0]) || s2_value_reg[8]);
  wire [      24:0] s2_mant = {1'b0, s2_value_reg[31:8]} + {24'd0, s2_round};
  wire [       7:0] s2_exp = s2_exp_reg + {7'd0, s2_mant[24]};
  wire [FRAC_W-1:0] s2_frac = s2_mant[24] ? s2_mant[23:1] : s2_mant[22:0];
  wire [     W-1:0] s2_from_int = (s2_exp_reg == 8'd0) ? {W{1'b0}} : {s2_sign_reg, s2_exp, s2_frac};

  always @(posedge clk) begin
    s3_value_reg <= s2_int_to_fp_reg ? s2_from_int : s2_value_reg;
  end

  assign out_value = s3_value_reg;

endmodule
