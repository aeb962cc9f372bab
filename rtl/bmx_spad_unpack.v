`include "bmx_defs.vh"

module bmx_spad_unpack (
    input  wire [`BMX_DATA_W-1:0] word,
    input  wire                   mx,
    input  wire                   nibble_half,
    input  wire [ `BMX_GROUP-1:0] mask,
    output reg  [`BMX_DATA_W-1:0] codes
);

  localparam ELEMENTS = `BMX_GROUP;
  localparam HALF_W = `BMX_DATA_W / 2;
  localparam CODE_W = `BMX_CODE_W;
  localparam NIBBLE_W = `BMX_CODE_W / 2;

  wire [HALF_W-1:0] nibbles = nibble_half ? word[`BMX_DATA_W-1:HALF_W] : word[HALF_W-1:0];

  // element e is byte e, or nibble e of the selected half, low nibble first
  always @* begin : codes_logic
    integer e;
    for (e = 0; e < ELEMENTS; e = e + 1) begin
      if (!mask[e]) begin
        codes[CODE_W*e+:CODE_W] = {CODE_W{1'b0}};
      end else if (mx) begin
        codes[CODE_W*e+:CODE_W] = {{(CODE_W - NIBBLE_W) {1'b0}}, nibbles[NIBBLE_W*e+:NIBBLE_W]};
      end else begin
        codes[CODE_W*e+:CODE_W] = word[CODE_W*e+:CODE_W];
      end
    end
  end

endmodule
