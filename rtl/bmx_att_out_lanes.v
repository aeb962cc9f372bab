`include "bmx_att_defs.vh"

module bmx_att_out_lanes (
    input wire clk,

    // accumulator words, captured when they arrive: one fp32 word in the
    // lower half, or the even and odd word of a bf16 beat
    input wire                     capture,
    input wire [2*`BMX_DATA_W-1:0] in_data,

    // row factor of the captured words, and whether their row is unseen
    input wire                  in_zero,
    input wire [`BMX_ACC_W-1:0] in_factor,

    // the beat, four cycles after the capture
    input  wire                   bf16,
    output wire [`BMX_DATA_W-1:0] beat
);

  localparam W = `BMX_ACC_W;
  localparam HALF_W = W / 2;
  localparam DATA_W = `BMX_DATA_W;
  localparam LANES = 2 * `BMX_ATT_ACC_LANES;
  localparam FIELD_W = `BMX_FP32_EXP_W;
  localparam FRAC_W = `BMX_FP32_FRAC_W;
  localparam [FIELD_W-1:0] EXP_ONES = {FIELD_W{1'b1}};

  // an unseen row is blanked, so that no word an earlier job left behind
  // reaches the output
  reg  [2*DATA_W-1:0] data_reg;
  wire [2*DATA_W-1:0] products;
  wire [  DATA_W-1:0] products_bf16;

  always @(posedge clk) begin
    if (capture) begin
      data_reg <= in_data;
    end
  end

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [W-1:0] product = products[W*lane+:W];
      wire product_nan = (product[W-2-:FIELD_W] == EXP_ONES) && (|product[FRAC_W-1:0]);
      wire round_up = product[HALF_W-1] && ((|product[HALF_W-2:0]) || product[HALF_W]);

      bmx_epi_fp_mul u_mul (
          .clk        (clk),
          .in_a       (in_zero ? {W{1'b0}} : data_reg[W*lane+:W]),
          .in_b       (in_factor),
          .out_product(products[W*lane+:W])
      );

      assign products_bf16[HALF_W*lane+:HALF_W] = product_nan ? `BMX_ATT_BF16_QNAN :
          (product[W-1:HALF_W] + {{(HALF_W - 1) {1'b0}}, round_up});
    end
  endgenerate

  assign beat = bf16 ? products_bf16 : products[DATA_W-1:0];

endmodule
