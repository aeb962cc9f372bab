`include "bmx_att_defs.vh"

module bmx_att_qk_score #(
    parameter META_W = 8
) (
    input wire clk,
    input wire rst_n,
    input wire flush,

    // softmax scale by context
    input wire                       ctx_valid,
    input wire [ `BMX_ATT_CTX_W-1:0] ctx_ctx,
    /* verilator lint_off UNUSEDSIGNAL */  // only the softmax scale is kept
    input wire [`BMX_ATT_DESC_W-1:0] ctx_desc,
    /* verilator lint_on UNUSEDSIGNAL */

    // dot products of one position, at most one position every four cycles
    input wire                                     in_valid,
    input wire [`BMX_ATT_LANES*`BMX_ATT_DOT_W-1:0] in_dot,
    input wire [               `BMX_ATT_LANES-1:0] in_nan,
    input wire [               `BMX_ATT_LANES-1:0] in_pinf,
    input wire [               `BMX_ATT_LANES-1:0] in_ninf,
    input wire [               `BMX_ATT_EXP_W-1:0] in_xk,
    input wire [                       META_W-1:0] in_meta,
    input wire [               `BMX_ATT_CTX_W-1:0] in_ctx,
    input wire                                     in_pass,

    // row exponents of the position's pass
    output wire [  `BMX_ATT_CTX_W-1:0] xq_ctx,
    output wire                        xq_pass,
    input  wire [`BMX_ATT_LANES*8-1:0] xq,

    // scores of the position
    output wire                                       out_valid,
    output wire [                         META_W-1:0] out_meta,
    output wire [      `BMX_ATT_LANES*`BMX_ACC_W-1:0] out_score,
    output wire [`BMX_ATT_LANES*`BMX_ATT_CLASS_W-1:0] out_class,

    output wire busy
);

  localparam LANES = `BMX_ATT_LANES;
  localparam CTXS = `BMX_ATT_CTXS;
  localparam DOT_W = `BMX_ATT_DOT_W;
  localparam ACC_W = `BMX_ACC_W;
  localparam EXP_W = `BMX_ATT_EXP_W;
  localparam CLASS_W = `BMX_ATT_CLASS_W;
  localparam TOP_W = 11;
  localparam STEP_W = 2;
  localparam STEPS = LANES / 2;
  localparam MUL_LAT = 4;
  localparam FRAC_W = `BMX_FP32_FRAC_W;
  localparam TAG_W = META_W + STEP_W + ACC_W;
  localparam MUL_TAG_W = META_W + STEP_W + 1;

  // the biased fp32 exponent of dot bit 39 is xq + xk - 28 + 39 + 127, and
  // xq is the row's effective exponent less 127
  localparam [TOP_W-1:0] TOP_OFFSET = 11'd11;

  reg [ACC_W-1:0] scale_reg[0:CTXS-1];

  always @(posedge clk) begin
    if (ctx_valid) begin
      scale_reg[ctx_ctx] <= ctx_desc[`BMX_ATT_DESC_SCALE];
    end
  end

  // feeder: the 8 lanes go to the two rounding pipes in four steps
  reg feeding_reg;
  reg [STEP_W-1:0] step_reg;
  reg [LANES*DOT_W-1:0] dot_reg;
  reg [LANES*TOP_W-1:0] top_reg;
  reg [LANES-1:0] nan_reg;
  reg [LANES-1:0] pinf_reg;
  reg [LANES-1:0] ninf_reg;
  reg [ACC_W-1:0] scale_hold_reg;
  reg [META_W-1:0] meta_reg;

  assign xq_ctx  = in_ctx;
  assign xq_pass = in_pass;

  always @(posedge clk) begin : load_logic
    integer i;
    if (in_valid) begin
      dot_reg        <= in_dot;
      nan_reg        <= in_nan;
      pinf_reg       <= in_pinf;
      ninf_reg       <= in_ninf;
      scale_hold_reg <= scale_reg[in_ctx];
      meta_reg       <= in_meta;
      for (i = 0; i < LANES; i = i + 1) begin
        top_reg[TOP_W*i+:TOP_W] <= {3'd0, xq[8*i+:8]} + {{(TOP_W - EXP_W) {in_xk[EXP_W-1]}}, in_xk} +
            TOP_OFFSET;
      end
    end
  end

  wire last_step = (step_reg == STEPS[STEP_W-1:0] - 1'b1);

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      feeding_reg <= 1'b0;
      step_reg    <= {STEP_W{1'b0}};
    end else if (in_valid) begin
      feeding_reg <= 1'b1;
      step_reg    <= {STEP_W{1'b0}};
    end else if (feeding_reg) begin
      feeding_reg <= !last_step;
      step_reg    <= step_reg + 1'b1;
    end
  end

  // two rounding pipes, then the softmax scale
  wire [ACC_W-1:0] s1_value[0:1];
  wire [TAG_W-1:0] round_tag[0:1];
  wire round_valid[0:1];
  wire [1:0] round_busy;
  wire [ACC_W-1:0] product[0:1];
  reg [MUL_TAG_W-1:0] mul_tag_reg[0:MUL_LAT-1];

  genvar p;
  generate
    for (p = 0; p < 2; p = p + 1) begin : g_pipe
      wire [2:0] lane = {step_reg, p[0]};

      bmx_att_qk_round #(
          .TAG_W(TAG_W)
      ) u_round (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (feeding_reg),
          .in_tag   ({meta_reg, step_reg, scale_hold_reg}),
          .in_dot   (dot_reg[DOT_W*lane+:DOT_W]),
          .in_top   (top_reg[TOP_W*lane+:TOP_W]),
          .in_nan   (nan_reg[lane]),
          .in_pinf  (pinf_reg[lane]),
          .in_ninf  (ninf_reg[lane]),
          .out_valid(round_valid[p]),
          .out_tag  (round_tag[p]),
          .out_value(s1_value[p]),
          .busy     (round_busy[p])
      );

      bmx_epi_fp_mul u_scale (
          .clk        (clk),
          .in_a       (s1_value[p]),
          .in_b       (round_tag[p][ACC_W-1:0]),
          .out_product(product[p])
      );
    end
  endgenerate

  /* verilator lint_off UNUSEDSIGNAL */  // the second pipe's tag repeats the first
  wire [TAG_W-1:0] second_tag = round_tag[1];
  wire second_valid = round_valid[1];
  /* verilator lint_on UNUSEDSIGNAL */

  // the multiplier has no valid of its own, so its tag travels alongside
  always @(posedge clk) begin : mul_tag_logic
    integer k;
    if (!rst_n || flush) begin
      for (k = 0; k < MUL_LAT; k = k + 1) begin
        mul_tag_reg[k] <= {MUL_TAG_W{1'b0}};
      end
    end else begin
      mul_tag_reg[0] <= {round_tag[0][TAG_W-1:ACC_W], round_valid[0]};
      for (k = 1; k < MUL_LAT; k = k + 1) begin
        mul_tag_reg[k] <= mul_tag_reg[k-1];
      end
    end
  end

  wire mul_valid = mul_tag_reg[MUL_LAT-1][0];
  wire [STEP_W-1:0] mul_step = mul_tag_reg[MUL_LAT-1][STEP_W:1];
  wire [META_W-1:0] mul_meta = mul_tag_reg[MUL_LAT-1][MUL_TAG_W-1-:META_W];

  // class of a result
  function [CLASS_W-1:0] class_of;
    input [ACC_W-1:0] value;
    begin
      if (value[ACC_W-2:FRAC_W] != {(ACC_W - 1 - FRAC_W) {1'b1}}) begin
        class_of = `BMX_ATT_CLASS_FINITE;
      end else if (value[FRAC_W-1:0] != {FRAC_W{1'b0}}) begin
        class_of = `BMX_ATT_CLASS_NAN;
      end else begin
        class_of = value[ACC_W-1] ? `BMX_ATT_CLASS_NINF : `BMX_ATT_CLASS_PINF;
      end
    end
  endfunction

  // assembly of the 8 scores
  reg out_valid_reg;
  reg [META_W-1:0] out_meta_reg;
  reg [LANES*ACC_W-1:0] score_reg;
  reg [LANES*CLASS_W-1:0] class_reg;

  always @(posedge clk) begin : assembly_logic
    integer q;
    if (mul_valid) begin
      for (q = 0; q < 2; q = q + 1) begin
        score_reg[ACC_W*(2*mul_step+q)+:ACC_W] <= product[q];
        class_reg[CLASS_W*(2*mul_step+q)+:CLASS_W] <= class_of(product[q]);
      end
      out_meta_reg <= mul_meta;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      out_valid_reg <= 1'b0;
    end else begin
      out_valid_reg <= mul_valid && (mul_step == STEPS[STEP_W-1:0] - 1'b1);
    end
  end

  reg mul_busy;

  always @(*) begin : mul_busy_logic
    integer k;
    mul_busy = 1'b0;
    for (k = 0; k < MUL_LAT; k = k + 1) begin
      mul_busy = mul_busy || mul_tag_reg[k][0];
    end
  end

  assign out_valid = out_valid_reg;
  assign out_meta = out_meta_reg;
  assign out_score = score_reg;
  assign out_class = class_reg;
  assign busy = feeding_reg || (|round_busy) || mul_busy || out_valid_reg;

endmodule
