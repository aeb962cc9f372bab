`include "bmx_defs.vh"

module bmx_mac_cell (
    input wire clk,
    input wire rst_n,
    input wire clear,

    // systolic operands
    input  wire [   `BMX_CODE_W-1:0] a_code_in,
    input  wire [`BMX_GRP_FMT_W-1:0] a_fmt_in,
    input  wire                      a_last_in,
    input  wire [   `BMX_CODE_W-1:0] b_code_in,
    output wire [   `BMX_CODE_W-1:0] a_code_out,
    output wire [`BMX_GRP_FMT_W-1:0] a_fmt_out,
    output wire                      a_last_out,
    output wire [   `BMX_CODE_W-1:0] b_code_out,

    // finished group, valid while done is high
    output wire                                 done,
    output wire [            `BMX_GSUM_W/2-1:0] sum_lo,
    output wire [`BMX_GSUM_W-`BMX_GSUM_W/2-1:0] sum_hi,
    output wire                                 sum_carry,
    output wire                                 sum_nan,
    output wire                                 sum_pinf,
    output wire                                 sum_ninf
);

  localparam SUM_W = `BMX_GSUM_W;
  localparam LO_W = SUM_W / 2;
  localparam HI_W = SUM_W - LO_W;
  localparam CODE_W = `BMX_CODE_W;
  localparam FMT_W = `BMX_GRP_FMT_W;
  localparam PROD_W = 2 * CODE_W;
  localparam SHIFT_W = 4;
  localparam FRAC_W = 16;
  localparam FIELD_W = SUM_W + FRAC_W;
  localparam [FMT_W-1:0] FMT_INT8 = `BMX_GRP_INT8;
  localparam [FMT_W-1:0] FMT_E4M3 = `BMX_GRP_E4M3;
  localparam [FMT_W-1:0] FMT_E5M2 = `BMX_GRP_E5M2;
  localparam [SHIFT_W-1:0] SHIFT_ALIGNED = 4;

  // operand registers, passed on to the neighbours
  reg [CODE_W-1:0] a_code_reg;
  reg [ FMT_W-1:0] a_fmt_reg;
  reg              a_last_reg;
  reg [CODE_W-1:0] b_code_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      a_code_reg <= {CODE_W{1'b0}};
      a_last_reg <= 1'b0;
      b_code_reg <= {CODE_W{1'b0}};
    end else begin
      a_code_reg <= a_code_in;
      a_last_reg <= a_last_in;
      b_code_reg <= b_code_in;
    end
  end

  always @(posedge clk) begin
    a_fmt_reg <= a_fmt_in;
  end

  assign a_code_out = a_code_reg;
  assign a_fmt_out  = a_fmt_reg;
  assign a_last_out = a_last_reg;
  assign b_code_out = b_code_reg;

  // decode
  wire                        a_sign;
  wire [      `BMX_MAG_W-1:0] a_magnitude;
  wire [`BMX_MAG_SHIFT_W-1:0] a_scale;
  wire                        a_nan;
  wire                        a_inf;
  wire                        a_zero;
  wire                        b_sign;
  wire [      `BMX_MAG_W-1:0] b_magnitude;
  wire [`BMX_MAG_SHIFT_W-1:0] b_scale;
  wire                        b_nan;
  wire                        b_inf;
  wire                        b_zero;

  bmx_array_decode u_decode_a (
      .code     (a_code_reg),
      .fmt      (a_fmt_reg),
      .sign     (a_sign),
      .magnitude(a_magnitude),
      .scale    (a_scale),
      .is_nan   (a_nan),
      .is_inf   (a_inf),
      .is_zero  (a_zero)
  );

  bmx_array_decode u_decode_b (
      .code     (b_code_reg),
      .fmt      (a_fmt_reg),
      .sign     (b_sign),
      .magnitude(b_magnitude),
      .scale    (b_scale),
      .is_nan   (b_nan),
      .is_inf   (b_inf),
      .is_zero  (b_zero)
  );

  // multiply
  wire               is_int8 = (a_fmt_reg == FMT_INT8);
  wire               negative = a_sign ^ b_sign;
  wire [ CODE_W-1:0] a_unsigned = {1'b0, a_magnitude};
  wire [ CODE_W-1:0] a_signed = negative ? -a_unsigned : a_unsigned;
  wire [ CODE_W-1:0] a_operand = is_int8 ? a_code_reg : a_signed;
  wire [ CODE_W-1:0] b_operand = is_int8 ? b_code_reg : {1'b0, b_magnitude};
  wire [ PROD_W-1:0] product = $signed(a_operand) * $signed(b_operand);

  // The shift counts nibbles of a field whose LSB is 2^-16 below the group-sum
  // LSB, so SHIFT_ALIGNED puts the product LSB on the group-sum LSB.
  reg  [SHIFT_W-1:0] shift;

  always @(*) begin
    case (a_fmt_reg)
      FMT_E4M3: shift = {2'd0, a_scale[1:0]} + {2'd0, b_scale[1:0]} + SHIFT_ALIGNED;
      FMT_E5M2: shift = {1'b0, a_scale} + {1'b0, b_scale};
      default:  shift = SHIFT_ALIGNED;
    endcase
  end

  wire               any_inf = a_inf || b_inf;
  wire               product_nan = a_nan || b_nan || (a_inf && b_zero) || (b_inf && a_zero);

  // product stage
  reg  [ PROD_W-1:0] product_reg;
  reg  [SHIFT_W-1:0] shift_reg;
  reg                product_nan_reg;
  reg                product_pinf_reg;
  reg                product_ninf_reg;
  reg                product_last_reg;

  always @(posedge clk) begin
    product_reg      <= product;
    shift_reg        <= shift;
    product_nan_reg  <= product_nan;
    product_pinf_reg <= any_inf && !negative;
    product_ninf_reg <= any_inf && negative;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      product_last_reg <= 1'b0;
    end else begin
      product_last_reg <= a_last_reg;
    end
  end

  // align to the group-sum fixed point
  // Dropping the low 16 bits of the field truncates E5M2 products toward minus
  // infinity. The other formats never reach them.
  /* verilator lint_off UNUSEDSIGNAL */  // the dropped bits
  wire [FIELD_W-1:0] field = {{(FIELD_W - PROD_W) {product_reg[PROD_W-1]}}, product_reg} <<
      {shift_reg, 2'b00};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SUM_W-1:0] term = field[FIELD_W-1:FRAC_W];

  // split-carry accumulate
  // The carry out of the low half is held for one cycle and enters the high half
  // with the next product, so the sum is {hi, lo} + (carry << LO_W). The row
  // resolves it. Product and sum registers have no reset, and the row clear
  // restarts every sum after reset.
  reg [LO_W-1:0] sum_lo_reg;
  reg [HI_W-1:0] sum_hi_reg;
  reg sum_carry_reg;
  reg sum_nan_reg;
  reg sum_pinf_reg;
  reg sum_ninf_reg;
  reg done_reg;

  wire restart = done_reg || clear;
  wire [LO_W-1:0] base_lo = restart ? {LO_W{1'b0}} : sum_lo_reg;
  wire [HI_W-1:0] base_hi = restart ? {HI_W{1'b0}} : sum_hi_reg;
  wire base_carry = !restart && sum_carry_reg;

  wire [LO_W:0] lo_total = {1'b0, base_lo} + {1'b0, term[LO_W-1:0]};
  wire [LO_W-1:0] sum_lo_next = lo_total[LO_W-1:0];
  wire sum_carry_next = lo_total[LO_W];
  wire [HI_W-1:0] sum_hi_next = base_hi + term[SUM_W-1:LO_W] + {{(HI_W - 1) {1'b0}}, base_carry};
  wire sum_nan_next = (!restart && sum_nan_reg) || product_nan_reg;
  wire sum_pinf_next = (!restart && sum_pinf_reg) || product_pinf_reg;
  wire sum_ninf_next = (!restart && sum_ninf_reg) || product_ninf_reg;

  always @(posedge clk) begin
    sum_lo_reg    <= sum_lo_next;
    sum_hi_reg    <= sum_hi_next;
    sum_carry_reg <= sum_carry_next;
    sum_nan_reg   <= sum_nan_next;
    sum_pinf_reg  <= sum_pinf_next;
    sum_ninf_reg  <= sum_ninf_next;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      done_reg <= 1'b0;
    end else begin
      done_reg <= product_last_reg;
    end
  end

  assign done      = done_reg;
  assign sum_lo    = sum_lo_reg;
  assign sum_hi    = sum_hi_reg;
  assign sum_carry = sum_carry_reg;
  assign sum_nan   = sum_nan_reg;
  assign sum_pinf  = sum_pinf_reg;
  assign sum_ninf  = sum_ninf_reg;

endmodule
