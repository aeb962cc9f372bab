`include "bmx_att_defs.vh"

module bmx_att_softmax_exp2 #(
    parameter TAG_W = 8
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    flush,
    input  wire                    in_valid,
    input  wire [       TAG_W-1:0] in_tag,
    input  wire                    in_kill,
    input  wire [  `BMX_ACC_W-1:0] in_high,
    input  wire [  `BMX_ACC_W-1:0] in_low,
    output wire                    out_valid,
    output wire [       TAG_W-1:0] out_tag,
    output wire [`BMX_ATT_P_W-1:0] out_value,
    output wire                    busy
);

  localparam ACC_W = `BMX_ACC_W;
  localparam P_W = `BMX_ATT_P_W;
  localparam DELTA_W = `BMX_ATT_DELTA_W;
  localparam INDEX_W = `BMX_ATT_EXP2_INDEX_W;
  localparam PART_W = `BMX_ATT_EXP2_FRAC_W;
  localparam TABLE_W = `BMX_ATT_EXP2_W;
  localparam SLOPE_W = 14;
  localparam PROD_W = SLOPE_W + PART_W;
  localparam INT_W = DELTA_W - INDEX_W - PART_W;
  localparam SIG_W = 24;
  localparam FIELD_W = 8;
  localparam SHIFT_W = 5;
  localparam ROUND_W = P_W + 1;
  localparam ADD_TAG_W = TAG_W + 1;

  // 20.0, the first difference that gives zero
  localparam [ACC_W-2:0] LIMIT = 31'h41A0_0000;

  // 2^16 times a difference of exponent field e is its significand shifted
  // right by 134 - e, at least 3 below the limit, and fields below 111 leave
  // nothing
  localparam [SHIFT_W-1:0] FIELD_SHIFT = 5'd3;
  localparam [FIELD_W-1:0] FIELD_LOW = 8'd111;
  localparam LOST_W = 3;

  // difference y - x
  wire                 diff_valid;
  wire [ADD_TAG_W-1:0] diff_tag;
  /* verilator lint_off UNUSEDSIGNAL */  // never negative, and the low bits are always shifted out
  wire [    ACC_W-1:0] diff;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                 add_busy;

  bmx_racc_fp_add #(
      .TAG_W(ADD_TAG_W)
  ) u_sub (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (in_valid),
      .in_tag   ({in_kill, in_tag}),
      .in_int   (1'b0),
      .in_a     (in_high),
      .in_b     ({~in_low[ACC_W-1], in_low[ACC_W-2:0]}),
      .out_valid(diff_valid),
      .out_tag  (diff_tag),
      .out_sum  (diff),
      .busy     (add_busy)
  );

  // stage 1: fixed point difference, or zero past the limit
  reg                s1_valid_reg;
  reg  [  TAG_W-1:0] s1_tag_reg;
  reg                s1_zero_reg;
  reg  [DELTA_W-1:0] s1_delta_reg;

  wire [FIELD_W-1:0] diff_field = diff[ACC_W-2-:FIELD_W];
  wire [DELTA_W-1:0] diff_sig = {1'b1, diff[SIG_W-2:LOST_W]};
  wire [SHIFT_W-1:0] diff_shift = FIELD_SHIFT - diff_field[SHIFT_W-1:0];
  wire [DELTA_W-1:0] diff_fixed = diff_sig >> diff_shift;
  wire               diff_small = (diff_field < FIELD_LOW);
  wire               diff_large = (diff[ACC_W-2:0] >= LIMIT);

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= diff_valid;
    end
  end

  always @(posedge clk) begin
    s1_tag_reg   <= diff_tag[TAG_W-1:0];
    s1_zero_reg  <= diff_tag[TAG_W] || diff_large;
    s1_delta_reg <= diff_small ? {DELTA_W{1'b0}} : diff_fixed;
  end

  // stage 2: table entry and slope
  reg                s2_valid_reg;
  reg  [  TAG_W-1:0] s2_tag_reg;
  reg                s2_zero_reg;
  reg  [  INT_W-1:0] s2_int_reg;
  reg  [ PART_W-1:0] s2_part_reg;
  reg  [TABLE_W-1:0] s2_entry_reg;
  reg  [SLOPE_W-1:0] s2_slope_reg;

  wire [TABLE_W-1:0] entry;
  wire [SLOPE_W-1:0] slope;

  bmx_att_exp2_table u_table (
      .index(s1_delta_reg[PART_W+:INDEX_W]),
      .value(entry),
      .slope(slope)
  );

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      s2_valid_reg <= 1'b0;
    end else begin
      s2_valid_reg <= s1_valid_reg;
    end
  end

  always @(posedge clk) begin
    s2_tag_reg   <= s1_tag_reg;
    s2_zero_reg  <= s1_zero_reg;
    s2_int_reg   <= s1_delta_reg[DELTA_W-1-:INT_W];
    s2_part_reg  <= s1_delta_reg[PART_W-1:0];
    s2_entry_reg <= entry;
    s2_slope_reg <= slope;
  end

  // stage 3: interpolation product
  reg                s3_valid_reg;
  reg  [  TAG_W-1:0] s3_tag_reg;
  reg                s3_zero_reg;
  reg  [  INT_W-1:0] s3_int_reg;
  reg  [TABLE_W-1:0] s3_entry_reg;
  reg  [SLOPE_W-1:0] s3_step_reg;

  // the floor drops the low bits of the product
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ PROD_W-1:0] product = s2_slope_reg * s2_part_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      s3_valid_reg <= 1'b0;
    end else begin
      s3_valid_reg <= s2_valid_reg;
    end
  end

  always @(posedge clk) begin
    s3_tag_reg   <= s2_tag_reg;
    s3_zero_reg  <= s2_zero_reg;
    s3_int_reg   <= s2_int_reg;
    s3_entry_reg <= s2_entry_reg;
    s3_step_reg  <= product[PROD_W-1:PART_W];
  end

  // stage 4: interpolated value, shifted to keep one bit below the result
  reg                s4_valid_reg;
  reg  [  TAG_W-1:0] s4_tag_reg;
  reg                s4_zero_reg;
  reg  [ROUND_W-1:0] s4_scaled_reg;

  wire [TABLE_W-1:0] interpolated = s3_entry_reg - {{(TABLE_W - SLOPE_W) {1'b0}}, s3_step_reg};

  // at most 2^20 >> 3, so the top bits are zero
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TABLE_W-1:0] scaled = interpolated >> ({1'b0, s3_int_reg} + 6'd3);
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      s4_valid_reg <= 1'b0;
    end else begin
      s4_valid_reg <= s3_valid_reg;
    end
  end

  always @(posedge clk) begin
    s4_tag_reg    <= s3_tag_reg;
    s4_zero_reg   <= s3_zero_reg;
    s4_scaled_reg <= scaled[ROUND_W-1:0];
  end

  // stage 5: round half up
  reg              s5_valid_reg;
  reg  [TAG_W-1:0] s5_tag_reg;
  reg  [  P_W-1:0] s5_value_reg;

  wire [  P_W-1:0] rounded = s4_scaled_reg[ROUND_W-1:1] + {{(P_W - 1) {1'b0}}, s4_scaled_reg[0]};

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      s5_valid_reg <= 1'b0;
    end else begin
      s5_valid_reg <= s4_valid_reg;
    end
  end

  always @(posedge clk) begin
    s5_tag_reg   <= s4_tag_reg;
    s5_value_reg <= s4_zero_reg ? {P_W{1'b0}} : rounded;
  end

  assign out_valid = s5_valid_reg;
  assign out_tag = s5_tag_reg;
  assign out_value = s5_value_reg;
  assign busy = add_busy || s1_valid_reg || s2_valid_reg || s3_valid_reg || s4_valid_reg ||
      s5_valid_reg;

endmodule
