`include "bmx_att_defs.vh"

module bmx_att_kv_beat_exp (
    input  wire [      `BMX_DATA_W-1:0] data,
    input  wire [`BMX_ATT_KV_FMT_W-1:0] fmt,
    output reg  [      `BMX_DATA_W-1:0] exponents
);

  localparam BYTES = `BMX_DATA_W / 8;
  localparam HALVES = `BMX_DATA_W / 16;
  localparam [1:0] FMT_E4M3 = `BMX_ATT_KV_E4M3;
  localparam [1:0] FMT_E5M2 = `BMX_ATT_KV_E5M2;

  // effective exponent of a finite element, 1 for any other, which is also
  // the value a block takes when it has no finite nonzero element
  function [7:0] effective;
    input [14:0] code;
    input [1:0] format;
    reg [7:0] field;
    reg finite;
    begin
      case (format)
        FMT_E4M3: begin
          field  = {4'd0, code[6:3]};
          finite = (code[6:0] != 7'h7F);
        end
        FMT_E5M2: begin
          field  = {3'd0, code[6:2]};
          finite = (code[6:2] != 5'h1F);
        end
        default: begin
          field  = code[14:7];
          finite = (code[14:7] != 8'hFF);
        end
      endcase
      effective = (finite && (field != 8'd0)) ? field : 8'd1;
    end
  endfunction

  // byte j holds the exponent of fp8 element j, or of bf16 element j for the
  // low half of the word
  always @(*) begin : exponents_logic
    integer j;
    for (j = 0; j < BYTES; j = j + 1) begin
      if ((fmt == FMT_E4M3) || (fmt == FMT_E5M2)) begin
        exponents[8*j+:8] = effective({7'd0, data[8*j+:8]}, fmt);
      end else if (j < HALVES) begin
        exponents[8*j+:8] = effective(data[16*j+:15], fmt);
      end else begin
        exponents[8*j+:8] = 8'd1;
      end
    end
  end

endmodule
