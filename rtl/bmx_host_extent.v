`include "bmx_defs.vh"

module bmx_host_extent #(
    parameter ADDEND_W = 18
) (
    input  wire                   clk,
    input  wire [`BMX_ADDR_W-1:0] base,
    input  wire [`BMX_ADDR_W-1:0] sum,
    input  wire [`BMX_ADDR_W-1:0] carry,
    input  wire [   ADDEND_W-1:0] addend,
    output wire                   over
);

  // the last byte is base + sum + carry + addend, and an operand ends past 2^48 when its
  // last byte lies at or above 2^48; the two halves of the final add run side by side, the
  // high half for both values of the low carry
  localparam TOTAL_W = `BMX_ADDR_W + 2;
  localparam LOW_W = TOTAL_W / 2;
  localparam HIGH_W = TOTAL_W - LOW_W;
  localparam LIMIT_BIT = `BMX_ADDR_W - LOW_W;

  wire [TOTAL_W-1:0] base_ext = {2'b00, base};
  wire [TOTAL_W-1:0] sum_ext = {2'b00, sum};
  wire [TOTAL_W-1:0] carry_ext = {2'b00, carry};
  wire [TOTAL_W-1:0] addend_ext = {{(TOTAL_W - ADDEND_W) {1'b0}}, addend};

  // four operands to two
  wire [TOTAL_W-1:0] first_sum = base_ext ^ sum_ext ^ carry_ext;
  wire [TOTAL_W-1:0] first_carry = ((base_ext & sum_ext) | (base_ext & carry_ext) |
                                    (sum_ext & carry_ext)) << 1;
  wire [TOTAL_W-1:0] second_sum = first_sum ^ first_carry ^ addend_ext;
  wire [TOTAL_W-1:0] second_carry = ((first_sum & first_carry) | (first_sum & addend_ext) |
                                     (first_carry & addend_ext)) << 1;

  // low half, carry out only
  wire low_carry = (second_sum[LOW_W-1:0] > ~second_carry[LOW_W-1:0]);

  // high half without the low carry; with it the total reaches the limit one below
  wire [HIGH_W:0] high_total = {1'b0, second_sum[TOTAL_W-1:LOW_W]} +
      {1'b0, second_carry[TOTAL_W-1:LOW_W]};
  wire high_upper = (high_total[HIGH_W:LIMIT_BIT] != {(HIGH_W - LIMIT_BIT + 1) {1'b0}});
  wire over_without = high_upper;
  wire over_with = high_upper || (&high_total[LIMIT_BIT-1:0]);

  reg over_reg;

  always @(posedge clk) begin
    over_reg <= low_carry ? over_with : over_without;
  end

  assign over = over_reg;

endmodule
