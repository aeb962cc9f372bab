`include "bmx_att_defs.vh"

module bmx_att_softmax_gather (
    input wire clk,
    input wire rst_n,

    input wire [`BMX_JOBS-1:0] poison,
    input wire                 flush,

    // a pass starting its issue, with its flags
    input wire                                     start,
    input wire [`BMX_ATT_LANES*`BMX_ATT_BLOCK-1:0] b_vis,
    input wire [`BMX_ATT_LANES*`BMX_ATT_BLOCK-1:0] b_zero,
    input wire [               `BMX_ATT_CTX_W-1:0] b_ctx,
    input wire                                     b_pass,
    input wire                                     b_last,
    input wire [                   `BMX_JOB_W-1:0] b_job,
    input wire [               `BMX_ATT_LANES-1:0] b_act,
    input wire [               `BMX_ATT_LANES-1:0] b_first,

    // exp2 results
    input wire [             `BMX_ATT_LANES-1:0] e_valid,
    input wire [           5*`BMX_ATT_LANES-1:0] e_tag,
    input wire [`BMX_ATT_LANES*`BMX_ATT_P_W-1:0] e_value,

    // the output buffer is free for the next pass
    output wire out_free,
    output wire out_empty,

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

    // row sums: the old l of a request and the new one, with the job end
    output wire [`BMX_ATT_CTX_W+`BMX_ATT_ROW_W-1:0] l_read_state,
    input  wire [                   `BMX_ACC_W-1:0] l_read,
    output wire                                     sum_valid,
    output wire [`BMX_ATT_CTX_W+`BMX_ATT_ROW_W+1:0] sum_tag,
    output wire [                   `BMX_ACC_W-1:0] sum_value,
    output wire                                     busy
);

  localparam LANES = `BMX_ATT_LANES;
  localparam LANE_W = `BMX_ATT_LANE_W;
  localparam BLOCK = `BMX_ATT_BLOCK;
  localparam BLOCK_W = `BMX_ATT_BLOCK_W;
  localparam ROW_W = `BMX_ATT_ROW_W;
  localparam CTX_W = `BMX_ATT_CTX_W;
  localparam JOB_W = `BMX_JOB_W;
  localparam P_W = `BMX_ATT_P_W;
  localparam PSUM_W = `BMX_ATT_PSUM_W;
  localparam ENTRIES = LANES * BLOCK;
  localparam STATE_W = CTX_W + ROW_W;
  localparam EXP2_LANES = LANES;
  localparam ITEMS = BLOCK + 1;
  localparam ITEM_W = 5;
  localparam [ITEM_W-1:0] ITEM_LAST = ITEMS - 1;

  // tag of the sum pipeline: final, write, context and row
  localparam SUM_TAG_W = 2 + STATE_W;

  localparam [1:0] OUT_EMPTY = 2'd0;
  localparam [1:0] OUT_FILLING = 2'd1;
  localparam [1:0] OUT_FULL = 2'd2;

  // output buffer, filled by the exp2 lanes
  reg [P_W-1:0] o_p_reg[0:ENTRIES-1];
  reg [P_W-1:0] o_corr_reg[0:LANES-1];
  reg [ENTRIES-1:0] o_vis_reg;
  reg [ENTRIES-1:0] o_zero_reg;
  reg [CTX_W-1:0] o_ctx_reg;
  reg o_pass_reg;
  reg o_last_reg;
  reg [JOB_W-1:0] o_job_reg;
  reg [LANES-1:0] o_act_reg;
  reg [LANES-1:0] o_first_reg;
  reg [1:0] out_state_reg;

  wire o_poisoned = poison[o_job_reg];
  wire p_fire = p_valid && p_ready;
  wire [EXP2_LANES-1:0] e_corr;
  wire [EXP2_LANES-1:0] e_row_done;
  wire o_complete = e_row_done[EXP2_LANES-1];

  assign out_free  = (out_state_reg == OUT_EMPTY) || p_fire;
  assign out_empty = (out_state_reg == OUT_EMPTY);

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
        o_vis_reg[index]  <= b_vis[(index%BLOCK)*LANES+index/BLOCK];
        o_zero_reg[index] <= b_zero[(index%BLOCK)*LANES+index/BLOCK];
      end
      o_ctx_reg   <= b_ctx;
      o_pass_reg  <= b_pass;
      o_last_reg  <= b_last;
      o_job_reg   <= b_job;
      o_act_reg   <= b_act;
      o_first_reg <= b_first;
    end
  end

  // probabilities, correction factors and block sums as they leave the lanes
  reg [   P_W-1:0] row_corr_reg[0:EXP2_LANES-1];
  reg [PSUM_W-1:0] psum_reg    [0:EXP2_LANES-1];

  genvar unit;
  generate
    for (unit = 0; unit < EXP2_LANES; unit = unit + 1) begin : g_collect
      localparam [LANE_W-1:0] LANE_ROW = unit;
      wire [ ITEM_W-1:0] item = e_tag[ITEM_W*unit+:ITEM_W];
      wire [    P_W-1:0] value = e_value[P_W*unit+:P_W];
      wire [BLOCK_W-1:0] position = item[BLOCK_W-1:0] - 1'b1;
      wire [ LANE_W-1:0] lane_row = LANE_ROW;
      assign e_corr[unit] = e_valid[unit] && (item == {ITEM_W{1'b0}});
      assign e_row_done[unit] = e_valid[unit] && (item == ITEM_LAST);

      always @(posedge clk) begin
        if (e_corr[unit]) begin
          o_corr_reg[lane_row] <= value;
          row_corr_reg[unit]   <= value;
          psum_reg[unit]       <= {PSUM_W{1'b0}};
        end else if (e_valid[unit]) begin
          o_p_reg[{lane_row, position}] <= value;
          psum_reg[unit] <= psum_reg[unit] + {{(PSUM_W - P_W) {1'b0}}, value};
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
        lreq_psum_next = psum_reg[index] + {{(PSUM_W - P_W) {1'b0}}, e_value[P_W*index+:P_W]};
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
      .in_sum   (l_read),
      .in_corr  (lreq_corr_reg),
      .in_psum  (lreq_psum_reg),
      .out_valid(sum_valid),
      .out_tag  (sum_tag),
      .out_sum  (sum_value),
      .busy     (sum_busy)
  );

  genvar lane;
  genvar pos;
  generate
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
  assign l_read_state = lreq_tag_reg[STATE_W-1:0];
  assign busy = lreq_valid_reg || sum_busy;

endmodule
