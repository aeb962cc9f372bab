`include "bmx_att_defs.vh"

module bmx_att_pv_mac #(
    parameter TAG_W = 8
) (
    input wire clk,
    input wire rst_n,
    input wire flush,

    // one position of a slice, in the cycle its V data arrives
    input wire                                       in_valid,
    input wire                                       in_first,
    input wire                                       in_last,
    input wire [                          TAG_W-1:0] in_tag,
    input wire [    `BMX_ATT_LANES*`BMX_ATT_P_W-1:0] in_p,
    input wire [                 `BMX_ATT_LANES-1:0] in_visible,
    input wire [                 `BMX_ATT_LANES-1:0] in_zero,
    input wire [                    `BMX_DATA_W-1:0] in_sig,
    input wire [`BMX_ATT_SLICE*`BMX_ATT_CLASS_W-1:0] in_class,
    input wire [  `BMX_ATT_SLICE*`BMX_ATT_EXP_W-1:0] in_exp,

    // block sums of the slice, held until the next slice is summed
    output wire                                                   hold_load,
    output wire [                                      TAG_W-1:0] hold_tag,
    output wire [`BMX_ATT_LANES*`BMX_ATT_SLICE*`BMX_ATT_PV_W-1:0] hold_sum,
    output wire [              `BMX_ATT_LANES*`BMX_ATT_SLICE-1:0] hold_nan,
    output wire [              `BMX_ATT_LANES*`BMX_ATT_SLICE-1:0] hold_pinf,
    output wire [              `BMX_ATT_LANES*`BMX_ATT_SLICE-1:0] hold_ninf,
    output wire [              `BMX_ATT_SLICE*`BMX_ATT_EXP_W-1:0] hold_exp,
    output wire                                                   busy
);

  localparam LANES = `BMX_ATT_LANES;
  localparam SLICE = `BMX_ATT_SLICE;
  localparam CELLS = LANES * SLICE;
  localparam P_W = `BMX_ATT_P_W;
  localparam SIG_W = `BMX_ATT_SIG_W;
  localparam PV_W = `BMX_ATT_PV_W;
  localparam PROD_W = P_W + SIG_W;
  localparam CLASS_W = `BMX_ATT_CLASS_W;
  localparam EXP_W = `BMX_ATT_EXP_W;

  // input registers
  reg                     r_valid_reg;
  reg                     r_first_reg;
  reg                     r_last_reg;
  reg [        TAG_W-1:0] r_tag_reg;
  reg [    LANES*P_W-1:0] r_p_reg;
  reg [        LANES-1:0] r_visible_reg;
  reg [        LANES-1:0] r_zero_reg;
  reg [  SLICE*SIG_W-1:0] r_sig_reg;
  reg [SLICE*CLASS_W-1:0] r_class_reg;
  reg [  SLICE*EXP_W-1:0] r_exp_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      r_valid_reg <= 1'b0;
    end else begin
      r_valid_reg <= in_valid;
    end
  end

  always @(posedge clk) begin
    r_first_reg   <= in_first;
    r_last_reg    <= in_last;
    r_tag_reg     <= in_tag;
    r_p_reg       <= in_p;
    r_visible_reg <= in_visible;
    r_zero_reg    <= in_zero;
    r_sig_reg     <= in_sig;
    r_class_reg   <= in_class;
    r_exp_reg     <= in_exp;
  end

  // products and special value flags
  reg                   m_valid_reg;
  reg                   m_first_reg;
  reg                   m_last_reg;
  reg [      TAG_W-1:0] m_tag_reg;
  reg [     PROD_W-1:0] m_prod_reg  [0:CELLS-1];
  reg [      CELLS-1:0] m_nan_reg;
  reg [      CELLS-1:0] m_pinf_reg;
  reg [      CELLS-1:0] m_ninf_reg;
  reg [SLICE*EXP_W-1:0] m_exp_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      m_valid_reg <= 1'b0;
    end else begin
      m_valid_reg <= r_valid_reg;
    end
  end

  always @(posedge clk) begin
    m_first_reg <= r_first_reg;
    m_last_reg  <= r_last_reg;
    m_tag_reg   <= r_tag_reg;
    m_exp_reg   <= r_exp_reg;
  end

  // sums of the slice so far, and the held sums of the previous slice
  reg                    s_load_reg;
  reg  [      TAG_W-1:0] s_tag_reg;
  reg  [       PV_W-1:0] s_sum_reg                         [0:CELLS-1];
  reg  [      CELLS-1:0] s_nan_reg;
  reg  [      CELLS-1:0] s_pinf_reg;
  reg  [      CELLS-1:0] s_ninf_reg;
  reg  [       PV_W-1:0] h_sum_reg                         [0:CELLS-1];
  reg  [      CELLS-1:0] h_nan_reg;
  reg  [      CELLS-1:0] h_pinf_reg;
  reg  [      CELLS-1:0] h_ninf_reg;
  reg  [SLICE*EXP_W-1:0] h_exp_reg;

  wire                   add = m_valid_reg;
  wire                   close = m_valid_reg && m_last_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      s_load_reg <= 1'b0;
    end else begin
      s_load_reg <= close;
    end
  end

  always @(posedge clk) begin
    if (close) begin
      s_tag_reg <= m_tag_reg;
      h_exp_reg <= m_exp_reg;
    end
  end

  genvar lane;
  genvar dim;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      for (dim = 0; dim < SLICE; dim = dim + 1) begin : g_dim
        localparam CELL = lane * SLICE + dim;
        wire [CLASS_W-1:0] kind = r_class_reg[CLASS_W*dim+:CLASS_W];
        wire infinite = (kind == `BMX_ATT_CLASS_PINF) || (kind == `BMX_ATT_CLASS_NINF);
        wire seen = r_visible_reg[lane];
        wire weighted = seen && !r_zero_reg[lane];

        // an infinite element meets p = 0 only at a score of -inf
        always @(posedge clk) begin
          m_prod_reg[CELL] <= $signed(
              {1'b0, r_p_reg[P_W*lane+:P_W]}
          ) * $signed(
              r_sig_reg[SIG_W*dim+:SIG_W]
          );
          m_nan_reg[CELL] <= seen && ((kind == `BMX_ATT_CLASS_NAN) ||
                                      (infinite && r_zero_reg[lane]));
          m_pinf_reg[CELL] <= weighted && (kind == `BMX_ATT_CLASS_PINF);
          m_ninf_reg[CELL] <= weighted && (kind == `BMX_ATT_CLASS_NINF);
        end

        wire [PV_W-1:0] prod_ext = {
          {(PV_W - PROD_W) {m_prod_reg[CELL][PROD_W-1]}}, m_prod_reg[CELL]
        };
        wire [PV_W-1:0] sum_next = m_first_reg ? prod_ext : (s_sum_reg[CELL] + prod_ext);
        wire nan_next = m_nan_reg[CELL] || (!m_first_reg && s_nan_reg[CELL]);
        wire pinf_next = m_pinf_reg[CELL] || (!m_first_reg && s_pinf_reg[CELL]);
        wire ninf_next = m_ninf_reg[CELL] || (!m_first_reg && s_ninf_reg[CELL]);

        always @(posedge clk) begin
          if (add) begin
            s_sum_reg[CELL]  <= sum_next;
            s_nan_reg[CELL]  <= nan_next;
            s_pinf_reg[CELL] <= pinf_next;
            s_ninf_reg[CELL] <= ninf_next;
          end
          if (close) begin
            h_sum_reg[CELL]  <= sum_next;
            h_nan_reg[CELL]  <= nan_next;
            h_pinf_reg[CELL] <= pinf_next;
            h_ninf_reg[CELL] <= ninf_next;
          end
        end

        assign hold_sum[PV_W*CELL+:PV_W] = h_sum_reg[CELL];
      end
    end
  endgenerate

  assign hold_load = s_load_reg;
  assign hold_tag  = s_tag_reg;
  assign hold_nan  = h_nan_reg;
  assign hold_pinf = h_pinf_reg;
  assign hold_ninf = h_ninf_reg;
  assign hold_exp  = h_exp_reg;
  assign busy      = r_valid_reg || m_valid_reg || s_load_reg;

endmodule
