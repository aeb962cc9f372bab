`include "bmx_att_defs.vh"

module bmx_att_kv_align #(
    parameter EXPS = 1
) (
    input wire clk,
    input wire rst_n,

    // one read, with its block exponents
    input wire                                     in_valid,
    input wire [            `BMX_ATT_KV_FMT_W-1:0] in_fmt,
    input wire                                     in_zero,
    input wire [`BMX_ATT_SLICE*`BMX_ATT_SIG_W-1:0] in_codes,
    input wire [                       EXPS*8-1:0] in_block_exp,

    // two cycles later
    output wire [  `BMX_ATT_SLICE*`BMX_ATT_SIG_W-1:0] out_sig,
    output wire [            EXPS*`BMX_ATT_EXP_W-1:0] out_exp,
    output wire [`BMX_ATT_SLICE*`BMX_ATT_CLASS_W-1:0] out_class,
    output wire [                 `BMX_ATT_SLICE-1:0] out_zero,
    output wire [                 `BMX_ATT_SLICE-1:0] out_sign,

    output wire order_fault
);

  localparam ELEMENTS = `BMX_ATT_SLICE;
  localparam SIG_W = `BMX_ATT_SIG_W;
  localparam MAG_W = SIG_W - 1;
  localparam EXP_W = `BMX_ATT_EXP_W;
  localparam CLASS_W = `BMX_ATT_CLASS_W;
  localparam SHIFT_W = 4;
  localparam [SHIFT_W-1:0] SHIFT_MAX = MAG_W[SHIFT_W-1:0];
  localparam [1:0] FMT_E4M3 = `BMX_ATT_KV_E4M3;
  localparam [1:0] FMT_E5M2 = `BMX_ATT_KV_E5M2;

  // exponent bias of the format
  reg [EXP_W-1:0] bias;

  always @(*) begin
    case (in_fmt)
      FMT_E4M3: bias = 9'd7;
      FMT_E5M2: bias = 9'd15;
      default:  bias = 9'd127;
    endcase
  end

  // stage 1: decode, shift count
  reg                         s1_valid_reg;
  reg  [  ELEMENTS*MAG_W-1:0] s1_magnitude_reg;
  reg  [ELEMENTS*SHIFT_W-1:0] s1_shift_reg;
  reg  [        ELEMENTS-1:0] s1_sign_reg;
  reg  [ELEMENTS*CLASS_W-1:0] s1_class_reg;
  reg  [        ELEMENTS-1:0] s1_zero_reg;
  reg  [      EXPS*EXP_W-1:0] s1_exp_reg;

  reg  [  ELEMENTS*MAG_W-1:0] s1_magnitude_next;
  reg  [ELEMENTS*SHIFT_W-1:0] s1_shift_next;
  reg  [ELEMENTS*CLASS_W-1:0] s1_class_next;
  reg  [      EXPS*EXP_W-1:0] s1_exp_next;
  reg  [        ELEMENTS-1:0] fault;

  wire [        ELEMENTS-1:0] sign;
  wire [        ELEMENTS-1:0] zero;
  wire [      ELEMENTS*8-1:0] exponent;
  wire [  ELEMENTS*MAG_W-1:0] magnitude;
  wire [ELEMENTS*CLASS_W-1:0] element_class;

  genvar i;
  generate
    for (i = 0; i < ELEMENTS; i = i + 1) begin : g_element
      bmx_att_kv_decode u_decode (
          .code         (in_codes[SIG_W*i+:SIG_W]),
          .fmt          (in_fmt),
          .sign         (sign[i]),
          .zero         (zero[i]),
          .exponent     (exponent[8*i+:8]),
          .magnitude    (magnitude[MAG_W*i+:MAG_W]),
          .element_class(element_class[CLASS_W*i+:CLASS_W])
      );
    end
  endgenerate

  // a finite element never has an exponent above its block's, which the
  // checker watches through order_fault
  always @(*) begin : s1_logic
    integer k;
    reg [7:0] block;
    reg [8:0] distance;
    reg finite;
    for (k = 0; k < ELEMENTS; k = k + 1) begin
      block = in_block_exp[8*((EXPS==1)?0 : k)+:8];
      distance = {1'b0, block} - {1'b0, exponent[8*k+:8]};
      finite = (element_class[CLASS_W*k+:CLASS_W] == `BMX_ATT_CLASS_FINITE);
      fault[k] = in_valid && !in_zero && finite && !zero[k] && distance[8];

      if (distance[8]) begin
        s1_shift_next[SHIFT_W*k+:SHIFT_W] = {SHIFT_W{1'b0}};
      end else if (distance > {5'd0, SHIFT_MAX}) begin
        s1_shift_next[SHIFT_W*k+:SHIFT_W] = SHIFT_MAX;
      end else begin
        s1_shift_next[SHIFT_W*k+:SHIFT_W] = distance[SHIFT_W-1:0];
      end

      if (in_zero || !finite) begin
        s1_magnitude_next[MAG_W*k+:MAG_W] = {MAG_W{1'b0}};
      end else begin
        s1_magnitude_next[MAG_W*k+:MAG_W] = magnitude[MAG_W*k+:MAG_W];
      end
      s1_class_next[CLASS_W*k+:CLASS_W] = in_zero ? `BMX_ATT_CLASS_FINITE :
          element_class[CLASS_W*k+:CLASS_W];
    end
    for (k = 0; k < EXPS; k = k + 1) begin
      s1_exp_next[EXP_W*k+:EXP_W] = {1'b0, in_block_exp[8*k+:8]} - bias;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= in_valid;
    end
  end

  always @(posedge clk) begin
    if (in_valid) begin
      s1_magnitude_reg <= s1_magnitude_next;
      s1_shift_reg     <= s1_shift_next;
      s1_sign_reg      <= in_zero ? {ELEMENTS{1'b0}} : sign;
      s1_class_reg     <= s1_class_next;
      s1_zero_reg      <= in_zero ? {ELEMENTS{1'b1}} : zero;
      s1_exp_reg       <= s1_exp_next;
    end
  end

  // stage 2: align and apply the sign
  reg [  ELEMENTS*SIG_W-1:0] s2_sig_reg;
  reg [      EXPS*EXP_W-1:0] s2_exp_reg;
  reg [ELEMENTS*CLASS_W-1:0] s2_class_reg;
  reg [        ELEMENTS-1:0] s2_zero_reg;
  reg [        ELEMENTS-1:0] s2_sign_reg;
  reg [  ELEMENTS*SIG_W-1:0] s2_sig_next;

  always @(*) begin : s2_logic
    integer k;
    reg [MAG_W-1:0] aligned;
    for (k = 0; k < ELEMENTS; k = k + 1) begin
      aligned = s1_magnitude_reg[MAG_W*k+:MAG_W] >> s1_shift_reg[SHIFT_W*k+:SHIFT_W];
      s2_sig_next[SIG_W*k+:SIG_W] = s1_sign_reg[k] ? -{1'b0, aligned} : {1'b0, aligned};
    end
  end

  always @(posedge clk) begin
    if (s1_valid_reg) begin
      s2_sig_reg   <= s2_sig_next;
      s2_exp_reg   <= s1_exp_reg;
      s2_class_reg <= s1_class_reg;
      s2_zero_reg  <= s1_zero_reg;
      s2_sign_reg  <= s1_sign_reg;
    end
  end

  assign out_sig = s2_sig_reg;
  assign out_exp = s2_exp_reg;
  assign out_class = s2_class_reg;
  assign out_zero = s2_zero_reg;
  assign out_sign = s2_sign_reg;
  assign order_fault = |fault;

endmodule
