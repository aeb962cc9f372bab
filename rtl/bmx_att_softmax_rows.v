`include "bmx_att_defs.vh"

module bmx_att_softmax_rows (
    input wire clk,
    input wire rst_n,

    // a new job clears its context
    input wire                      ctx_valid,
    input wire [`BMX_ATT_CTX_W-1:0] ctx_ctx,

    // the collected pass and its hand-over
    input wire                                 xfer,
    input wire [           `BMX_ATT_CTX_W-1:0] a_ctx,
    input wire                                 a_pass,
    input wire [`BMX_ATT_LANES*`BMX_ACC_W-1:0] a_max,
    input wire [           `BMX_ATT_LANES-1:0] a_fin,
    input wire [           `BMX_ATT_LANES-1:0] a_act,
    input wire [           `BMX_ATT_LANES-1:0] a_nan,

    // old and new maximum of the pass rows
    output wire [`BMX_ATT_LANES*`BMX_ACC_W-1:0] x_m_old,
    output wire [`BMX_ATT_LANES*`BMX_ACC_W-1:0] x_m_new,
    output wire [           `BMX_ATT_LANES-1:0] x_seen_old,
    output wire [           `BMX_ATT_LANES-1:0] x_ninf_old,

    // row sums: the read of a request and the write of its result
    input  wire [`BMX_ATT_CTX_W+`BMX_ATT_ROW_W-1:0] l_read_state,
    output wire [                   `BMX_ACC_W-1:0] l_read,
    input  wire                                     l_write,
    input  wire [`BMX_ATT_CTX_W+`BMX_ATT_ROW_W-1:0] l_write_state,
    input  wire [                   `BMX_ACC_W-1:0] l_write_value,

    // live row state of one context
    input  wire [          `BMX_ATT_CTX_W-1:0] st_head,
    output wire [`BMX_ATT_ROWS*`BMX_ACC_W-1:0] st_m,
    output wire [`BMX_ATT_ROWS*`BMX_ACC_W-1:0] st_l,
    output wire [           `BMX_ATT_ROWS-1:0] st_seen,
    output wire [           `BMX_ATT_ROWS-1:0] st_nan
);

  localparam ACC_W = `BMX_ACC_W;
  localparam LANES = `BMX_ATT_LANES;
  localparam LANE_W = `BMX_ATT_LANE_W;
  localparam ROWS = `BMX_ATT_ROWS;
  localparam ROW_W = `BMX_ATT_ROW_W;
  localparam CTX_W = `BMX_ATT_CTX_W;
  localparam CTXS = `BMX_ATT_CTXS;
  localparam STATES = CTXS * ROWS;
  localparam STATE_W = CTX_W + ROW_W;
  localparam [ACC_W-1:0] FP32_NEG_INF = `BMX_ATT_FP32_NEG_INF;

  // total order of FP32 values other than NaN, with -0 below +0
  function automatic [ACC_W-1:0] order_key;
    input [ACC_W-1:0] value;
    begin
      order_key = value[ACC_W-1] ? ~value : {1'b1, value[ACC_W-2:0]};
    end
  endfunction

  // row state of both contexts, cleared when a job is accepted
  reg [ACC_W-1:0] m_reg[0:STATES-1];
  reg [ACC_W-1:0] l_reg[0:STATES-1];
  reg [STATES-1:0] seen_reg;
  reg [STATES-1:0] nan_reg;
  reg [STATES-1:0] ninf_only_reg;

  // running maximum of the pass rows
  reg [LANES*ACC_W-1:0] m_old;
  reg [LANES*ACC_W-1:0] m_new;
  reg [LANES-1:0] seen_old;
  reg [LANES-1:0] ninf_old;

  always @(*) begin : max_logic
    integer index;
    reg [STATE_W-1:0] entry;
    reg [ACC_W-1:0] block_max;
    for (index = 0; index < LANES; index = index + 1) begin
      entry = {a_ctx, a_pass, index[LANE_W-1:0]};
      block_max = a_max[ACC_W*index+:ACC_W];
      m_old[ACC_W*index+:ACC_W] = m_reg[entry];
      seen_old[index] = seen_reg[entry];
      ninf_old[index] = ninf_only_reg[entry];
      // m is -inf until a row sees a finite score, so the first one wins
      m_new[ACC_W*index+:ACC_W] = (a_fin[index] && (order_key(block_max) > order_key(m_reg[entry])))
          ? block_max : m_reg[entry];
    end
  end

  genvar state;
  generate
    for (state = 0; state < STATES; state = state + 1) begin : g_state
      localparam integer STATE_CTX = state / ROWS;
      localparam integer STATE_PASS = (state / LANES) % 2;
      localparam integer STATE_LANE = state % LANES;
      wire clear = ctx_valid && (ctx_ctx == STATE_CTX[CTX_W-1:0]);
      wire update = xfer && (a_ctx == STATE_CTX[CTX_W-1:0]) && (a_pass == STATE_PASS[0]) &&
          a_act[STATE_LANE];

      always @(posedge clk) begin
        if (!rst_n) begin
          seen_reg[state]      <= 1'b0;
          nan_reg[state]       <= 1'b0;
          ninf_only_reg[state] <= 1'b0;
          m_reg[state]         <= FP32_NEG_INF;
        end else if (clear) begin
          seen_reg[state]      <= 1'b0;
          nan_reg[state]       <= 1'b0;
          ninf_only_reg[state] <= 1'b0;
          m_reg[state]         <= FP32_NEG_INF;
        end else if (update) begin
          seen_reg[state] <= 1'b1;
          nan_reg[state] <= nan_reg[state] || a_nan[STATE_LANE];
          ninf_only_reg[state] <= (!seen_reg[state] || ninf_only_reg[state]) && !a_fin[STATE_LANE];
          m_reg[state] <= m_new[ACC_W*STATE_LANE+:ACC_W];
        end
      end

      always @(posedge clk) begin
        if (!rst_n || clear) begin
          l_reg[state] <= {ACC_W{1'b0}};
        end else if (l_write && (l_write_state == state)) begin
          l_reg[state] <= l_write_value;
        end
      end
    end
  endgenerate

  genvar row;
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_st
      assign st_m[ACC_W*row+:ACC_W] = m_reg[{st_head, row[ROW_W-1:0]}];
      assign st_l[ACC_W*row+:ACC_W] = l_reg[{st_head, row[ROW_W-1:0]}];
      assign st_seen[row] = seen_reg[{st_head, row[ROW_W-1:0]}];
      assign st_nan[row] = nan_reg[{st_head, row[ROW_W-1:0]}] ||
          ninf_only_reg[{st_head, row[ROW_W-1:0]}];
    end
  endgenerate

  assign x_m_old = m_old;
  assign x_m_new = m_new;
  assign x_seen_old = seen_old;
  assign x_ninf_old = ninf_old;
  assign l_read = l_reg[l_read_state];

endmodule
