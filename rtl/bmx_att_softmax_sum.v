`include "bmx_att_defs.vh"

module bmx_att_softmax_sum #(
    parameter TAG_W = 8
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       flush,
    input  wire                       in_valid,
    input  wire [          TAG_W-1:0] in_tag,
    input  wire                       in_first,
    input  wire [     `BMX_ACC_W-1:0] in_sum,
    input  wire [   `BMX_ATT_P_W-1:0] in_corr,
    input  wire [`BMX_ATT_PSUM_W-1:0] in_psum,
    output wire                       out_valid,
    output wire [          TAG_W-1:0] out_tag,
    output wire [     `BMX_ACC_W-1:0] out_sum,
    output wire                       busy
);

  localparam ACC_W = `BMX_ACC_W;
  localparam P_W = `BMX_ATT_P_W;
  localparam PSUM_W = `BMX_ATT_PSUM_W;
  localparam FRAC = `BMX_ATT_P_FRAC;
  localparam MUL_STAGES = 4;
  localparam [ACC_W-1:0] FP32_NEG_ZERO = 32'h8000_0000;

  // operands to FP32, both exact
  wire [ACC_W-1:0] corr_fp;
  wire [ACC_W-1:0] psum_fp;

  bmx_att_fixed_fp32 #(
      .WIDTH(P_W),
      .FRAC (FRAC)
  ) u_corr_fp (
      .value(in_corr),
      .fp   (corr_fp)
  );

  bmx_att_fixed_fp32 #(
      .WIDTH(PSUM_W),
      .FRAC (FRAC)
  ) u_psum_fp (
      .value(in_psum),
      .fp   (psum_fp)
  );

  reg             op_valid_reg;
  reg [TAG_W-1:0] op_tag_reg;
  reg             op_first_reg;
  reg [ACC_W-1:0] op_sum_reg;
  reg [ACC_W-1:0] op_corr_reg;
  reg [ACC_W-1:0] op_psum_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      op_valid_reg <= 1'b0;
    end else begin
      op_valid_reg <= in_valid;
    end
  end

  always @(posedge clk) begin
    op_tag_reg   <= in_tag;
    op_first_reg <= in_first;
    op_sum_reg   <= in_sum;
    op_corr_reg  <= corr_fp;
    op_psum_reg  <= psum_fp;
  end

  // l times c
  wire [ACC_W-1:0] scaled;

  bmx_epi_fp_mul u_mul (
      .clk        (clk),
      .in_a       (op_sum_reg),
      .in_b       (op_corr_reg),
      .out_product(scaled)
  );

  // the block sum and the first flag wait for the product
  reg [MUL_STAGES-1:0] dly_valid_reg;
  reg [     TAG_W-1:0] dly_tag_reg   [0:MUL_STAGES-1];
  reg [MUL_STAGES-1:0] dly_first_reg;
  reg [     ACC_W-1:0] dly_psum_reg  [0:MUL_STAGES-1];

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      dly_valid_reg <= {MUL_STAGES{1'b0}};
    end else begin
      dly_valid_reg <= {dly_valid_reg[MUL_STAGES-2:0], op_valid_reg};
    end
  end

  always @(posedge clk) begin
    dly_tag_reg[0]  <= op_tag_reg;
    dly_first_reg   <= {dly_first_reg[MUL_STAGES-2:0], op_first_reg};
    dly_psum_reg[0] <= op_psum_reg;
  end

  genvar stage;
  generate
    for (stage = 1; stage < MUL_STAGES; stage = stage + 1) begin : g_delay
      always @(posedge clk) begin
        dly_tag_reg[stage]  <= dly_tag_reg[stage-1];
        dly_psum_reg[stage] <= dly_psum_reg[stage-1];
      end
    end
  endgenerate

  // the first visible block adds to -0, which leaves the block sum unchanged
  reg             add_valid_reg;
  reg [TAG_W-1:0] add_tag_reg;
  reg [ACC_W-1:0] add_a_reg;
  reg [ACC_W-1:0] add_b_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      add_valid_reg <= 1'b0;
    end else begin
      add_valid_reg <= dly_valid_reg[MUL_STAGES-1];
    end
  end

  always @(posedge clk) begin
    add_tag_reg <= dly_tag_reg[MUL_STAGES-1];
    add_a_reg   <= dly_first_reg[MUL_STAGES-1] ? FP32_NEG_ZERO : scaled;
    add_b_reg   <= dly_psum_reg[MUL_STAGES-1];
  end

  wire add_busy;

  bmx_racc_fp_add #(
      .TAG_W(TAG_W)
  ) u_add (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (add_valid_reg),
      .in_tag   (add_tag_reg),
      .in_int   (1'b0),
      .in_a     (add_a_reg),
      .in_b     (add_b_reg),
      .out_valid(out_valid),
      .out_tag  (out_tag),
      .out_sum  (out_sum),
      .busy     (add_busy)
  );

  assign busy = op_valid_reg || (|dly_valid_reg) || add_valid_reg || add_busy;

endmodule
