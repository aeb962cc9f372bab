`include "bmx_att_defs.vh"

module bmx_att_out_lanes (
    input wire clk,

    // accumulator word, captured when it arrives
    input wire                   capture,
    input wire [`BMX_DATA_W-1:0] in_data,

    // row factor of the captured word, and whether its row is unseen
    input wire                  in_zero,
    input wire [`BMX_ACC_W-1:0] in_factor,

    // products four cycles after the capture: an even bf16 word is kept for
    // the next one, which completes the beat
    input  wire                   bf16,
    input  wire                   keep_half,
    output wire [`BMX_DATA_W-1:0] beat
);

  localparam W = `BMX_ACC_W;
  localparam HALF_W = W / 2;
  localparam DATA_W = `BMX_DATA_W;
  localparam LANES = `BMX_ATT_ACC_LANES;
  localparam FIELD_W = `BMX_FP32_EXP_W;
  localparam FRAC_W = `BMX_FP32_FRAC_W;
  localparam [FIELD_W-1:0] EXP_ONES = {FIELD_W{1'b1}};

  // an unseen row is blanked, so that no word an earlier job left behind
  // reaches the output
  reg  [  DATA_W-1:0] data_reg;
  wire [  DATA_W-1:0] products;
  wire [DATA_W/2-1:0] products_bf16;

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

  // beats: eight fp32 values, or the bf16 values of an even and an odd word
  reg [DATA_W/2-1:0] half_reg;

  always @(posedge clk) begin
    if (keep_half) begin
      half_reg <= products_bf16;
    end
  end

  assign beat = bf16 ? {products_bf16, half_reg} : products;

endmodule
