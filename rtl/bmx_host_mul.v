module bmx_host_mul #(
    parameter MULT_W  = 16,
    parameter MCAND_W = 32
) (
    input  wire                      clk,
    input  wire                      load,
    input  wire [        MULT_W-1:0] mult,
    input  wire [       MCAND_W-1:0] mcand,
    output wire [MULT_W+MCAND_W-1:0] sum,
    output wire [MULT_W+MCAND_W-1:0] carry
);

  // the partial products of the two halves of the multiplier are summed in two carry-save
  // chains side by side and merged by a 4:2 step, so the product leaves in carry-save form
  // one cycle after the load and holds no carry chain
  localparam PROD_W = MULT_W + MCAND_W;
  localparam LOW_W = MULT_W / 2;
  localparam HIGH_W = MULT_W - LOW_W;

  wire [PROD_W-1:0] mcand_ext = {{MULT_W{1'b0}}, mcand};
  wire [PROD_W-1:0] low_sum[0:LOW_W];
  wire [PROD_W-1:0] low_carry[0:LOW_W];
  wire [PROD_W-1:0] high_sum[0:HIGH_W];
  wire [PROD_W-1:0] high_carry[0:HIGH_W];

  assign low_sum[0]    = {PROD_W{1'b0}};
  assign low_carry[0]  = {PROD_W{1'b0}};
  assign high_sum[0]   = {PROD_W{1'b0}};
  assign high_carry[0] = {PROD_W{1'b0}};

  genvar b;
  generate
    for (b = 0; b < LOW_W; b = b + 1) begin : g_low
      wire [PROD_W-1:0] partial = mult[b] ? (mcand_ext << b) : {PROD_W{1'b0}};
      assign low_sum[b+1] = low_sum[b] ^ low_carry[b] ^ partial;
      assign low_carry[b+1] = ((low_sum[b] & low_carry[b]) | (low_sum[b] & partial) |
                               (low_carry[b] & partial)) << 1;
    end
    for (b = 0; b < HIGH_W; b = b + 1) begin : g_high
      wire [PROD_W-1:0] partial = mult[LOW_W+b] ? (mcand_ext << (LOW_W + b)) : {PROD_W{1'b0}};
      assign high_sum[b+1] = high_sum[b] ^ high_carry[b] ^ partial;
      assign high_carry[b+1] = ((high_sum[b] & high_carry[b]) | (high_sum[b] & partial) |
                                (high_carry[b] & partial)) << 1;
    end
  endgenerate

  // 4:2 merge
  wire [PROD_W-1:0] merge_sum = low_sum[LOW_W] ^ low_carry[LOW_W] ^ high_sum[HIGH_W];
  wire [PROD_W-1:0] merge_carry = ((low_sum[LOW_W] & low_carry[LOW_W]) |
                                   (low_sum[LOW_W] & high_sum[HIGH_W]) |
                                   (low_carry[LOW_W] & high_sum[HIGH_W])) << 1;
  wire [PROD_W-1:0] final_sum = merge_sum ^ merge_carry ^ high_carry[HIGH_W];
  wire [PROD_W-1:0] final_carry = ((merge_sum & merge_carry) | (merge_sum & high_carry[HIGH_W]) |
                                   (merge_carry & high_carry[HIGH_W])) << 1;

  reg [PROD_W-1:0] sum_reg;
  reg [PROD_W-1:0] carry_reg;

  always @(posedge clk) begin
    if (load) begin
      sum_reg   <= final_sum;
      carry_reg <= final_carry;
    end
  end

  assign sum   = sum_reg;
  assign carry = carry_reg;

endmodule
