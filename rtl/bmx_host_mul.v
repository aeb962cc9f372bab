module bmx_host_mul #(
    parameter MULT_W  = 16,
    parameter MCAND_W = 32
) (
    input  wire                      clk,
    input  wire                      load,
    input  wire                      step,
    input  wire [        MULT_W-1:0] mult,
    input  wire [       MCAND_W-1:0] mcand,
    output wire [MULT_W+MCAND_W-1:0] sum,
    output wire [MULT_W+MCAND_W-1:0] carry
);

  // the multiplier is taken in two digits, most significant first, and the partial products
  // stay in carry-save form so that a step holds no carry chain; the first digit is taken
  // in the load cycle
  localparam PROD_W = MULT_W + MCAND_W;
  localparam DIGIT_W = MULT_W / 2;

  reg [MULT_W-1:0] mult_reg;
  reg [PROD_W-1:0] mcand_reg;
  reg [PROD_W-1:0] sum_reg;
  reg [PROD_W-1:0] carry_reg;

  wire [MULT_W-1:0] mult_now = load ? mult : mult_reg;
  wire [PROD_W-1:0] mcand_now = load ? {{MULT_W{1'b0}}, mcand} : mcand_reg;
  wire [DIGIT_W-1:0] digit = mult_now[MULT_W-1-:DIGIT_W];
  wire [PROD_W-1:0] chain_sum[0:DIGIT_W];
  wire [PROD_W-1:0] chain_carry[0:DIGIT_W];

  assign chain_sum[0]   = load ? {PROD_W{1'b0}} : (sum_reg << DIGIT_W);
  assign chain_carry[0] = load ? {PROD_W{1'b0}} : (carry_reg << DIGIT_W);

  // carry-save chain over the digit bits
  genvar b;
  generate
    for (b = 0; b < DIGIT_W; b = b + 1) begin : g_bit
      wire [PROD_W-1:0] partial = digit[b] ? (mcand_now << b) : {PROD_W{1'b0}};
      assign chain_sum[b+1] = chain_sum[b] ^ chain_carry[b] ^ partial;
      assign chain_carry[b+1] = ((chain_sum[b] & chain_carry[b]) |
                                 (chain_sum[b] & partial) |
                                 (chain_carry[b] & partial)) << 1;
    end
  endgenerate

  always @(posedge clk) begin
    if (load || step) begin
      mult_reg  <= mult_now << DIGIT_W;
      mcand_reg <= mcand_now;
      sum_reg   <= chain_sum[DIGIT_W];
      carry_reg <= chain_carry[DIGIT_W];
    end
  end

  assign sum   = sum_reg;
  assign carry = carry_reg;

endmodule
