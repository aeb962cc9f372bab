`include "bmx_att_defs.vh"

module bmx_att_kv_decode (
    input wire [   `BMX_ATT_SIG_W-1:0] code,
    input wire [`BMX_ATT_KV_FMT_W-1:0] fmt,

    output reg                        sign,
    output reg                        zero,
    output reg [                 7:0] exponent,
    output reg [  `BMX_ATT_SIG_W-2:0] magnitude,
    output reg [`BMX_ATT_CLASS_W-1:0] element_class
);

  localparam MAG_W = `BMX_ATT_SIG_W - 1;
  localparam [1:0] FMT_E4M3 = `BMX_ATT_KV_E4M3;
  localparam [1:0] FMT_E5M2 = `BMX_ATT_KV_E5M2;

  // fields of each format, fp8 codes in the low byte
  wire [7:0] bf16_field = code[14:7];
  wire [6:0] bf16_frac = code[6:0];
  wire [3:0] e4m3_field = code[6:3];
  wire [2:0] e4m3_frac = code[2:0];
  wire [4:0] e5m2_field = code[6:2];
  wire [1:0] e5m2_frac = code[1:0];

  reg  [7:0] field;
  reg        special;
  reg        frac_zero;

  // magnitude is sig * 2^(14 - m), exponent is max(E, 1)
  always @(*) begin
    case (fmt)
      FMT_E4M3: begin
        sign      = code[7];
        field     = {4'd0, e4m3_field};
        frac_zero = (e4m3_frac == 3'd0);
        special   = (e4m3_field == 4'hF) && (e4m3_frac == 3'h7);
        magnitude = {(e4m3_field != 4'd0), e4m3_frac, {(MAG_W - 4) {1'b0}}};
      end
      FMT_E5M2: begin
        sign      = code[7];
        field     = {3'd0, e5m2_field};
        frac_zero = (e5m2_frac == 2'd0);
        special   = (e5m2_field == 5'h1F);
        magnitude = {(e5m2_field != 5'd0), e5m2_frac, {(MAG_W - 3) {1'b0}}};
      end
      default: begin
        sign      = code[15];
        field     = bf16_field;
        frac_zero = (bf16_frac == 7'd0);
        special   = (bf16_field == 8'hFF);
        magnitude = {(bf16_field != 8'd0), bf16_frac, {(MAG_W - 8) {1'b0}}};
      end
    endcase

    exponent = (field == 8'd0) ? 8'd1 : field;
    zero = (field == 8'd0) && frac_zero;

    // e4m3 has no infinity, its one special code is nan
    if (!special) begin
      element_class = `BMX_ATT_CLASS_FINITE;
    end else if (frac_zero && (fmt != FMT_E4M3)) begin
      element_class = sign ? `BMX_ATT_CLASS_NINF : `BMX_ATT_CLASS_PINF;
    end else begin
      element_class = `BMX_ATT_CLASS_NAN;
    end
  end

endmodule
