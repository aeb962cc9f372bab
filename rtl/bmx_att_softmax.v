`include "bmx_att_defs.vh"

module bmx_att_softmax (
    input wire clk,
    input wire rst_n,

    // job context
    input wire                       ctx_valid,
    input wire [ `BMX_ATT_CTX_W-1:0] ctx_ctx,
    input wire [     `BMX_JOB_W-1:0] ctx_job,
    /* verilator lint_off UNUSEDSIGNAL */  // no descriptor field changes the softmax
    input wire [`BMX_ATT_DESC_W-1:0] ctx_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [      `BMX_JOBS-1:0] poison,
    input wire                       flush,

    // scores
    input  wire                                       sc_valid,
    output wire                                       sc_ready,
    input  wire [                 `BMX_ATT_CTX_W-1:0] sc_ctx,
    input  wire                                       sc_pass,
    /* verilator lint_off UNUSEDSIGNAL */  // positions come in order, the checker compares them
    input  wire [               `BMX_ATT_BLOCK_W-1:0] sc_pos,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [      `BMX_ATT_LANES*`BMX_ACC_W-1:0] sc_score,
    input  wire [`BMX_ATT_LANES*`BMX_ATT_CLASS_W-1:0] sc_class,
    input  wire [                 `BMX_ATT_LANES-1:0] sc_visible,
    input  wire                                       sc_job_last,

    // probabilities
    output wire                                                  p_valid,
    input  wire                                                  p_ready,
    output wire [                            `BMX_ATT_CTX_W-1:0] p_ctx,
    output wire                                                  p_pass,
    output wire [`BMX_ATT_LANES*`BMX_ATT_BLOCK*`BMX_ATT_P_W-1:0] p_value,
    output wire [               `BMX_ATT_LANES*`BMX_ATT_P_W-1:0] p_corr,
    output wire [                            `BMX_ATT_LANES-1:0] p_active,
    output wire [                            `BMX_ATT_LANES-1:0] p_first,
    output wire [             `BMX_ATT_LANES*`BMX_ATT_BLOCK-1:0] p_visible,
    output wire [             `BMX_ATT_LANES*`BMX_ATT_BLOCK-1:0] p_zero,
    output wire                                                  p_job_last,

    // row statistics
    output wire                                st_valid,
    input  wire                                st_ready,
    output wire [          `BMX_ATT_CTX_W-1:0] st_ctx,
    output wire [`BMX_ATT_ROWS*`BMX_ACC_W-1:0] st_m,
    output wire [`BMX_ATT_ROWS*`BMX_ACC_W-1:0] st_l,
    output wire [           `BMX_ATT_ROWS-1:0] st_seen,
    output wire [           `BMX_ATT_ROWS-1:0] st_nan,

    output wire softmax_idle
);

  localparam ACC_W = `BMX_ACC_W;
  localparam LANES = `BMX_ATT_LANES;
  localparam LANE_W = `BMX_ATT_LANE_W;
  localparam BLOCK = `BMX_ATT_BLOCK;
  localparam BLOCK_W = `BMX_ATT_BLOCK_W;
  localparam ROWS = `BMX_ATT_ROWS;
  localparam ROW_W = `BMX_ATT_ROW_W;
  localparam CTX_W = `BMX_ATT_CTX_W;
  localparam CTXS = `BMX_ATT_CTXS;
  localparam JOB_W = `BMX_JOB_W;
  localparam CLASS_W = `BMX_ATT_CLASS_W;
  localparam P_W = `BMX_ATT_P_W;
  localparam PSUM_W = `BMX_ATT_PSUM_W;
  localparam ENTRIES = LANES * BLOCK;
  localparam ENTRY_W = LANE_W + BLOCK_W;
  localparam STATES = CTXS * ROWS;
  localparam STATE_W = CTX_W + ROW_W;
  localparam [ACC_W-1:0] FP32_NEG_INF = `BMX_ATT_FP32_NEG_INF;

  // one exp2 lane per row of a pass: the correction factor and then the 16
  // probabilities. Lane k starts k cycles after lane 0, so no two lanes
  // finish a row in the same cycle.
  localparam EXP2_LANES = LANES;
  localparam ITEMS = BLOCK + 1;
  localparam ITEM_W = 5;
  localparam COUNT_W = 6;
  localparam [COUNT_W-1:0] ISSUE_LAST = ITEMS + EXP2_LANES - 2;
  localparam [ITEM_W-1:0] ITEM_LAST = ITEMS - 1;
  localparam EXP2_TAG_W = ITEM_W;

  // tag of the sum pipeline: final, write, context and row
  localparam SUM_TAG_W = 2 + STATE_W;

  // output buffer
  localparam [1:0] OUT_EMPTY = 2'd0;
  localparam [1:0] OUT_FILLING = 2'd1;
  localparam [1:0] OUT_FULL = 2'd2;

  // total order of FP32 values other than NaN, with -0 below +0
  function automatic [ACC_W-1:0] order_key;
    input [ACC_W-1:0] value;
    begin
      order_key = value[ACC_W-1] ? ~value : {1'b1, value[ACC_W-2:0]};
    end
  endfunction

  // job tag of each context
  reg [JOB_W-1:0] job_reg[0:CTXS-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      job_reg[0] <= {JOB_W{1'b0}};
      job_reg[1] <= {JOB_W{1'b0}};
    end else if (ctx_valid) begin
      job_reg[ctx_ctx] <= ctx_job;
    end
  end

  // score collection
  reg  [  ACC_W-1:0] a_score_reg                                       [0:ENTRIES-1];
  reg  [ENTRIES-1:0] a_use_reg;
  reg  [ENTRIES-1:0] a_vis_reg;
  reg  [ENTRIES-1:0] a_zero_reg;
  reg  [  BLOCK_W:0] a_count_reg;
  reg  [  CTX_W-1:0] a_ctx_reg;
  reg                a_pass_reg;
  reg                a_last_reg;
  reg  [  JOB_W-1:0] a_job_reg;
  reg  [  ACC_W-1:0] a_max_reg                                         [  0:LANES-1];
  reg  [  LANES-1:0] a_fin_reg;
  reg  [  LANES-1:0] a_act_reg;
  reg  [  LANES-1:0] a_nan_reg;

  // collection control
  wire               a_full = (a_count_reg == BLOCK[BLOCK_W:0]);
  wire               a_empty = (a_count_reg == {(BLOCK_W + 1) {1'b0}});
  wire               a_drop = !a_empty && poison[a_job_reg];
  wire               sc_fire = sc_valid && sc_ready;
  wire               take = sc_fire && !poison[job_reg[sc_ctx]];

  reg                b_valid_reg;
  wire               xfer = a_full && !a_drop && !b_valid_reg;

  // score classes from the kind field and the bits, so an overflowed score
  // counts as infinite whatever its kind says
  reg  [  LANES-1:0] in_nan;
  reg  [  LANES-1:0] in_pinf;
  reg  [  LANES-1:0] in_ninf;
  reg  [  LANES-1:0] in_use;

  always @(*) begin : class_logic
    integer index;
    reg [ACC_W-1:0] score;
    reg [CLASS_W-1:0] kind;
    reg special;
    reg bits_nan;
    reg bits_inf;
    for (index = 0; index < LANES; index = index + 1) begin
      score = sc_score[ACC_W*index+:ACC_W];
      kind = sc_class[CLASS_W*index+:CLASS_W];
      special = &score[ACC_W-2:ACC_W-9];
      bits_nan = special && (|score[ACC_W-10:0]);
      bits_inf = special && !(|score[ACC_W-10:0]);
      in_nan[index] = (kind == `BMX_ATT_CLASS_NAN) || bits_nan;
      in_pinf[index] = !in_nan[index] && ((kind == `BMX_ATT_CLASS_PINF) ||
                                        (bits_inf && !score[ACC_W-1]));
      in_ninf[index] = !in_nan[index] && !in_pinf[index] && ((kind == `BMX_ATT_CLASS_NINF) ||
                                                          (bits_inf && score[ACC_W-1]));
      in_use[index] = sc_visible[index] && !in_nan[index] && !in_pinf[index] && !in_ninf[index];
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      a_count_reg <= {(BLOCK_W + 1) {1'b0}};
    end else if (a_drop || xfer) begin
      a_count_reg <= {(BLOCK_W + 1) {1'b0}};
    end else if (take) begin
      a_count_reg <= a_count_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (take && a_empty) begin
      a_ctx_reg  <= sc_ctx;
      a_pass_reg <= sc_pass;
      a_last_reg <= sc_job_last;
      a_job_reg  <= job_reg[sc_ctx];
    end
  end

  genvar lane;
  genvar pos;
  generate
    for (pos = 0; pos < BLOCK; pos = pos + 1) begin : g_a_pos
      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_a_lane
        always @(posedge clk) begin
          if (take && (a_count_reg[BLOCK_W-1:0] == pos)) begin
            a_score_reg[pos*LANES+lane] <= sc_score[ACC_W*lane+:ACC_W];
            a_use_reg[pos*LANES+lane]   <= in_use[lane];
            a_vis_reg[pos*LANES+lane]   <= sc_visible[lane];
            a_zero_reg[pos*LANES+lane]  <= sc_visible[lane] && in_ninf[lane];
          end
        end
      end
    end

    // block maximum over finite visible scores
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_a_max
      wire [ACC_W-1:0] score = sc_score[ACC_W*lane+:ACC_W];
      wire higher = !a_fin_reg[lane] || (order_key(score) > order_key(a_max_reg[lane]));
      wire bad = sc_visible[lane] && (in_nan[lane] || in_pinf[lane]);

      always @(posedge clk) begin
        if (take) begin
          if (a_empty) begin
            a_max_reg[lane] <= score;
            a_fin_reg[lane] <= in_use[lane];
            a_act_reg[lane] <= sc_visible[lane];
            a_nan_reg[lane] <= bad;
          end else begin
            if (in_use[lane] && higher) begin
              a_max_reg[lane] <= score;
            end
            a_fin_reg[lane] <= a_fin_reg[lane] || in_use[lane];
            a_act_reg[lane] <= a_act_reg[lane] || sc_visible[lane];
            a_nan_reg[lane] <= a_nan_reg[lane] || bad;
          end
        end
      end
    end
  endgenerate

  assign sc_ready = !a_full;

  // row state of both contexts, cleared when a job is accepted
  reg [ACC_W-1:0] m_reg[0:STATES-1];
  reg [ACC_W-1:0] l_reg[0:STATES-1];
  reg [STATES-1:0] seen_reg;
  reg [STATES-1:0] nan_reg;
  reg [STATES-1:0] ninf_only_reg;

  // running maximum of the pass rows
  reg [ACC_W-1:0] x_m_old[0:LANES-1];
  reg [ACC_W-1:0] x_m_new[0:LANES-1];
  reg [LANES-1:0] x_seen_old;
  reg [LANES-1:0] x_ninf_old;

  always @(*) begin : max_logic
    integer index;
    reg [STATE_W-1:0] entry;
    for (index = 0; index < LANES; index = index + 1) begin
      entry = {a_ctx_reg, a_pass_reg, index[LANE_W-1:0]};
      x_m_old[index] = m_reg[entry];
      x_seen_old[index] = seen_reg[entry];
      x_ninf_old[index] = ninf_only_reg[entry];
      // m is -inf until a row sees a finite score, so the first one wins
      x_m_new[index] = (a_fin_reg[index] && (order_key(a_max_reg[index]) > order_key(x_m_old[index])
                        )) ? a_max_reg[index] : x_m_old[index];
    end
  end

  // sum pipeline result
  wire                 sum_valid;
  wire [SUM_TAG_W-1:0] sum_tag;
  wire [    ACC_W-1:0] sum_value;
  wire                 sum_write = sum_valid && sum_tag[SUM_TAG_W-2];
  wire [  STATE_W-1:0] sum_state = sum_tag[STATE_W-1:0];

  genvar state;
  generate
    for (state = 0; state < STATES; state = state + 1) begin : g_state
      localparam integer STATE_CTX = state / ROWS;
      localparam integer STATE_PASS = (state / LANES) % 2;
      localparam integer STATE_LANE = state % LANES;
      wire clear = ctx_valid && (ctx_ctx == STATE_CTX[CTX_W-1:0]);
      wire update = xfer && (a_ctx_reg == STATE_CTX[CTX_W-1:0]) && (a_pass_reg == STATE_PASS[0]) &&
          a_act_reg[STATE_LANE];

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
          nan_reg[state] <= nan_reg[state] || a_nan_reg[STATE_LANE];
          ninf_only_reg[state] <= (!seen_reg[state] || ninf_only_reg[state]) &&
              !a_fin_reg[STATE_LANE];
          m_reg[state] <= x_m_new[STATE_LANE];
        end
      end

      always @(posedge clk) begin
        if (!rst_n || clear) begin
          l_reg[state] <= {ACC_W{1'b0}};
        end else if (sum_write && (sum_state == state)) begin
          l_reg[state] <= sum_value;
        end
      end
    end
  endgenerate

  // pass waiting for the exp2 lanes
  reg  [  ACC_W-1:0] b_score_reg                                                  [0:ENTRIES-1];
  reg  [ENTRIES-1:0] b_use_reg;
  reg  [ENTRIES-1:0] b_vis_reg;
  reg  [ENTRIES-1:0] b_zero_reg;
  reg  [  CTX_W-1:0] b_ctx_reg;
  reg                b_pass_reg;
  reg                b_last_reg;
  reg  [  JOB_W-1:0] b_job_reg;
  reg  [  ACC_W-1:0] b_m_new_reg                                                  [  0:LANES-1];
  reg  [  ACC_W-1:0] b_m_old_reg                                                  [  0:LANES-1];
  reg  [  LANES-1:0] b_act_reg;
  reg  [  LANES-1:0] b_first_reg;
  reg  [  LANES-1:0] b_kill_reg;

  reg                issuing_reg;
  reg  [COUNT_W-1:0] count_reg;
  reg  [        1:0] out_state_reg;
  reg  [  JOB_W-1:0] o_job_reg;

  wire               o_poisoned = poison[o_job_reg];
  wire               p_fire = p_valid && p_ready;
  wire               o_free = (out_state_reg == OUT_EMPTY) || p_fire;
  wire               b_poisoned = poison[b_job_reg];
  wire               start = b_valid_reg && !issuing_reg && !b_poisoned && o_free;
  wire               b_drop = b_valid_reg && !issuing_reg && b_poisoned;
  wire               issue_end = issuing_reg && (count_reg == ISSUE_LAST);

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      b_valid_reg <= 1'b0;
      issuing_reg <= 1'b0;
      count_reg   <= {COUNT_W{1'b0}};
    end else begin
      if (xfer) begin
        b_valid_reg <= 1'b1;
      end else if (issue_end || b_drop) begin
        b_valid_reg <= 1'b0;
      end
      if (start) begin
        issuing_reg <= 1'b1;
        count_reg   <= {COUNT_W{1'b0}};
      end else if (issue_end) begin
        issuing_reg <= 1'b0;
      end else if (issuing_reg) begin
        count_reg <= count_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin : b_load
    integer index;
    if (xfer) begin
      for (index = 0; index < ENTRIES; index = index + 1) begin
        b_score_reg[index] <= a_score_reg[index];
      end
      for (index = 0; index < LANES; index = index + 1) begin
        b_m_new_reg[index] <= x_m_new[index];
        b_m_old_reg[index] <= x_m_old[index];
      end
      b_use_reg   <= a_use_reg;
      b_vis_reg   <= a_vis_reg;
      b_zero_reg  <= a_zero_reg;
      b_ctx_reg   <= a_ctx_reg;
      b_pass_reg  <= a_pass_reg;
      b_last_reg  <= a_last_reg;
      b_job_reg   <= a_job_reg;
      b_act_reg   <= a_act_reg;
      b_first_reg <= a_act_reg & ~x_seen_old;
      // c is needed only for a row with an earlier finite maximum
      b_kill_reg  <= ~(a_act_reg & x_seen_old & ~x_ninf_old);
    end
  end

  // issue into the exp2 lanes
  reg  [EXP2_LANES-1:0] x_valid_reg;
  reg  [EXP2_TAG_W-1:0] x_tag_reg   [0:EXP2_LANES-1];
  reg  [EXP2_LANES-1:0] x_kill_reg;
  reg  [     ACC_W-1:0] x_high_reg  [0:EXP2_LANES-1];
  reg  [     ACC_W-1:0] x_low_reg   [0:EXP2_LANES-1];

  wire [EXP2_LANES-1:0] e_valid;
  wire [EXP2_TAG_W-1:0] e_tag       [0:EXP2_LANES-1];
  wire [       P_W-1:0] e_value     [0:EXP2_LANES-1];
  wire [EXP2_LANES-1:0] e_busy;

  genvar unit;
  generate
    for (unit = 0; unit < EXP2_LANES; unit = unit + 1) begin : g_exp2
      localparam [COUNT_W-1:0] LANE_START = unit;
      localparam [LANE_W-1:0] LANE_ROW = unit;

      // the count wraps past the end before a lane starts
      wire [COUNT_W-1:0] local_count = count_reg - LANE_START;
      wire on = issuing_reg && (local_count < ITEMS);
      wire [ITEM_W-1:0] item = local_count[ITEM_W-1:0];
      wire [LANE_W-1:0] lane_row = LANE_ROW;
      wire [BLOCK_W-1:0] position = item[BLOCK_W-1:0] - 1'b1;
      wire [ENTRY_W-1:0] entry = {position, lane_row};
      wire corr = (item == {ITEM_W{1'b0}});

      always @(posedge clk) begin
        if (!rst_n || flush) begin
          x_valid_reg[unit] <= 1'b0;
        end else begin
          x_valid_reg[unit] <= on;
        end
      end

      always @(posedge clk) begin
        x_tag_reg[unit]  <= item;
        x_kill_reg[unit] <= corr ? b_kill_reg[lane_row] : !b_use_reg[entry];
        x_high_reg[unit] <= b_m_new_reg[lane_row];
        x_low_reg[unit]  <= corr ? b_m_old_reg[lane_row] : b_score_reg[entry];
      end

      bmx_att_softmax_exp2 #(
          .TAG_W(EXP2_TAG_W)
      ) u_exp2 (
          .clk      (clk),
          .rst_n    (rst_n),
          .flush    (flush),
          .in_valid (x_valid_reg[unit]),
          .in_tag   (x_tag_reg[unit]),
          .in_kill  (x_kill_reg[unit]),
          .in_high  (x_high_reg[unit]),
          .in_low   (x_low_reg[unit]),
          .out_valid(e_valid[unit]),
          .out_tag  (e_tag[unit]),
          .out_value(e_value[unit]),
          .busy     (e_busy[unit])
      );
    end
  endgenerate

  // output buffer, filled by the exp2 lanes
  reg [P_W-1:0] o_p_reg[0:ENTRIES-1];
  reg [P_W-1:0] o_corr_reg[0:LANES-1];
  reg [ENTRIES-1:0] o_vis_reg;
  reg [ENTRIES-1:0] o_zero_reg;
  reg [CTX_W-1:0] o_ctx_reg;
  reg o_pass_reg;
  reg o_last_reg;
  reg [LANES-1:0] o_act_reg;
  reg [LANES-1:0] o_first_reg;

  wire [EXP2_LANES-1:0] e_corr;
  wire [EXP2_LANES-1:0] e_row_done;
  wire o_complete = e_row_done[EXP2_LANES-1];

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      out_state_reg <= OUT_EMPTY;
    end else if (start) begin
      out_state_reg <= OUT_FILLING;
    end else if (o_complete) begin
      out_state_reg <= OUT_FULL;
    end else if (p_fire || ((out_state_reg == OUT_FULL) && o_poisoned)) begin
      out_state_reg <= OUT_EMPTY;
    end
  end

  always @(posedge clk) begin : o_load
    integer index;
    if (start) begin
      for (index = 0; index < ENTRIES; index = index + 1) begin
        // lane-major at the port, position-major in the collection
        o_vis_reg[index]  <= b_vis_reg[(index%BLOCK)*LANES+index/BLOCK];
        o_zero_reg[index] <= b_zero_reg[(index%BLOCK)*LANES+index/BLOCK];
      end
      o_ctx_reg   <= b_ctx_reg;
      o_pass_reg  <= b_pass_reg;
      o_last_reg  <= b_last_reg;
      o_job_reg   <= b_job_reg;
      o_act_reg   <= b_act_reg;
      o_first_reg <= b_first_reg;
    end
  end

  // probabilities, correction factors and block sums as they leave the lanes
  reg [   P_W-1:0] row_corr_reg[0:EXP2_LANES-1];
  reg [PSUM_W-1:0] psum_reg    [0:EXP2_LANES-1];

  generate
    for (unit = 0; unit < EXP2_LANES; unit = unit + 1) begin : g_collect
      localparam [LANE_W-1:0] LANE_ROW = unit;
      wire [ ITEM_W-1:0] item = e_tag[unit];
      wire [BLOCK_W-1:0] position = item[BLOCK_W-1:0] - 1'b1;
      wire [ LANE_W-1:0] lane_row = LANE_ROW;
      assign e_corr[unit] = e_valid[unit] && (item == {ITEM_W{1'b0}});
      assign e_row_done[unit] = e_valid[unit] && (item == ITEM_LAST);

      always @(posedge clk) begin
        if (e_corr[unit]) begin
          o_corr_reg[lane_row] <= e_value[unit];
          row_corr_reg[unit]   <= e_value[unit];
          psum_reg[unit]       <= {PSUM_W{1'b0}};
        end else if (e_valid[unit]) begin
          o_p_reg[{lane_row, position}] <= e_value[unit];
          psum_reg[unit] <= psum_reg[unit] + {{(PSUM_W - P_W) {1'b0}}, e_value[unit]};
        end
      end
    end
  endgenerate

  // one finished row per cycle at most goes to the sum pipeline
  reg                 lreq_valid_reg;
  reg [SUM_TAG_W-1:0] lreq_tag_reg;
  reg                 lreq_first_reg;
  reg [      P_W-1:0] lreq_corr_reg;
  reg [   PSUM_W-1:0] lreq_psum_reg;

  reg [SUM_TAG_W-1:0] lreq_tag_next;
  reg                 lreq_first_next;
  reg [      P_W-1:0] lreq_corr_next;
  reg [   PSUM_W-1:0] lreq_psum_next;

  always @(*) begin : lreq_logic
    integer index;
    reg [LANE_W-1:0] lane_row;
    lreq_tag_next   = {SUM_TAG_W{1'b0}};
    lreq_first_next = 1'b0;
    lreq_corr_next  = {P_W{1'b0}};
    lreq_psum_next  = {PSUM_W{1'b0}};
    for (index = 0; index < EXP2_LANES; index = index + 1) begin
      lane_row = index[LANE_W-1:0];
      if (e_row_done[index]) begin
        lreq_tag_next = {
          o_last_reg && (index == EXP2_LANES - 1),
          o_act_reg[lane_row],
          o_ctx_reg,
          o_pass_reg,
          lane_row
        };
        lreq_first_next = o_first_reg[lane_row];
        lreq_corr_next = row_corr_reg[index];
        lreq_psum_next = psum_reg[index] + {{(PSUM_W - P_W) {1'b0}}, e_value[index]};
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      lreq_valid_reg <= 1'b0;
    end else begin
      lreq_valid_reg <= |e_row_done;
    end
  end

  always @(posedge clk) begin
    lreq_tag_reg   <= lreq_tag_next;
    lreq_first_reg <= lreq_first_next;
    lreq_corr_reg  <= lreq_corr_next;
    lreq_psum_reg  <= lreq_psum_next;
  end

  wire sum_busy;

  bmx_att_softmax_sum #(
      .TAG_W(SUM_TAG_W)
  ) u_sum (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (lreq_valid_reg),
      .in_tag   (lreq_tag_reg),
      .in_first (lreq_first_reg),
      .in_sum   (l_reg[lreq_tag_reg[STATE_W-1:0]]),
      .in_corr  (lreq_corr_reg),
      .in_psum  (lreq_psum_reg),
      .out_valid(sum_valid),
      .out_tag  (sum_tag),
      .out_sum  (sum_value),
      .busy     (sum_busy)
  );

  // statistics of finished jobs, in job order
  wire             st_push = sum_valid && sum_tag[SUM_TAG_W-1];
  /* verilator lint_off UNUSEDSIGNAL */  // two contexts never overfill it, the checker watches it
  wire             st_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire             st_head_valid;
  wire [CTX_W-1:0] st_head;
  wire             st_poisoned = poison[job_reg[st_head]];
  /* verilator lint_off UNUSEDSIGNAL */  // the level is watched by the checker only
  wire [      1:0] st_level;
  /* verilator lint_on UNUSEDSIGNAL */

  bmx_fifo #(
      .WIDTH(CTX_W),
      .DEPTH(CTXS),
      .PTR_W(1)
  ) u_st_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .flush  (flush),
      .s_valid(st_push),
      .s_ready(st_push_ready),
      .s_data (sum_tag[STATE_W-1:ROW_W]),
      .m_valid(st_head_valid),
      .m_ready(st_ready || st_poisoned),
      .m_data (st_head),
      .level  (st_level)
  );

  assign st_valid = st_head_valid && !st_poisoned;
  assign st_ctx   = st_head;

  genvar row;
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_st
      assign st_m[ACC_W*row+:ACC_W] = m_reg[{st_head, row[ROW_W-1:0]}];
      assign st_l[ACC_W*row+:ACC_W] = l_reg[{st_head, row[ROW_W-1:0]}];
      assign st_seen[row] = seen_reg[{st_head, row[ROW_W-1:0]}];
      assign st_nan[row] = nan_reg[{st_head, row[ROW_W-1:0]}] ||
          ninf_only_reg[{st_head, row[ROW_W-1:0]}];
    end

    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_p_lane
      for (pos = 0; pos < BLOCK; pos = pos + 1) begin : g_p_pos
        assign p_value[P_W*(lane*BLOCK+pos)+:P_W] = o_p_reg[lane*BLOCK+pos];
      end
      assign p_corr[P_W*lane+:P_W] = o_corr_reg[lane];
    end
  endgenerate

  assign p_valid = (out_state_reg == OUT_FULL) && !o_poisoned;
  assign p_ctx = o_ctx_reg;
  assign p_pass = o_pass_reg;
  assign p_active = o_act_reg;
  assign p_first = o_first_reg;
  assign p_visible = o_vis_reg;
  assign p_zero = o_zero_reg;
  assign p_job_last = o_last_reg;

  assign softmax_idle = a_empty && !b_valid_reg && !issuing_reg &&
      (out_state_reg == OUT_EMPTY) && !(|x_valid_reg) && !(|e_busy) && !lreq_valid_reg &&
      !sum_busy && !st_head_valid;

endmodule
