`include "bmx_att_defs.vh"

module bmx_att_qk_lane (
    input wire clk,
    input wire rst_n,

    // one chunk: 16 query and 16 key integers with their classes
    input wire                                       in_valid,
    input wire                                       in_first,
    input wire                                       in_last,
    input wire [                    `BMX_DATA_W-1:0] in_q_sig,
    input wire [`BMX_ATT_SLICE*`BMX_ATT_CLASS_W-1:0] in_q_class,
    input wire [                 `BMX_ATT_SLICE-1:0] in_q_zero,
    input wire [                 `BMX_ATT_SLICE-1:0] in_q_sign,
    input wire [                    `BMX_DATA_W-1:0] in_k_sig,
    input wire [`BMX_ATT_SLICE*`BMX_ATT_CLASS_W-1:0] in_k_class,
    input wire [                 `BMX_ATT_SLICE-1:0] in_k_zero,
    input wire [                 `BMX_ATT_SLICE-1:0] in_k_sign,

    // the dot product of a position, seven cycles after its last chunk
    output wire                      out_valid,
    output wire [`BMX_ATT_DOT_W-1:0] out_dot,
    output wire                      out_nan,
    output wire                      out_pinf,
    output wire                      out_ninf,

    output wire busy
);

  localparam TERMS = `BMX_ATT_SLICE;
  localparam SIG_W = `BMX_ATT_SIG_W;
  localparam CLASS_W = `BMX_ATT_CLASS_W;
  localparam DOT_W = `BMX_ATT_DOT_W;
  localparam PROD_W = 2 * SIG_W - 1;
  localparam LO_W = DOT_W / 2;
  localparam HI_W = DOT_W - LO_W;

  // special products
  // Zeros and signs come from the elements, never from the aligned integers:
  // a tiny nonzero element can align to 0 and still turn an infinity into an
  // infinity of its own sign.
  reg [TERMS-1:0] term_nan;
  reg [TERMS-1:0] term_pinf;
  reg [TERMS-1:0] term_ninf;

  always @(*) begin : special_logic
    integer k;
    reg [CLASS_W-1:0] q_class;
    reg [CLASS_W-1:0] k_class;
    reg q_inf;
    reg k_inf;
    reg negative;
    for (k = 0; k < TERMS; k = k + 1) begin
      q_class = in_q_class[CLASS_W*k+:CLASS_W];
      k_class = in_k_class[CLASS_W*k+:CLASS_W];
      q_inf = (q_class == `BMX_ATT_CLASS_PINF) || (q_class == `BMX_ATT_CLASS_NINF);
      k_inf = (k_class == `BMX_ATT_CLASS_PINF) || (k_class == `BMX_ATT_CLASS_NINF);
      negative = in_q_sign[k] ^ in_k_sign[k];
      term_nan[k] = (q_class == `BMX_ATT_CLASS_NAN) || (k_class == `BMX_ATT_CLASS_NAN) ||
          (q_inf && in_k_zero[k]) || (k_inf && in_q_zero[k]);
      term_pinf[k] = (q_inf || k_inf) && !term_nan[k] && !negative;
      term_ninf[k] = (q_inf || k_inf) && !term_nan[k] && negative;
    end
  end

  // stage 1: products
  reg                    m_valid_reg;
  reg                    m_first_reg;
  reg                    m_last_reg;
  reg [TERMS*PROD_W-1:0] m_product_reg;
  reg [             2:0] m_special_reg;

  // both integers are below 2^15 in magnitude, so a product fits 31 bits
  always @(posedge clk) begin : product_logic
    integer k;
    /* verilator lint_off UNUSEDSIGNAL */
    reg [2*SIG_W-1:0] product;
    /* verilator lint_on UNUSEDSIGNAL */
    if (in_valid) begin
      for (k = 0; k < TERMS; k = k + 1) begin
        product = $signed(in_q_sig[SIG_W*k+:SIG_W]) * $signed(in_k_sig[SIG_W*k+:SIG_W]);
        m_product_reg[PROD_W*k+:PROD_W] <= product[PROD_W-1:0];
      end
      m_first_reg   <= in_first;
      m_last_reg    <= in_last;
      m_special_reg <= {|term_nan, |term_pinf, |term_ninf};
    end
  end

  // stages 2 to 5: one adder level each
  reg                    a1_valid_reg;
  reg                    a1_first_reg;
  reg                    a1_last_reg;
  reg [             2:0] a1_special_reg;
  reg [8*(PROD_W+1)-1:0] a1_sum_reg;
  reg                    a2_valid_reg;
  reg                    a2_first_reg;
  reg                    a2_last_reg;
  reg [             2:0] a2_special_reg;
  reg [4*(PROD_W+2)-1:0] a2_sum_reg;
  reg                    a3_valid_reg;
  reg                    a3_first_reg;
  reg                    a3_last_reg;
  reg [             2:0] a3_special_reg;
  reg [2*(PROD_W+3)-1:0] a3_sum_reg;
  reg                    a4_valid_reg;
  reg                    a4_first_reg;
  reg                    a4_last_reg;
  reg [             2:0] a4_special_reg;
  reg [      PROD_W+3:0] a4_sum_reg;

  always @(posedge clk) begin : tree_logic
    integer k;
    if (m_valid_reg) begin
      for (k = 0; k < 8; k = k + 1) begin
        a1_sum_reg[(PROD_W+1)*k+:PROD_W+1] <=
            {m_product_reg[PROD_W*(2*k)+PROD_W-1], m_product_reg[PROD_W*(2*k)+:PROD_W]} +
            {m_product_reg[PROD_W*(2*k+1)+PROD_W-1], m_product_reg[PROD_W*(2*k+1)+:PROD_W]};
      end
      a1_first_reg   <= m_first_reg;
      a1_last_reg    <= m_last_reg;
      a1_special_reg <= m_special_reg;
    end
    if (a1_valid_reg) begin
      for (k = 0; k < 4; k = k + 1) begin
        a2_sum_reg[(PROD_W+2)*k+:PROD_W+2] <=
            {a1_sum_reg[(PROD_W+1)*(2*k)+PROD_W], a1_sum_reg[(PROD_W+1)*(2*k)+:PROD_W+1]} +
            {a1_sum_reg[(PROD_W+1)*(2*k+1)+PROD_W], a1_sum_reg[(PROD_W+1)*(2*k+1)+:PROD_W+1]};
      end
      a2_first_reg   <= a1_first_reg;
      a2_last_reg    <= a1_last_reg;
      a2_special_reg <= a1_special_reg;
    end
    if (a2_valid_reg) begin
      for (k = 0; k < 2; k = k + 1) begin
        a3_sum_reg[(PROD_W+3)*k+:PROD_W+3] <=
            {a2_sum_reg[(PROD_W+2)*(2*k)+PROD_W+1], a2_sum_reg[(PROD_W+2)*(2*k)+:PROD_W+2]} +
            {a2_sum_reg[(PROD_W+2)*(2*k+1)+PROD_W+1], a2_sum_reg[(PROD_W+2)*(2*k+1)+:PROD_W+2]};
      end
      a3_first_reg   <= a2_first_reg;
      a3_last_reg    <= a2_last_reg;
      a3_special_reg <= a2_special_reg;
    end
    if (a3_valid_reg) begin
      a4_sum_reg <= {a3_sum_reg[PROD_W+2], a3_sum_reg[PROD_W+2:0]} +
          {a3_sum_reg[2*(PROD_W+3)-1], a3_sum_reg[PROD_W+3+:PROD_W+3]};
      a4_first_reg <= a3_first_reg;
      a4_last_reg <= a3_last_reg;
      a4_special_reg <= a3_special_reg;
    end
  end

  // stage 6: split-carry accumulation over the chunks of a position
  // The carry out of the low half is held for one cycle and enters the high
  // half with the next chunk, so the sum is {hi, lo} + (carry << LO_W).
  reg acc_valid_reg;
  reg acc_done_reg;
  reg [LO_W-1:0] acc_lo_reg;
  reg [HI_W-1:0] acc_hi_reg;
  reg acc_carry_reg;
  reg [2:0] acc_special_reg;

  wire [DOT_W-1:0] term = {{(DOT_W - PROD_W - 4) {a4_sum_reg[PROD_W+3]}}, a4_sum_reg};
  wire [LO_W-1:0] base_lo = a4_first_reg ? {LO_W{1'b0}} : acc_lo_reg;
  wire [HI_W-1:0] base_hi = a4_first_reg ? {HI_W{1'b0}} : acc_hi_reg;
  wire base_carry = !a4_first_reg && acc_carry_reg;
  wire [LO_W:0] lo_total = {1'b0, base_lo} + {1'b0, term[LO_W-1:0]};

  always @(posedge clk) begin
    if (a4_valid_reg) begin
      acc_lo_reg      <= lo_total[LO_W-1:0];
      acc_carry_reg   <= lo_total[LO_W];
      acc_hi_reg      <= base_hi + term[DOT_W-1:LO_W] + {{(HI_W - 1) {1'b0}}, base_carry};
      acc_special_reg <= (a4_first_reg ? 3'd0 : acc_special_reg) | a4_special_reg;
    end
  end

  // stage 7: the carry resolves
  reg             res_valid_reg;
  reg [DOT_W-1:0] res_dot_reg;
  reg [      2:0] res_special_reg;

  always @(posedge clk) begin
    if (acc_done_reg) begin
      res_dot_reg     <= {acc_hi_reg + {{(HI_W - 1) {1'b0}}, acc_carry_reg}, acc_lo_reg};
      res_special_reg <= acc_special_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      m_valid_reg   <= 1'b0;
      a1_valid_reg  <= 1'b0;
      a2_valid_reg  <= 1'b0;
      a3_valid_reg  <= 1'b0;
      a4_valid_reg  <= 1'b0;
      acc_valid_reg <= 1'b0;
      acc_done_reg  <= 1'b0;
      res_valid_reg <= 1'b0;
    end else begin
      m_valid_reg   <= in_valid;
      a1_valid_reg  <= m_valid_reg;
      a2_valid_reg  <= a1_valid_reg;
      a3_valid_reg  <= a2_valid_reg;
      a4_valid_reg  <= a3_valid_reg;
      acc_valid_reg <= a4_valid_reg;
      acc_done_reg  <= a4_valid_reg && a4_last_reg;
      res_valid_reg <= acc_done_reg;
    end
  end

  assign out_valid = res_valid_reg;
  assign out_dot = res_dot_reg;
  assign out_nan = res_special_reg[2];
  assign out_pinf = res_special_reg[1];
  assign out_ninf = res_special_reg[0];
  assign busy = m_valid_reg || a1_valid_reg || a2_valid_reg || a3_valid_reg || a4_valid_reg ||
      acc_valid_reg || res_valid_reg;

endmodule
