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
  localparam BLOCK = `BMX_ATT_BLOCK;
  localparam ROW_W = `BMX_ATT_ROW_W;
  localparam CTX_W = `BMX_ATT_CTX_W;
  localparam CTXS = `BMX_ATT_CTXS;
  localparam JOB_W = `BMX_JOB_W;
  localparam P_W = `BMX_ATT_P_W;
  localparam ENTRIES = LANES * BLOCK;
  localparam STATE_W = CTX_W + ROW_W;
  localparam ITEM_W = 5;
  localparam SUM_TAG_W = 2 + STATE_W;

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
  wire [ENTRIES*ACC_W-1:0] a_score;
  wire [      ENTRIES-1:0] a_use;
  wire [      ENTRIES-1:0] a_vis;
  wire [      ENTRIES-1:0] a_zero;
  wire [        CTX_W-1:0] a_ctx;
  wire                     a_pass;
  wire                     a_last;
  wire [        JOB_W-1:0] a_job;
  wire [  LANES*ACC_W-1:0] a_max;
  wire [        LANES-1:0] a_fin;
  wire [        LANES-1:0] a_act;
  wire [        LANES-1:0] a_nan;
  wire                     a_empty;
  wire                     xfer;
  wire                     b_valid;

  bmx_att_softmax_collect u_collect (
      .clk        (clk),
      .rst_n      (rst_n),
      .poison     (poison),
      .flush      (flush),
      .sc_valid   (sc_valid),
      .sc_ready   (sc_ready),
      .sc_ctx     (sc_ctx),
      .sc_pass    (sc_pass),
      .sc_score   (sc_score),
      .sc_class   (sc_class),
      .sc_visible (sc_visible),
      .sc_job_last(sc_job_last),
      .sc_job     (job_reg[sc_ctx]),
      .pass_free  (!b_valid),
      .xfer       (xfer),
      .a_score    (a_score),
      .a_use      (a_use),
      .a_vis      (a_vis),
      .a_zero     (a_zero),
      .a_ctx      (a_ctx),
      .a_pass     (a_pass),
      .a_last     (a_last),
      .a_job      (a_job),
      .a_max      (a_max),
      .a_fin      (a_fin),
      .a_act      (a_act),
      .a_nan      (a_nan),
      .a_empty    (a_empty)
  );

  // row state
  wire [LANES*ACC_W-1:0] x_m_old;
  wire [LANES*ACC_W-1:0] x_m_new;
  wire [      LANES-1:0] x_seen_old;
  wire [      LANES-1:0] x_ninf_old;
  wire [    STATE_W-1:0] l_read_state;
  wire [      ACC_W-1:0] l_read;
  wire                   sum_valid;
  wire [  SUM_TAG_W-1:0] sum_tag;
  wire [      ACC_W-1:0] sum_value;
  wire                   st_head_valid;
  wire [      CTX_W-1:0] st_head;

  bmx_att_softmax_rows u_rows (
      .clk          (clk),
      .rst_n        (rst_n),
      .ctx_valid    (ctx_valid),
      .ctx_ctx      (ctx_ctx),
      .xfer         (xfer),
      .a_ctx        (a_ctx),
      .a_pass       (a_pass),
      .a_max        (a_max),
      .a_fin        (a_fin),
      .a_act        (a_act),
      .a_nan        (a_nan),
      .x_m_old      (x_m_old),
      .x_m_new      (x_m_new),
      .x_seen_old   (x_seen_old),
      .x_ninf_old   (x_ninf_old),
      .l_read_state (l_read_state),
      .l_read       (l_read),
      .l_write      (sum_valid && sum_tag[SUM_TAG_W-2]),
      .l_write_state(sum_tag[STATE_W-1:0]),
      .l_write_value(sum_value),
      .st_head      (st_head),
      .st_m         (st_m),
      .st_l         (st_l),
      .st_seen      (st_seen),
      .st_nan       (st_nan)
  );

  // pass buffer and exp2 lanes
  wire                    out_free;
  wire                    out_empty;
  wire                    start;
  wire                    issuing;
  wire [     ENTRIES-1:0] b_vis;
  wire [     ENTRIES-1:0] b_zero;
  wire [       CTX_W-1:0] b_ctx;
  wire                    b_pass;
  wire                    b_last;
  wire [       JOB_W-1:0] b_job;
  wire [       LANES-1:0] b_act;
  wire [       LANES-1:0] b_first;
  wire [       LANES-1:0] e_valid;
  wire [LANES*ITEM_W-1:0] e_tag;
  wire [   LANES*P_W-1:0] e_value;
  wire [       LANES-1:0] e_busy;
  wire                    lanes_busy;

  bmx_att_softmax_issue u_issue (
      .clk       (clk),
      .rst_n     (rst_n),
      .poison    (poison),
      .flush     (flush),
      .xfer      (xfer),
      .a_score   (a_score),
      .a_use     (a_use),
      .a_vis     (a_vis),
      .a_zero    (a_zero),
      .a_ctx     (a_ctx),
      .a_pass    (a_pass),
      .a_last    (a_last),
      .a_job     (a_job),
      .a_act     (a_act),
      .x_m_old   (x_m_old),
      .x_m_new   (x_m_new),
      .x_seen_old(x_seen_old),
      .x_ninf_old(x_ninf_old),
      .out_free  (out_free),
      .b_valid   (b_valid),
      .start     (start),
      .issuing   (issuing),
      .b_vis     (b_vis),
      .b_zero    (b_zero),
      .b_ctx     (b_ctx),
      .b_pass    (b_pass),
      .b_last    (b_last),
      .b_job     (b_job),
      .b_act     (b_act),
      .b_first   (b_first),
      .e_valid   (e_valid),
      .e_tag     (e_tag),
      .e_value   (e_value),
      .e_busy    (e_busy),
      .lanes_busy(lanes_busy)
  );

  // output buffer and row sums
  wire gather_busy;

  bmx_att_softmax_gather u_gather (
      .clk         (clk),
      .rst_n       (rst_n),
      .poison      (poison),
      .flush       (flush),
      .start       (start),
      .b_vis       (b_vis),
      .b_zero      (b_zero),
      .b_ctx       (b_ctx),
      .b_pass      (b_pass),
      .b_last      (b_last),
      .b_job       (b_job),
      .b_act       (b_act),
      .b_first     (b_first),
      .e_valid     (e_valid),
      .e_tag       (e_tag),
      .e_value     (e_value),
      .out_free    (out_free),
      .out_empty   (out_empty),
      .p_valid     (p_valid),
      .p_ready     (p_ready),
      .p_ctx       (p_ctx),
      .p_pass      (p_pass),
      .p_value     (p_value),
      .p_corr      (p_corr),
      .p_active    (p_active),
      .p_first     (p_first),
      .p_visible   (p_visible),
      .p_zero      (p_zero),
      .p_job_last  (p_job_last),
      .l_read_state(l_read_state),
      .l_read      (l_read),
      .sum_valid   (sum_valid),
      .sum_tag     (sum_tag),
      .sum_value   (sum_value),
      .busy        (gather_busy)
  );

  // statistics of finished jobs, in job order
  wire st_push = sum_valid && sum_tag[SUM_TAG_W-1];
  /* verilator lint_off UNUSEDSIGNAL */  // two contexts never overfill it, the checker watches it
  wire st_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire st_poisoned = poison[job_reg[st_head]];
  /* verilator lint_off UNUSEDSIGNAL */  // the level is watched by the checker only
  wire [1:0] st_level;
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
  assign st_ctx = st_head;

  assign softmax_idle = a_empty && !b_valid && !issuing && out_empty && !lanes_busy &&
      !(|e_busy) && !gather_busy && !st_head_valid;

endmodule
