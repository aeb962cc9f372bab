`include "bmx_att_defs.vh"

module bmx_att_out_rcp (
    input wire clk,
    input wire rst_n,

    input wire clear,

    input wire start,
    /* verilator lint_off UNUSEDSIGNAL */  // l is positive and normal, at least 1 in practice
    input wire [`BMX_ACC_W-1:0] in_value,
    /* verilator lint_on UNUSEDSIGNAL */

    output wire                  busy,
    output wire                  done,
    output wire [`BMX_ACC_W-1:0] out_value
);

  localparam W = `BMX_ACC_W;
  localparam FRAC_W = `BMX_FP32_FRAC_W;
  localparam FIELD_W = `BMX_FP32_EXP_W;
  localparam SIG_W = FRAC_W + 1;
  localparam INDEX_W = `BMX_ATT_RCP_INDEX_W;
  localparam SEED_W = `BMX_ATT_RCP_SEED_W;
  localparam Y_W = 32;
  localparam A_W = 33;
  localparam B_W = 24;
  localparam CHUNK_W = 12;
  localparam PP_W = A_W + CHUNK_W;
  localparam SUM_W = PP_W + 1;
  localparam T_W = 33;
  localparam LOW_W = 5;
  localparam CORR_W = 16;
  localparam EXP_W = FIELD_W + 2;
  localparam STEP_W = 5;

  // the four products of the two newton steps, each as two 12-bit chunks of
  // its second operand: t1 = x*y0/2^23, y1 = y0*u1/2^32, t2 = x*y1/2^23 and
  // y1*u2/2^32. u2 lies in [2^32, 2^32 + 2^16) for every x, so the last one
  // is formed as y1 + y1*(u2 - 2^32)/2^32 with a 16-bit second operand.
  localparam [STEP_W-1:0] STEP_IDLE = 5'd0;
  localparam [STEP_W-1:0] STEP_SEED = 5'd1;
  localparam [STEP_W-1:0] STEP_T1_MUL = 5'd2;
  localparam [STEP_W-1:0] STEP_U1 = 5'd5;
  localparam [STEP_W-1:0] STEP_Y1_MUL = 5'd6;
  localparam [STEP_W-1:0] STEP_Y1 = 5'd9;
  localparam [STEP_W-1:0] STEP_T2_MUL = 5'd10;
  localparam [STEP_W-1:0] STEP_T2 = 5'd13;
  localparam [STEP_W-1:0] STEP_Y2_MUL = 5'd14;
  localparam [STEP_W-1:0] STEP_Y2 = 5'd17;
  localparam [STEP_W-1:0] STEP_ROUND = 5'd18;

  localparam [FIELD_W-1:0] FIELD_ZERO = {FIELD_W{1'b0}};
  localparam [EXP_W-1:0] EXP_MIRROR = 10'd253;
  localparam [EXP_W-1:0] EXP_ONE = 10'd1;

  reg  [ STEP_W-1:0] step_reg;

  // operand
  reg  [  SIG_W-1:0] x_reg;
  reg  [FIELD_W-1:0] exp_reg;
  reg  [ SEED_W-1:0] seed_reg;

  wire [ SEED_W-1:0] seed;

  bmx_att_rcp_table u_table (
      .index(x_reg[FRAC_W-1-:INDEX_W]),
      .seed (seed)
  );

  // each product takes a low chunk, a high chunk with the first sum, the
  // second sum, and a step that forms the next operand
  wire mul_low = (step_reg == STEP_T1_MUL) || (step_reg == STEP_Y1_MUL) ||
      (step_reg == STEP_T2_MUL) || (step_reg == STEP_Y2_MUL);
  wire mul_high = (step_reg == STEP_T1_MUL + 5'd1) || (step_reg == STEP_Y1_MUL + 5'd1) ||
      (step_reg == STEP_T2_MUL + 5'd1) || (step_reg == STEP_Y2_MUL + 5'd1);
  wire sum_first = mul_high;
  wire sum_next = (step_reg == STEP_T1_MUL + 5'd2) || (step_reg == STEP_Y1_MUL + 5'd2) ||
      (step_reg == STEP_T2_MUL + 5'd2) || (step_reg == STEP_Y2_MUL + 5'd2);

  reg [A_W-1:0] a_reg;
  reg [B_W-1:0] b_reg;
  reg [PP_W-1:0] pp_reg;
  reg [SUM_W-1:0] sum_reg;
  reg [LOW_W-1:0] low_reg;
  reg [Y_W-1:0] y1_reg;
  reg [Y_W-1:0] y2_reg;

  wire [CHUNK_W-1:0] chunk = mul_low ? b_reg[CHUNK_W-1:0] : b_reg[B_W-1:CHUNK_W];

  always @(posedge clk) begin
    if (mul_low || mul_high) begin
      pp_reg <= a_reg * chunk;
    end
    if (sum_first) begin
      sum_reg <= {1'b0, pp_reg};
      low_reg <= pp_reg[CHUNK_W-1-:LOW_W];
    end else if (sum_next) begin
      sum_reg <= {{CHUNK_W{1'b0}}, sum_reg[SUM_W-1:CHUNK_W]} + {1'b0, pp_reg};
    end
  end

  // next operands
  // t1 and u1 = 2^33 - t1 both lie in (0, 2^33)
  wire [T_W-1:0] t1 = {sum_reg[T_W-LOW_W-1:0], low_reg};
  wire [T_W-1:0] u1 = {T_W{1'b0}} - t1;
  wire [Y_W-1:0] y1 = sum_reg[Y_W+3:4];
  wire [CORR_W-1:0] u2_excess = {CORR_W{1'b0}} - sum_reg[CORR_W+10:11];
  wire [Y_W-1:0] y2 = y1_reg + {{(Y_W - CORR_W) {1'b0}}, sum_reg[CORR_W+19:20]};

  always @(posedge clk) begin
    case (step_reg)
      STEP_SEED: begin
        seed_reg <= seed;
        a_reg    <= {{(A_W - SIG_W) {1'b0}}, x_reg};
        b_reg    <= {{(B_W - SEED_W) {1'b0}}, seed};
      end
      STEP_U1: begin
        a_reg <= u1;
        b_reg <= {{(B_W - SEED_W) {1'b0}}, seed_reg};
      end
      STEP_Y1: begin
        y1_reg <= y1;
        a_reg  <= {{(A_W - Y_W) {1'b0}}, y1};
        b_reg  <= x_reg;
      end
      STEP_T2: begin
        b_reg <= {{(B_W - CORR_W) {1'b0}}, u2_excess};
      end
      STEP_Y2: begin
        y2_reg <= y2;
      end
      default: begin
      end
    endcase
  end

  // rounding: y2 holds its leading one at bit 31 for every x, so 1/l has the
  // biased exponent 253 - E and at most a two-bit step below the normal range
  wire [EXP_W-1:0] result_exp = EXP_MIRROR - {{(EXP_W - FIELD_W) {1'b0}}, exp_reg};
  wire subnormal = result_exp[EXP_W-1] || (result_exp == {EXP_W{1'b0}});
  wire [1:0] shift = subnormal ? (EXP_ONE[1:0] - result_exp[1:0]) : 2'd0;
  wire [Y_W-1:0] shifted = y2_reg >> shift;
  wire lost = (shift == 2'd2) ? (|y2_reg[1:0]) : (shift == 2'd1) ? y2_reg[0] : 1'b0;
  wire [SIG_W-1:0] mant = shifted[Y_W-1-:SIG_W];
  wire guard = shifted[Y_W-1-SIG_W];
  wire sticky = (|shifted[Y_W-2-SIG_W:0]) || lost;
  wire up = guard && (sticky || mant[0]);
  wire [FIELD_W-1:0] exp_field = subnormal ? FIELD_ZERO : (result_exp[FIELD_W-1:0] - 1'b1);
  wire [W-2:0] rounded = {exp_field, {FRAC_W{1'b0}}} + {{(W - 1 - SIG_W) {1'b0}}, mant} +
      {{(W - 2) {1'b0}}, up};

  reg [W-1:0] out_reg;
  reg done_reg;

  always @(posedge clk) begin
    if (step_reg == STEP_ROUND) begin
      out_reg <= {1'b0, rounded};
    end
  end

  always @(posedge clk) begin
    if (start && !busy) begin
      x_reg   <= {1'b1, in_value[FRAC_W-1:0]};
      exp_reg <= in_value[W-2-:FIELD_W];
    end
  end

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      step_reg <= STEP_IDLE;
      done_reg <= 1'b0;
    end else begin
      done_reg <= (step_reg == STEP_ROUND);
      if (step_reg == STEP_ROUND) begin
        step_reg <= STEP_IDLE;
      end else if (step_reg != STEP_IDLE) begin
        step_reg <= step_reg + 1'b1;
      end else if (start) begin
        step_reg <= STEP_SEED;
      end
    end
  end

  assign busy = (step_reg != STEP_IDLE);
  assign done = done_reg;
  assign out_value = out_reg;

endmodule
