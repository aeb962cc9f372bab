`include "bmx_defs.vh"

module bmx_host_check (
    input wire clk,
    input wire rst_n,
    input wire clear,

    input wire                   start,
    input wire [`BMX_DESC_W-1:0] desc,
    input wire                   read_error,

    output wire                  idle,
    output wire                  done,
    output wire [`BMX_ERR_W-1:0] code
);

  localparam ADDR_W = `BMX_ADDR_W;
  localparam DIM_W = `BMX_DIM_W;
  localparam STRIDE_W = `BMX_STRIDE_W;
  localparam GROUP_W = 12;
  localparam ADDEND_W = DIM_W + 2;
  localparam STAGES = 4;
  localparam [DIM_W-1:0] DIM_ONE = {{(DIM_W - 1) {1'b0}}, 1'b1};

  // descriptor fields
  wire [31:0] control = desc[`BMX_DESC_CTL];
  wire [DIM_W-1:0] dim_m = desc[`BMX_DESC_M];
  wire [DIM_W-1:0] dim_n = desc[`BMX_DESC_N];
  wire [DIM_W-1:0] dim_k = desc[`BMX_DESC_K];
  wire [ADDR_W-1:0] a_base = {desc[`BMX_DESC_A_HI], desc[`BMX_DESC_A_LO]};
  wire [ADDR_W-1:0] b_base = {desc[`BMX_DESC_B_HI], desc[`BMX_DESC_B_LO]};
  wire [ADDR_W-1:0] c_base = {desc[`BMX_DESC_C_HI], desc[`BMX_DESC_C_LO]};
  wire [ADDR_W-1:0] sa_base = {desc[`BMX_DESC_SA_HI], desc[`BMX_DESC_SA_LO]};
  wire [ADDR_W-1:0] sb_base = {desc[`BMX_DESC_SB_HI], desc[`BMX_DESC_SB_LO]};
  wire [ADDR_W-1:0] cs_base = {desc[`BMX_DESC_CS_HI], desc[`BMX_DESC_CS_LO]};
  wire [ADDR_W-1:0] bias_base = {desc[`BMX_DESC_BIAS_HI], desc[`BMX_DESC_BIAS_LO]};
  wire [STRIDE_W-1:0] a_stride = desc[`BMX_DESC_A_STRIDE];
  wire [STRIDE_W-1:0] b_stride = desc[`BMX_DESC_B_STRIDE];
  wire [STRIDE_W-1:0] c_stride = desc[`BMX_DESC_C_STRIDE];

  wire [`BMX_IN_FMT_W-1:0] in_fmt = control[`BMX_CTL_IN_FMT];
  wire [2:0] out_fmt = control[`BMX_CTL_OUT_FMT];
  wire trans_a = control[`BMX_CTL_TRANS_A];
  wire trans_b = control[`BMX_CTL_TRANS_B];
  wire mx = (in_fmt == `BMX_IN_MXFP4);

  // simple checks
  wire zero_dim = (dim_m == {DIM_W{1'b0}}) || (dim_n == {DIM_W{1'b0}}) || (dim_k == {DIM_W{1'b0}});
  wire reserved = ((control & `BMX_CTL_RESERVED_MASK) != 32'd0) || (in_fmt > `BMX_IN_MXFP4) ||
                  (out_fmt > `BMX_OUT_INT8);

  // output element size as a shift
  reg [1:0] out_shift;
  always @(*) begin
    case (out_fmt)
      `BMX_OUT_FP32, `BMX_OUT_INT32: out_shift = 2'd2;
      `BMX_OUT_BF16:                 out_shift = 2'd1;
      default:                       out_shift = 2'd0;
    endcase
  end

  wire [ADDEND_W-1:0] c_row_bytes = {2'b00, dim_n} << out_shift;
  wire c_stride_short = ({{(STRIDE_W - ADDEND_W) {1'b0}}, c_row_bytes} > c_stride);

  // extent operands: last byte = base + mult * mcand + addend
  wire [DIM_W-1:0] m_less = dim_m - DIM_ONE;
  wire [DIM_W-1:0] n_less = dim_n - DIM_ONE;
  wire [DIM_W-1:0] k_less = dim_k - DIM_ONE;
  wire [DIM_W-1:0] a_rows_less = trans_a ? k_less : m_less;
  wire [DIM_W-1:0] a_elems_less = trans_a ? m_less : k_less;
  wire [DIM_W-1:0] b_rows_less = trans_b ? n_less : k_less;
  wire [DIM_W-1:0] b_elems_less = trans_b ? k_less : n_less;
  // an mxfp4 row of e elements takes ceil(e/2) bytes, so its last byte is (e-1)/2
  wire [DIM_W-1:0] a_last_byte = mx ? (a_elems_less >> 1) : a_elems_less;
  wire [DIM_W-1:0] b_last_byte = mx ? (b_elems_less >> 1) : b_elems_less;
  wire [ADDEND_W-1:0] c_last_byte = ({2'b00, n_less} << out_shift) |
                                    {{(ADDEND_W - 2) {1'b0}}, out_shift[1], (out_shift != 2'd0)};
  wire [GROUP_W-1:0] groups_less = {1'b0, k_less[DIM_W-1:5]};
  wire [ADDEND_W-1:0] vector_last_byte = {n_less, 2'b11};

  // pipeline
  reg [STAGES-1:0] stage_reg;
  reg read_error_reg;
  reg zero_dim_reg;
  reg reserved_reg;
  reg c_stride_short_reg;
  reg mx_reg;
  reg col_scale_reg;
  reg bias_reg;
  reg [ADDR_W-1:0] a_base_reg;
  reg [ADDR_W-1:0] b_base_reg;
  reg [ADDR_W-1:0] c_base_reg;
  reg [ADDR_W-1:0] sa_base_reg;
  reg [ADDR_W-1:0] sb_base_reg;
  reg [ADDR_W-1:0] cs_base_reg;
  reg [ADDR_W-1:0] bias_base_reg;
  reg [ADDEND_W-1:0] a_last_byte_reg;
  reg [ADDEND_W-1:0] b_last_byte_reg;
  reg [ADDEND_W-1:0] c_last_byte_reg;
  reg [ADDEND_W-1:0] sa_last_byte_reg;
  reg [ADDEND_W-1:0] sb_last_byte_reg;
  reg [ADDEND_W-1:0] vector_last_byte_reg;

  wire step = stage_reg[0];

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      stage_reg <= {STAGES{1'b0}};
    end else begin
      stage_reg <= {stage_reg[STAGES-2:0], start};
    end
  end

  always @(posedge clk) begin
    if (start) begin
      read_error_reg       <= read_error;
      zero_dim_reg         <= zero_dim;
      reserved_reg         <= reserved;
      c_stride_short_reg   <= c_stride_short;
      mx_reg               <= mx;
      col_scale_reg        <= control[`BMX_CTL_COL_SCALE];
      bias_reg             <= control[`BMX_CTL_BIAS];
      a_base_reg           <= a_base;
      b_base_reg           <= b_base;
      c_base_reg           <= c_base;
      sa_base_reg          <= sa_base;
      sb_base_reg          <= sb_base;
      cs_base_reg          <= cs_base;
      bias_base_reg        <= bias_base;
      a_last_byte_reg      <= {2'b00, a_last_byte};
      b_last_byte_reg      <= {2'b00, b_last_byte};
      c_last_byte_reg      <= c_last_byte;
      sa_last_byte_reg     <= {2'b00, m_less};
      sb_last_byte_reg     <= {2'b00, n_less};
      vector_last_byte_reg <= vector_last_byte;
    end
  end

  // row offsets: (rows - 1) * stride for a, b and c, (groups - 1) * rows for the scales
  wire [DIM_W+STRIDE_W-1:0] a_sum;
  wire [DIM_W+STRIDE_W-1:0] a_carry;
  wire [DIM_W+STRIDE_W-1:0] b_sum;
  wire [DIM_W+STRIDE_W-1:0] b_carry;
  wire [DIM_W+STRIDE_W-1:0] c_sum;
  wire [DIM_W+STRIDE_W-1:0] c_carry;
  wire [ GROUP_W+DIM_W-1:0] sa_sum;
  wire [ GROUP_W+DIM_W-1:0] sa_carry;
  wire [ GROUP_W+DIM_W-1:0] sb_sum;
  wire [ GROUP_W+DIM_W-1:0] sb_carry;

  bmx_host_mul #(
      .MULT_W (DIM_W),
      .MCAND_W(STRIDE_W)
  ) u_a_mul (
      .clk  (clk),
      .load (start),
      .step (step),
      .mult (a_rows_less),
      .mcand(a_stride),
      .sum  (a_sum),
      .carry(a_carry)
  );

  bmx_host_mul #(
      .MULT_W (DIM_W),
      .MCAND_W(STRIDE_W)
  ) u_b_mul (
      .clk  (clk),
      .load (start),
      .step (step),
      .mult (b_rows_less),
      .mcand(b_stride),
      .sum  (b_sum),
      .carry(b_carry)
  );

  bmx_host_mul #(
      .MULT_W (DIM_W),
      .MCAND_W(STRIDE_W)
  ) u_c_mul (
      .clk  (clk),
      .load (start),
      .step (step),
      .mult (m_less),
      .mcand(c_stride),
      .sum  (c_sum),
      .carry(c_carry)
  );

  bmx_host_mul #(
      .MULT_W (GROUP_W),
      .MCAND_W(DIM_W)
  ) u_sa_mul (
      .clk  (clk),
      .load (start),
      .step (step),
      .mult (groups_less),
      .mcand(dim_m),
      .sum  (sa_sum),
      .carry(sa_carry)
  );

  bmx_host_mul #(
      .MULT_W (GROUP_W),
      .MCAND_W(DIM_W)
  ) u_sb_mul (
      .clk  (clk),
      .load (start),
      .step (step),
      .mult (groups_less),
      .mcand(dim_n),
      .sum  (sb_sum),
      .carry(sb_carry)
  );

  // extent checks
  localparam SCALE_PAD = ADDR_W - GROUP_W - DIM_W;

  wire over_a;
  wire over_b;
  wire over_c;
  wire over_sa;
  wire over_sb;
  wire over_cs;
  wire over_bias;

  bmx_host_extent #(
      .ADDEND_W(ADDEND_W)
  ) u_a_extent (
      .clk   (clk),
      .base  (a_base_reg),
      .sum   (a_sum),
      .carry (a_carry),
      .addend(a_last_byte_reg),
      .over  (over_a)
  );

  bmx_host_extent #(
      .ADDEND_W(ADDEND_W)
  ) u_b_extent (
      .clk   (clk),
      .base  (b_base_reg),
      .sum   (b_sum),
      .carry (b_carry),
      .addend(b_last_byte_reg),
      .over  (over_b)
  );

  bmx_host_extent #(
      .ADDEND_W(ADDEND_W)
  ) u_c_extent (
      .clk   (clk),
      .base  (c_base_reg),
      .sum   (c_sum),
      .carry (c_carry),
      .addend(c_last_byte_reg),
      .over  (over_c)
  );

  bmx_host_extent #(
      .ADDEND_W(ADDEND_W)
  ) u_sa_extent (
      .clk   (clk),
      .base  (sa_base_reg),
      .sum   ({{SCALE_PAD{1'b0}}, sa_sum}),
      .carry ({{SCALE_PAD{1'b0}}, sa_carry}),
      .addend(sa_last_byte_reg),
      .over  (over_sa)
  );

  bmx_host_extent #(
      .ADDEND_W(ADDEND_W)
  ) u_sb_extent (
      .clk   (clk),
      .base  (sb_base_reg),
      .sum   ({{SCALE_PAD{1'b0}}, sb_sum}),
      .carry ({{SCALE_PAD{1'b0}}, sb_carry}),
      .addend(sb_last_byte_reg),
      .over  (over_sb)
  );

  bmx_host_extent #(
      .ADDEND_W(ADDEND_W)
  ) u_cs_extent (
      .clk   (clk),
      .base  (cs_base_reg),
      .sum   ({ADDR_W{1'b0}}),
      .carry ({ADDR_W{1'b0}}),
      .addend(vector_last_byte_reg),
      .over  (over_cs)
  );

  bmx_host_extent #(
      .ADDEND_W(ADDEND_W)
  ) u_bias_extent (
      .clk   (clk),
      .base  (bias_base_reg),
      .sum   ({ADDR_W{1'b0}}),
      .carry ({ADDR_W{1'b0}}),
      .addend(vector_last_byte_reg),
      .over  (over_bias)
  );

  // first matching code
  wire extent = over_a || over_b || over_c || (mx_reg && (over_sa || over_sb)) ||
                (col_scale_reg && over_cs) || (bias_reg && over_bias);

  assign code = read_error_reg     ? `BMX_ERR_DESC_READ :
                zero_dim_reg       ? `BMX_ERR_ZERO_DIM :
                reserved_reg       ? `BMX_ERR_RESERVED :
                c_stride_short_reg ? `BMX_ERR_C_STRIDE :
                extent             ? `BMX_ERR_EXTENT : `BMX_ERR_NONE;

  assign done = stage_reg[STAGES-1];
  assign idle = (stage_reg == {STAGES{1'b0}});

endmodule
