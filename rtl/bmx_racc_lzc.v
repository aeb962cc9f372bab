module bmx_racc_lzc #(
    parameter WIDTH   = 64,
    parameter COUNT_W = 7
) (
    input  wire [  WIDTH-1:0] value,
    output reg  [COUNT_W-1:0] count,
    output wire               zero
);

  localparam BYTES = (WIDTH + 7) / 8;
  localparam PADDED = BYTES * 8;
  localparam BYTE_W = COUNT_W - 3;

  // pad on the right with ones, so an all-zero value counts exactly WIDTH
  wire [PADDED-1:0] padded;

  generate
    if (PADDED > WIDTH) begin : g_pad
      assign padded = {value, {(PADDED - WIDTH) {1'b1}}};
    end else begin : g_nopad
      assign padded = value;
    end
  endgenerate

  reg [BYTES-1:0] byte_zero;
  reg [      2:0] byte_count[0:BYTES-1];
  reg             found;

  // leading zeros inside each byte
  always @(*) begin : byte_zero_logic
    integer b;
    integer k;
    for (b = 0; b < BYTES; b = b + 1) begin
      byte_zero[b]  = ~|padded[PADDED-1-8*b-:8];
      byte_count[b] = 3'd7;
      for (k = 0; k < 8; k = k + 1) begin
        if (padded[PADDED-8-8*b+k]) begin
          byte_count[b] = 3'd7 - k[2:0];
        end
      end
    end
  end

  // first non-zero byte from the left
  always @(*) begin : count_logic
    integer b;
    count = {BYTES[BYTE_W-1:0], 3'd0};
    found = 1'b0;
    for (b = 0; b < BYTES; b = b + 1) begin
      if (!found && !byte_zero[b]) begin
        count = {b[BYTE_W-1:0], byte_count[b]};
        found = 1'b1;
      end
    end
  end

  assign zero = ~|value;

endmodule
