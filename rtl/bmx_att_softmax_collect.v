`include "bmx_att_defs.vh"

module bmx_att_softmax_collect (
    input wire clk,
    input wire rst_n,

    input wire [`BMX_JOBS-1:0] poison,
    input wire                 flush,

    // scores, with the job tag of their context
    input  wire                                       sc_valid,
    output wire                                       sc_ready,
    input  wire [                 `BMX_ATT_CTX_W-1:0] sc_ctx,
    input  wire                                       sc_pass,
    input  wire [      `BMX_ATT_LANES*`BMX_ACC_W-1:0] sc_score,
    input  wire [`BMX_ATT_LANES*`BMX_ATT_CLASS_W-1:0] sc_class,
    input  wire [                 `BMX_ATT_LANES-1:0] sc_visible,
    input  wire                                       sc_job_last,
    input  wire [                     `BMX_JOB_W-1:0] sc_job,

    // hand-over of a full pass to the pass buffer
    input  wire pass_free,
    output wire xfer,

    // the collected pass, position-major
    output wire [`BMX_ATT_LANES*`BMX_ATT_BLOCK*`BMX_ACC_W-1:0] a_score,
    output wire [           `BMX_ATT_LANES*`BMX_ATT_BLOCK-1:0] a_use,
    output wire [           `BMX_ATT_LANES*`BMX_ATT_BLOCK-1:0] a_vis,
    output wire [           `BMX_ATT_LANES*`BMX_ATT_BLOCK-1:0] a_zero,
    output wire [                          `BMX_ATT_CTX_W-1:0] a_ctx,
    output wire                                                a_pass,
    output wire                                                a_last,
    output wire [                              `BMX_JOB_W-1:0] a_job,

    // per lane: block maximum, and whether it is finite, seen or NaN
    output wire [`BMX_ATT_LANES*`BMX_ACC_W-1:0] a_max,
    output wire [           `BMX_ATT_LANES-1:0] a_fin,
    output wire [           `BMX_ATT_LANES-1:0] a_act,
    output wire [           `BMX_ATT_LANES-1:0] a_nan,

    output wire a_empty
);

  localparam ACC_W = `BMX_ACC_W;
  localparam LANES = `BMX_ATT_LANES;
  localparam BLOCK = `BMX_ATT_BLOCK;
  localparam BLOCK_W = `BMX_ATT_BLOCK_W;
  localparam CTX_W = `BMX_ATT_CTX_W;
  localparam JOB_W = `BMX_JOB_W;
  localparam CLASS_W = `BMX_ATT_CLASS_W;
  localparam ENTRIES = LANES * BLOCK;

  // total order of FP32 values other than NaN, with -0 below +0
  function automatic [ACC_W-1:0] order_key;
    input [ACC_W-1:0] value;
    begin
      order_key = value[ACC_W-1] ? ~value : {1'b1, value[ACC_W-2:0]};
    end
  endfunction

  reg  [  ACC_W-1:0] a_score_reg                                [0:ENTRIES-1];
  reg  [ENTRIES-1:0] a_use_reg;
  reg  [ENTRIES-1:0] a_vis_reg;
  reg  [ENTRIES-1:0] a_zero_reg;
  reg  [  BLOCK_W:0] a_count_reg;
  reg  [  CTX_W-1:0] a_ctx_reg;
  reg                a_pass_reg;
  reg                a_last_reg;
  reg  [  JOB_W-1:0] a_job_reg;
  reg  [  ACC_W-1:0] a_max_reg                                  [  0:LANES-1];
  reg  [  LANES-1:0] a_fin_reg;
  reg  [  LANES-1:0] a_act_reg;
  reg  [  LANES-1:0] a_nan_reg;

  // collection control
  wire               a_full = (a_count_reg == BLOCK[BLOCK_W:0]);
  wire               a_drop = !a_empty && poison[a_job_reg];
  wire               sc_fire = sc_valid && sc_ready;
  wire               take = sc_fire && !poison[sc_job];

  assign a_empty = (a_count_reg == {(BLOCK_W + 1) {1'b0}});
  assign xfer = a_full && !a_drop && pass_free;

  // score classes from the kind field and the bits, so an overflowed score
  // counts as infinite whatever its kind says
  reg [LANES-1:0] in_nan;
  reg [LANES-1:0] in_pinf;
  reg [LANES-1:0] in_ninf;
  reg [LANES-1:0] in_use;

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
      a_job_reg  <= sc_job;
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

        assign a_score[ACC_W*(pos*LANES+lane)+:ACC_W] = a_score_reg[pos*LANES+lane];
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

      assign a_max[ACC_W*lane+:ACC_W] = a_max_reg[lane];
    end
  endgenerate

  assign sc_ready = !a_full;
  assign a_use = a_use_reg;
  assign a_vis = a_vis_reg;
  assign a_zero = a_zero_reg;
  assign a_ctx = a_ctx_reg;
  assign a_pass = a_pass_reg;
  assign a_last = a_last_reg;
  assign a_job = a_job_reg;
  assign a_fin = a_fin_reg;
  assign a_act = a_act_reg;
  assign a_nan = a_nan_reg;

endmodule
