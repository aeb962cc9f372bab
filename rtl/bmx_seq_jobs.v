`include "bmx_defs.vh"

module bmx_seq_jobs (
    input wire clk,
    input wire rst_n,

    // jobs from the host
    input  wire                   job_valid,
    output wire                   job_ready,
    input  wire [`BMX_DESC_W-1:0] job_desc,

    // sequencer state
    input wire running,
    input wire flushing,
    input wire done_good,

    // tags
    output wire [`BMX_JOB_W-1:0] head,
    output wire [ `BMX_JOBS-1:0] tag_valid,
    output wire                  empty,
    output wire                  shape_busy,

    // job under the walker
    input  wire [  `BMX_JOB_W-1:0] walk_job,
    output wire                    walk_ready,
    input  wire                    walk_take,
    output wire [  `BMX_ROW_W-1:0] walk_m_tail,
    output wire [  `BMX_ROW_W-1:0] walk_n_tail,
    output wire [  `BMX_DIM_W-1:0] walk_k,
    output wire [`BMX_TILES_W-1:0] walk_mt,
    output wire [`BMX_TILES_W-1:0] walk_nt,
    output wire [`BMX_BLOCK_W-1:0] walk_bm,
    output wire [`BMX_BLOCK_W-1:0] walk_bn,
    output wire [   `BMX_KP_W-1:0] walk_kp,
    output wire [`BMX_BANK_AW-1:0] walk_a_words,
    output wire                    walk_mx,
    output wire                    walk_trans_a,
    output wire                    walk_trans_b,
    output wire                    walk_fence,

    // job context
    output wire                   ctx_valid,
    output wire [ `BMX_JOB_W-1:0] ctx_job,
    output wire [`BMX_DESC_W-1:0] ctx_desc
);

  localparam JOBS = `BMX_JOBS;
  localparam JOB_W = `BMX_JOB_W;
  localparam TAIL_W = `BMX_ROW_W;
  localparam TILES_W = `BMX_TILES_W;
  localparam BLOCK_W = `BMX_BLOCK_W;
  localparam KP_W = `BMX_KP_W;
  localparam WORDS_W = `BMX_BANK_AW;

  // job tags, allocated in turn
  wire [      JOB_W-1:0] tail;
  wire [       JOBS-1:0] tag_walked;
  wire                   full;
  reg  [       JOBS-1:0] tag_ready_reg;
  reg  [       JOBS-1:0] tag_ready_next;

  // job table
  reg  [     TAIL_W-1:0] job_m_reg                      [0:JOBS-1];
  reg  [     TAIL_W-1:0] job_n_reg                      [0:JOBS-1];
  reg  [ `BMX_DIM_W-1:0] job_k_reg                      [0:JOBS-1];
  reg  [    TILES_W-1:0] job_mt_reg                     [0:JOBS-1];
  reg  [    TILES_W-1:0] job_nt_reg                     [0:JOBS-1];
  reg  [    BLOCK_W-1:0] job_bm_reg                     [0:JOBS-1];
  reg  [    BLOCK_W-1:0] job_bn_reg                     [0:JOBS-1];
  reg  [       KP_W-1:0] job_kp_reg                     [0:JOBS-1];
  reg  [    WORDS_W-1:0] job_a_words_reg                [0:JOBS-1];
  reg  [       JOBS-1:0] job_mx_reg;
  reg  [       JOBS-1:0] job_trans_a_reg;
  reg  [       JOBS-1:0] job_trans_b_reg;
  reg  [       JOBS-1:0] job_fence_reg;

  // job context
  reg                    ctx_valid_reg;
  reg  [      JOB_W-1:0] ctx_job_reg;
  reg  [`BMX_DESC_W-1:0] ctx_desc_reg;

  // block shape
  wire                   shape_valid;
  wire [      JOB_W-1:0] shape_job;
  wire [    TILES_W-1:0] shape_mt;
  wire [    TILES_W-1:0] shape_nt;
  wire [    BLOCK_W-1:0] shape_bm;
  wire [    BLOCK_W-1:0] shape_bn;
  wire [       KP_W-1:0] shape_kp;
  wire [    WORDS_W-1:0] shape_a_words;

  // intake
  wire [ `BMX_DIM_W-1:0] desc_m = job_desc[`BMX_DESC_M];
  wire [ `BMX_DIM_W-1:0] desc_n = job_desc[`BMX_DESC_N];
  wire                   discard = !running;
  assign job_ready = discard || !full;
  wire accept = job_valid && job_ready && running;

  // tags
  bmx_seq_tags u_tags (
      .clk       (clk),
      .rst_n     (rst_n),
      .accept    (accept),
      .done_good (done_good),
      .flushing  (flushing),
      .walk_take (walk_take),
      .walk_job  (walk_job),
      .head      (head),
      .tail      (tail),
      .tag_valid (tag_valid),
      .tag_walked(tag_walked),
      .full      (full),
      .empty     (empty)
  );

  // a tag is ready once its block shape is known
  always @(*) begin
    tag_ready_next = tag_ready_reg;
    if (accept) begin
      tag_ready_next[tail] = 1'b0;
    end
    if (shape_valid) begin
      tag_ready_next[shape_job] = 1'b1;
    end
    if (done_good) begin
      tag_ready_next[head] = 1'b0;
    end
    if (flushing) begin
      tag_ready_next = {JOBS{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      tag_ready_reg <= {JOBS{1'b0}};
    end else begin
      tag_ready_reg <= tag_ready_next;
    end
  end

  // job table
  always @(posedge clk) begin
    if (accept) begin
      job_m_reg[tail]       <= desc_m[TAIL_W-1:0];
      job_n_reg[tail]       <= desc_n[TAIL_W-1:0];
      job_k_reg[tail]       <= job_desc[`BMX_DESC_K];
      job_mx_reg[tail]      <= (job_desc[`BMX_CTL_IN_FMT] == `BMX_IN_MXFP4);
      job_trans_a_reg[tail] <= job_desc[`BMX_CTL_TRANS_A];
      job_trans_b_reg[tail] <= job_desc[`BMX_CTL_TRANS_B];
      job_fence_reg[tail]   <= job_desc[`BMX_CTL_FENCE];
    end
    if (shape_valid) begin
      job_mt_reg[shape_job]      <= shape_mt;
      job_nt_reg[shape_job]      <= shape_nt;
      job_bm_reg[shape_job]      <= shape_bm;
      job_bn_reg[shape_job]      <= shape_bn;
      job_kp_reg[shape_job]      <= shape_kp;
      job_a_words_reg[shape_job] <= shape_a_words;
    end
  end

  bmx_seq_shape u_shape (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (accept),
      .in_job     (tail),
      .in_m       (desc_m),
      .in_n       (desc_n),
      .in_mx      (job_desc[`BMX_CTL_IN_FMT] == `BMX_IN_MXFP4),
      .in_trans_a (job_desc[`BMX_CTL_TRANS_A]),
      .in_trans_b (job_desc[`BMX_CTL_TRANS_B]),
      .out_valid  (shape_valid),
      .out_job    (shape_job),
      .out_mt     (shape_mt),
      .out_nt     (shape_nt),
      .out_bm     (shape_bm),
      .out_bn     (shape_bn),
      .out_kp     (shape_kp),
      .out_a_words(shape_a_words),
      .busy       (shape_busy)
  );

  // job context
  always @(posedge clk) begin
    if (!rst_n) begin
      ctx_valid_reg <= 1'b0;
    end else begin
      ctx_valid_reg <= accept;
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      ctx_job_reg  <= tail;
      ctx_desc_reg <= job_desc;
    end
  end

  // job under the walker
  assign walk_ready = tag_valid[walk_job] && tag_ready_reg[walk_job] && !tag_walked[walk_job];
  assign walk_m_tail = job_m_reg[walk_job];
  assign walk_n_tail = job_n_reg[walk_job];
  assign walk_k = job_k_reg[walk_job];
  assign walk_mt = job_mt_reg[walk_job];
  assign walk_nt = job_nt_reg[walk_job];
  assign walk_bm = job_bm_reg[walk_job];
  assign walk_bn = job_bn_reg[walk_job];
  assign walk_kp = job_kp_reg[walk_job];
  assign walk_a_words = job_a_words_reg[walk_job];
  assign walk_mx = job_mx_reg[walk_job];
  assign walk_trans_a = job_trans_a_reg[walk_job];
  assign walk_trans_b = job_trans_b_reg[walk_job];
  assign walk_fence = job_fence_reg[walk_job];


  assign ctx_valid = ctx_valid_reg;
  assign ctx_job = ctx_job_reg;
  assign ctx_desc = ctx_desc_reg;

endmodule
