`include "bmx_att_defs.vh"

module bmx_att_softmax_issue (
    input wire clk,
    input wire rst_n,

    input wire [`BMX_JOBS-1:0] poison,
    input wire                 flush,

    // the collected pass and the row state it updates
    input wire                                                xfer,
    input wire [`BMX_ATT_LANES*`BMX_ATT_BLOCK*`BMX_ACC_W-1:0] a_score,
    input wire [           `BMX_ATT_LANES*`BMX_ATT_BLOCK-1:0] a_use,
    input wire [           `BMX_ATT_LANES*`BMX_ATT_BLOCK-1:0] a_vis,
    input wire [           `BMX_ATT_LANES*`BMX_ATT_BLOCK-1:0] a_zero,
    input wire [                          `BMX_ATT_CTX_W-1:0] a_ctx,
    input wire                                                a_pass,
    input wire                                                a_last,
    input wire [                              `BMX_JOB_W-1:0] a_job,
    input wire [                          `BMX_ATT_LANES-1:0] a_act,
    input wire [               `BMX_ATT_LANES*`BMX_ACC_W-1:0] x_m_old,
    input wire [               `BMX_ATT_LANES*`BMX_ACC_W-1:0] x_m_new,
    input wire [                          `BMX_ATT_LANES-1:0] x_seen_old,
    input wire [                          `BMX_ATT_LANES-1:0] x_ninf_old,

    // the pass buffer, and the start of its issue once the output buffer is free
    input  wire                                     out_free,
    output wire                                     b_valid,
    output wire                                     start,
    output wire                                     issuing,
    output wire [`BMX_ATT_LANES*`BMX_ATT_BLOCK-1:0] b_vis,
    output wire [`BMX_ATT_LANES*`BMX_ATT_BLOCK-1:0] b_zero,
    output wire [               `BMX_ATT_CTX_W-1:0] b_ctx,
    output wire                                     b_pass,
    output wire                                     b_last,
    output wire [                   `BMX_JOB_W-1:0] b_job,
    output wire [               `BMX_ATT_LANES-1:0] b_act,
    output wire [               `BMX_ATT_LANES-1:0] b_first,

    // exp2 results, item 0 the correction and items 1 to 16 the positions
    output wire [             `BMX_ATT_LANES-1:0] e_valid,
    output wire [           5*`BMX_ATT_LANES-1:0] e_tag,
    output wire [`BMX_ATT_LANES*`BMX_ATT_P_W-1:0] e_value,
    output wire [             `BMX_ATT_LANES-1:0] e_busy,
    output wire                                   lanes_busy
);

  localparam ACC_W = `BMX_ACC_W;
  localparam LANES = `BMX_ATT_LANES;
  localparam LANE_W = `BMX_ATT_LANE_W;
  localparam BLOCK = `BMX_ATT_BLOCK;
  localparam BLOCK_W = `BMX_ATT_BLOCK_W;
  localparam CTX_W = `BMX_ATT_CTX_W;
  localparam JOB_W = `BMX_JOB_W;
  localparam P_W = `BMX_ATT_P_W;
  localparam ENTRIES = LANES * BLOCK;
  localparam ENTRY_W = LANE_W + BLOCK_W;

  // one exp2 lane per row of a pass: the correction factor and then the 16
  // probabilities. Lane k starts k cycles after lane 0, so no two lanes
  // finish a row in the same cycle.
  localparam EXP2_LANES = LANES;
  localparam ITEMS = BLOCK + 1;
  localparam ITEM_W = 5;
  localparam COUNT_W = 6;
  localparam [COUNT_W-1:0] ISSUE_LAST = ITEMS + EXP2_LANES - 2;
  localparam EXP2_TAG_W = ITEM_W;

  // pass waiting for the exp2 lanes
  reg  [  ACC_W-1:0] b_score_reg                                          [0:ENTRIES-1];
  reg  [ENTRIES-1:0] b_use_reg;
  reg  [ENTRIES-1:0] b_vis_reg;
  reg  [ENTRIES-1:0] b_zero_reg;
  reg  [  CTX_W-1:0] b_ctx_reg;
  reg                b_pass_reg;
  reg                b_last_reg;
  reg  [  JOB_W-1:0] b_job_reg;
  reg  [  ACC_W-1:0] b_m_new_reg                                          [  0:LANES-1];
  reg  [  ACC_W-1:0] b_m_old_reg                                          [  0:LANES-1];
  reg  [  LANES-1:0] b_act_reg;
  reg  [  LANES-1:0] b_first_reg;
  reg  [  LANES-1:0] b_kill_reg;

  reg                b_valid_reg;
  reg                issuing_reg;
  reg  [COUNT_W-1:0] count_reg;

  wire               b_poisoned = poison[b_job_reg];
  wire               b_drop = b_valid_reg && !issuing_reg && b_poisoned;
  wire               issue_end = issuing_reg && (count_reg == ISSUE_LAST);

  assign start = b_valid_reg && !issuing_reg && !b_poisoned && out_free;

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
        b_score_reg[index] <= a_score[ACC_W*index+:ACC_W];
      end
      for (index = 0; index < LANES; index = index + 1) begin
        b_m_new_reg[index] <= x_m_new[ACC_W*index+:ACC_W];
        b_m_old_reg[index] <= x_m_old[ACC_W*index+:ACC_W];
      end
      b_use_reg   <= a_use;
      b_vis_reg   <= a_vis;
      b_zero_reg  <= a_zero;
      b_ctx_reg   <= a_ctx;
      b_pass_reg  <= a_pass;
      b_last_reg  <= a_last;
      b_job_reg   <= a_job;
      b_act_reg   <= a_act;
      b_first_reg <= a_act & ~x_seen_old;
      // c is needed only for a row with an earlier finite maximum
      b_kill_reg  <= ~(a_act & x_seen_old & ~x_ninf_old);
    end
  end

  // issue into the exp2 lanes
  reg [EXP2_LANES-1:0] x_valid_reg;
  reg [EXP2_TAG_W-1:0] x_tag_reg   [0:EXP2_LANES-1];
  reg [EXP2_LANES-1:0] x_kill_reg;
  reg [     ACC_W-1:0] x_high_reg  [0:EXP2_LANES-1];
  reg [     ACC_W-1:0] x_low_reg   [0:EXP2_LANES-1];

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
          .out_tag  (e_tag[EXP2_TAG_W*unit+:EXP2_TAG_W]),
          .out_value(e_value[P_W*unit+:P_W]),
          .busy     (e_busy[unit])
      );
    end
  endgenerate

  assign b_valid = b_valid_reg;
  assign issuing = issuing_reg;
  assign b_vis = b_vis_reg;
  assign b_zero = b_zero_reg;
  assign b_ctx = b_ctx_reg;
  assign b_pass = b_pass_reg;
  assign b_last = b_last_reg;
  assign b_job = b_job_reg;
  assign b_act = b_act_reg;
  assign b_first = b_first_reg;
  assign lanes_busy = |x_valid_reg;

endmodule
