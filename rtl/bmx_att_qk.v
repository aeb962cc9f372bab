`include "bmx_att_defs.vh"

module bmx_att_qk (
    input wire clk,
    input wire rst_n,

    // job context
    input wire                       ctx_valid,
    input wire [ `BMX_ATT_CTX_W-1:0] ctx_ctx,
    input wire [     `BMX_JOB_W-1:0] ctx_job,
    /* verilator lint_off UNUSEDSIGNAL */  // the score unit keeps a few fields
    input wire [`BMX_ATT_DESC_W-1:0] ctx_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [      `BMX_JOBS-1:0] poison,
    input wire                       flush,

    // read stream
    input wire                        rw_valid,
    input wire [     `BMX_DEST_W-1:0] rw_dest,
    input wire [`BMX_DEST_ADDR_W-1:0] rw_addr,
    input wire [     `BMX_DATA_W-1:0] rw_data,

    // query buffer and key blocks
    input  wire                       qload_valid,
    input  wire [ `BMX_ATT_CTX_W-1:0] qload_ctx,
    input  wire                       kblk_valid,
    output wire                       kblk_ready,
    input  wire [ `BMX_ATT_CTX_W-1:0] kblk_ctx,
    input  wire [`BMX_ATT_SLOT_W-1:0] kblk_slot,
    input  wire [ `BMX_ATT_POS_W-1:0] kblk_pos0,
    input  wire                       kblk_last,
    output wire                       kfree_valid,

    // key reads
    output wire                                       krd_valid,
    output wire [                `BMX_ATT_SLOT_W-1:0] krd_slot,
    output wire [               `BMX_ATT_BLOCK_W-1:0] krd_pos,
    output wire [              `BMX_ATT_SLICES_W-1:0] krd_chunk,
    input  wire [                    `BMX_DATA_W-1:0] krd_sig,
    input  wire [                 `BMX_ATT_EXP_W-1:0] krd_exp,
    input  wire [`BMX_ATT_SLICE*`BMX_ATT_CLASS_W-1:0] krd_class,
    input  wire [                 `BMX_ATT_SLICE-1:0] krd_zero,
    input  wire [                 `BMX_ATT_SLICE-1:0] krd_sign,

    // scores
    output wire                                       sc_valid,
    input  wire                                       sc_ready,
    output wire [                 `BMX_ATT_CTX_W-1:0] sc_ctx,
    output wire                                       sc_pass,
    output wire [               `BMX_ATT_BLOCK_W-1:0] sc_pos,
    output wire [      `BMX_ATT_LANES*`BMX_ACC_W-1:0] sc_score,
    output wire [`BMX_ATT_LANES*`BMX_ATT_CLASS_W-1:0] sc_class,
    output wire [                 `BMX_ATT_LANES-1:0] sc_visible,
    output wire                                       sc_job_last,

    output wire qk_idle
);

  localparam LANES = `BMX_ATT_LANES;
  localparam CTX_W = `BMX_ATT_CTX_W;
  localparam JOB_W = `BMX_JOB_W;
  localparam BLOCK_W = `BMX_ATT_BLOCK_W;
  localparam DATA_W = `BMX_DATA_W;
  localparam SLICE = `BMX_ATT_SLICE;
  localparam CLASS_W = `BMX_ATT_CLASS_W;
  localparam DOT_W = `BMX_ATT_DOT_W;
  localparam EXP_W = `BMX_ATT_EXP_W;
  localparam ACC_W = `BMX_ACC_W;

  // A position holds a credit from its last chunk until its scores leave, and
  // the output queue has room for every credit. At D = 64 a position takes
  // about 27 cycles from its last chunk to the output, seven positions.
  localparam CREDITS = 8;
  localparam OUT_PTR_W = 3;
  localparam META_DEPTH = 4;
  localparam META_PTR_W = 2;

  // requests reach the lanes with the key data, three cycles later
  localparam READ_LAT = `BMX_ATT_KV_RD_LAT;
  // and the lanes hand over a position seven cycles after its last chunk
  localparam LANE_LAT = 7;

  // position record: job, context, pass, position, last pass of the job, and
  // the visibility of the 8 rows
  localparam META_W = JOB_W + CTX_W + 1 + BLOCK_W + 1 + LANES;
  localparam OUT_W = META_W - JOB_W + LANES * (ACC_W + CLASS_W);

  // issue
  wire               rd_valid;
  wire [  CTX_W-1:0] rd_ctx;
  wire               rd_pass;
  wire               rd_first;
  wire               rd_last;
  wire [  LANES-1:0] rd_lanes;
  wire               credit_return;
  wire               meta_push;
  wire [  JOB_W-1:0] meta_job;
  wire [  CTX_W-1:0] meta_ctx;
  wire               meta_pass;
  wire [BLOCK_W-1:0] meta_pos;
  wire               meta_job_last;
  wire [  LANES-1:0] meta_visible;
  wire               issue_busy;

  bmx_att_qk_issue #(
      .CREDITS(CREDITS)
  ) u_issue (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .ctx_valid    (ctx_valid),
      .ctx_ctx      (ctx_ctx),
      .ctx_job      (ctx_job),
      .ctx_desc     (ctx_desc),
      .poison       (poison),
      .qload_valid  (qload_valid),
      .qload_ctx    (qload_ctx),
      .kblk_valid   (kblk_valid),
      .kblk_ready   (kblk_ready),
      .kblk_ctx     (kblk_ctx),
      .kblk_slot    (kblk_slot),
      .kblk_pos0    (kblk_pos0),
      .kblk_last    (kblk_last),
      .kfree_valid  (kfree_valid),
      .krd_valid    (rd_valid),
      .krd_slot     (krd_slot),
      .krd_pos      (krd_pos),
      .krd_chunk    (krd_chunk),
      .rd_ctx       (rd_ctx),
      .rd_pass      (rd_pass),
      .rd_first     (rd_first),
      .rd_last      (rd_last),
      .rd_lanes     (rd_lanes),
      .credit_return(credit_return),
      .meta_valid   (meta_push),
      .meta_job     (meta_job),
      .meta_ctx     (meta_ctx),
      .meta_pass    (meta_pass),
      .meta_pos     (meta_pos),
      .meta_job_last(meta_job_last),
      .meta_visible (meta_visible),
      .busy         (issue_busy)
  );

  assign krd_valid = rd_valid;

  // query buffer
  wire [LANES*DATA_W-1:0] q_sig;
  wire [LANES*SLICE*CLASS_W-1:0] q_class;
  wire [LANES*SLICE-1:0] q_zero;
  wire [LANES*SLICE-1:0] q_sign;
  wire [CTX_W-1:0] xq_ctx;
  wire xq_pass;
  wire [LANES*8-1:0] xq;
  wire qbuf_busy;

  bmx_att_qk_qbuf u_qbuf (
      .clk      (clk),
      .rst_n    (rst_n),
      .ctx_valid(ctx_valid),
      .ctx_ctx  (ctx_ctx),
      .rw_valid (rw_valid),
      .rw_dest  (rw_dest),
      .rw_addr  (rw_addr),
      .rw_data  (rw_data),
      .rd_valid (rd_valid),
      .rd_ctx   (rd_ctx),
      .rd_pass  (rd_pass),
      .rd_chunk (krd_chunk),
      .rd_lanes (rd_lanes),
      .q_sig    (q_sig),
      .q_class  (q_class),
      .q_zero   (q_zero),
      .q_sign   (q_sign),
      .xq_ctx   (xq_ctx),
      .xq_pass  (xq_pass),
      .xq       (xq),
      .busy     (qbuf_busy)
  );

  // request control, delayed to the key data
  reg [READ_LAT-1:0] valid_delay_reg;
  reg [READ_LAT-1:0] first_delay_reg;
  reg [READ_LAT-1:0] last_delay_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      valid_delay_reg <= {READ_LAT{1'b0}};
    end else begin
      valid_delay_reg <= {valid_delay_reg[READ_LAT-2:0], rd_valid};
    end
  end

  always @(posedge clk) begin
    first_delay_reg <= {first_delay_reg[READ_LAT-2:0], rd_first};
    last_delay_reg  <= {last_delay_reg[READ_LAT-2:0], rd_last};
  end

  wire chunk_valid = valid_delay_reg[READ_LAT-1];
  wire chunk_first = first_delay_reg[READ_LAT-1];
  wire chunk_last = last_delay_reg[READ_LAT-1];

  // the key exponent of a position, taken with its last chunk
  reg [EXP_W-1:0] xk_delay_reg[0:LANE_LAT-1];

  always @(posedge clk) begin : xk_logic
    integer k;
    if (chunk_valid && chunk_last) begin
      xk_delay_reg[0] <= krd_exp;
    end
    for (k = 1; k < LANE_LAT; k = k + 1) begin
      xk_delay_reg[k] <= xk_delay_reg[k-1];
    end
  end

  // dot-product lanes
  /* verilator lint_off UNUSEDSIGNAL */  // every lane hands over in the same cycle
  wire [LANES-1:0] lane_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [LANES*DOT_W-1:0] lane_dot;
  wire [LANES-1:0] lane_nan;
  wire [LANES-1:0] lane_pinf;
  wire [LANES-1:0] lane_ninf;
  wire [LANES-1:0] lane_busy;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      bmx_att_qk_lane u_lane (
          .clk       (clk),
          .rst_n     (rst_n),
          .in_valid  (chunk_valid),
          .in_first  (chunk_first),
          .in_last   (chunk_last),
          .in_q_sig  (q_sig[DATA_W*lane+:DATA_W]),
          .in_q_class(q_class[SLICE*CLASS_W*lane+:SLICE*CLASS_W]),
          .in_q_zero (q_zero[SLICE*lane+:SLICE]),
          .in_q_sign (q_sign[SLICE*lane+:SLICE]),
          .in_k_sig  (krd_sig),
          .in_k_class(krd_class),
          .in_k_zero (krd_zero),
          .in_k_sign (krd_sign),
          .out_valid (lane_valid[lane]),
          .out_dot   (lane_dot[DOT_W*lane+:DOT_W]),
          .out_nan   (lane_nan[lane]),
          .out_pinf  (lane_pinf[lane]),
          .out_ninf  (lane_ninf[lane]),
          .busy      (lane_busy[lane])
      );
    end
  endgenerate

  // position records wait here for their dot products
  wire meta_valid;
  wire [META_W-1:0] meta_head;
  /* verilator lint_off UNUSEDSIGNAL */  // credits bound the records in flight
  wire meta_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  bmx_fifo #(
      .WIDTH(META_W),
      .DEPTH(META_DEPTH),
      .PTR_W(META_PTR_W)
  ) u_meta (
      .clk    (clk),
      .rst_n  (rst_n),
      .flush  (flush),
      .s_valid(meta_push),
      .s_ready(meta_ready),
      .s_data ({meta_job, meta_ctx, meta_pass, meta_pos, meta_job_last, meta_visible}),
      .m_valid(meta_valid),
      .m_ready(lane_valid[0]),
      .m_data (meta_head),
      /* verilator lint_off PINCONNECTEMPTY */
      // occupancy is not needed
      .level  ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  wire [CTX_W-1:0] head_ctx = meta_head[META_W-JOB_W-1-:CTX_W];
  wire head_pass = meta_head[META_W-JOB_W-CTX_W-1];

  // rounding and scale
  wire score_valid;
  wire [META_W-1:0] score_meta;
  wire [LANES*ACC_W-1:0] score_value;
  wire [LANES*CLASS_W-1:0] score_class;
  wire score_busy;

  bmx_att_qk_score #(
      .META_W(META_W)
  ) u_score (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .ctx_valid(ctx_valid),
      .ctx_ctx  (ctx_ctx),
      .ctx_desc (ctx_desc),
      .in_valid (lane_valid[0]),
      .in_dot   (lane_dot),
      .in_nan   (lane_nan),
      .in_pinf  (lane_pinf),
      .in_ninf  (lane_ninf),
      .in_xk    (xk_delay_reg[LANE_LAT-1]),
      .in_meta  (meta_head),
      .in_ctx   (head_ctx),
      .in_pass  (head_pass),
      .xq_ctx   (xq_ctx),
      .xq_pass  (xq_pass),
      .xq       (xq),
      .out_valid(score_valid),
      .out_meta (score_meta),
      .out_score(score_value),
      .out_class(score_class),
      .busy     (score_busy)
  );

  // scores of a poisoned job are dropped here and return their credit
  wire [JOB_W-1:0] score_job = score_meta[META_W-1-:JOB_W];
  wire score_drop = score_valid && poison[score_job];
  wire out_push = score_valid && !score_drop;

  wire out_valid;
  wire [OUT_W-1:0] out_head;
  /* verilator lint_off UNUSEDSIGNAL */  // credits bound the scores in flight
  wire out_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  bmx_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(CREDITS),
      .PTR_W(OUT_PTR_W)
  ) u_out (
      .clk    (clk),
      .rst_n  (rst_n),
      .flush  (flush),
      .s_valid(out_push),
      .s_ready(out_ready),
      .s_data ({score_meta[META_W-JOB_W-1:0], score_class, score_value}),
      .m_valid(out_valid),
      .m_ready(sc_ready),
      .m_data (out_head),
      /* verilator lint_off PINCONNECTEMPTY */
      // occupancy is not needed
      .level  ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign credit_return = (out_valid && sc_ready) || score_drop;

  assign sc_valid = out_valid;
  assign sc_score = out_head[LANES*ACC_W-1:0];
  assign sc_class = out_head[LANES*ACC_W+:LANES*CLASS_W];
  assign sc_visible = out_head[LANES*(ACC_W+CLASS_W)+:LANES];
  assign sc_job_last = out_head[LANES*(ACC_W+CLASS_W)+LANES];
  assign sc_pos = out_head[LANES*(ACC_W+CLASS_W)+LANES+1+:BLOCK_W];
  assign sc_pass = out_head[LANES*(ACC_W+CLASS_W)+LANES+1+BLOCK_W];
  assign sc_ctx = out_head[OUT_W-1-:CTX_W];

  assign qk_idle = !issue_busy && !qbuf_busy && !(|lane_busy) && !(|valid_delay_reg) &&
      !score_busy && !meta_valid && !out_valid;

endmodule
