`include "bmx_att_defs.vh"

module bmx_att_out (
    input wire clk,
    input wire rst_n,

    // job context
    input wire                       ctx_valid,
    input wire [ `BMX_ATT_CTX_W-1:0] ctx_ctx,
    input wire [     `BMX_JOB_W-1:0] ctx_job,
    /* verilator lint_off UNUSEDSIGNAL */  // only the output fields are kept
    input wire [`BMX_ATT_DESC_W-1:0] ctx_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [      `BMX_JOBS-1:0] poison,
    input wire                       flush,
    input wire [      `BMX_JOBS-1:0] write_open,

    // finished accumulators and row statistics, in job order
    input  wire                                accdone_valid,
    output wire                                accdone_ready,
    input  wire [          `BMX_ATT_CTX_W-1:0] accdone_ctx,
    input  wire                                st_valid,
    output wire                                st_ready,
    input  wire [          `BMX_ATT_CTX_W-1:0] st_ctx,
    input  wire [`BMX_ATT_ROWS*`BMX_ACC_W-1:0] st_m,
    input  wire [`BMX_ATT_ROWS*`BMX_ACC_W-1:0] st_l,
    input  wire [           `BMX_ATT_ROWS-1:0] st_seen,
    input  wire [           `BMX_ATT_ROWS-1:0] st_nan,

    // accumulator reads
    output wire                       acc_rd_valid,
    output wire [ `BMX_ATT_CTX_W-1:0] acc_rd_ctx,
    output wire [`BMX_ATT_ACC_AW-1:0] acc_rd_addr,
    output wire                       acc_rd_pair,
    input  wire [  2*`BMX_DATA_W-1:0] acc_rd_data,

    // append rows
    input  wire                        rw_valid,
    input  wire [     `BMX_DEST_W-1:0] rw_dest,
    input  wire [`BMX_DEST_ADDR_W-1:0] rw_addr,
    input  wire [     `BMX_DATA_W-1:0] rw_data,
    input  wire                        apd_valid,
    output wire                        apd_ready,
    input  wire [     `BMX_ADDR_W-1:0] apd_addr,
    output wire                        apbuf_free_valid,
    output wire                        append_done_valid,
    output wire [      `BMX_JOB_W-1:0] append_done_job,

    // data writes
    output wire                        wq_valid,
    input  wire                        wq_ready,
    output wire [     `BMX_ADDR_W-1:0] wq_addr,
    output wire [`BMX_BURST_LEN_W-1:0] wq_len,
    output wire [      `BMX_JOB_W-1:0] wq_job,
    output wire                        wq_drop,
    output wire                        wd_valid,
    input  wire                        wd_ready,
    output wire [     `BMX_DATA_W-1:0] wd_data,
    output wire [     `BMX_STRB_W-1:0] wd_strb,
    input  wire                        wdone_valid,
    input  wire [      `BMX_JOB_W-1:0] wdone_job,
    input  wire [     `BMX_RESP_W-1:0] wdone_resp,

    // completion
    output wire                      werr_valid,
    output wire [    `BMX_JOB_W-1:0] werr_job,
    output wire [    `BMX_ERR_W-1:0] werr_code,
    output wire [   `BMX_RESP_W-1:0] werr_resp,
    output wire                      odone_valid,
    output wire [    `BMX_JOB_W-1:0] odone_job,
    output wire                      ctx_free_valid,
    output wire [`BMX_ATT_CTX_W-1:0] ctx_free_ctx,

    output wire out_idle
);

  localparam W = `BMX_ACC_W;
  localparam DATA_W = `BMX_DATA_W;
  localparam STRB_W = `BMX_STRB_W;
  localparam JOB_W = `BMX_JOB_W;
  localparam JOBS = `BMX_JOBS;
  localparam CTX_W = `BMX_ATT_CTX_W;
  localparam CTXS = `BMX_ATT_CTXS;
  localparam ROW_W = `BMX_ATT_ROW_W;
  localparam ROWS_W = `BMX_ATT_ROWS_W;
  localparam WORD_W = `BMX_ATT_ACC_AW - ROW_W;
  localparam BEAT_W = `BMX_ADDR_W - `BMX_BEAT_OFFSET_W;
  localparam HIGH_W = BEAT_W - 32;
  localparam STRIDE_W = 32 - `BMX_BEAT_OFFSET_W;
  localparam ROW_BEATS_W = `BMX_ATT_ROW_BEATS_W;
  localparam BEAT_DEPTH = 16;
  localparam BEAT_PTR_W = 4;
  localparam HEAD_DEPTH = 16;
  localparam HEAD_PTR_W = 4;
  localparam CREDIT_W = 6;
  localparam FLIGHT_W = 4;
  localparam SEG_DEPTH = 4;
  localparam SEG_PTR_W = 2;
  localparam STATS_ROWS = STRB_W / 8;
  localparam STATS_BEAT_W = 2;
  localparam MUL_LAT = 4;
  // stages after an accumulator read request: the data, its register at the
  // multipliers, and the products
  localparam DATA_AT = `BMX_ATT_ACC_RD_LAT + 1;
  localparam LANE_AT = DATA_AT + 1;
  localparam LAST_AT = LANE_AT + MUL_LAT;

  localparam STATE_W = 3;
  localparam [STATE_W-1:0] J_IDLE = 3'd0;
  localparam [STATE_W-1:0] J_WAIT = 3'd1;
  localparam [STATE_W-1:0] J_ROWS = 3'd2;
  localparam [STATE_W-1:0] J_TAIL = 3'd3;
  localparam [STATE_W-1:0] J_STATS = 3'd4;
  localparam [STATE_W-1:0] J_FINISH = 3'd5;
  localparam [STATE_W-1:0] J_DROP = 3'd6;

  localparam [WORD_W-1:0] WORD_ZERO = {WORD_W{1'b0}};

  // context store, live until the accumulator is read
  reg [CTXS-1:0] ctx_live_reg;
  reg [JOB_W-1:0] ctx_tag_reg[0:CTXS-1];
  reg [ROW_W-1:0] ctx_last_row_reg[0:CTXS-1];
  reg [ROW_W-1:0] ctx_last_head_reg[0:CTXS-1];
  reg [ROWS_W-1:0] ctx_tokens_reg[0:CTXS-1];
  reg [WORD_W-1:0] ctx_last_word_reg[0:CTXS-1];
  reg [ROW_BEATS_W-1:0] ctx_append_beats_reg[0:CTXS-1];
  reg [CTXS-1:0] ctx_bf16_reg;
  reg [CTXS-1:0] ctx_partial_reg;
  reg [CTXS-1:0] ctx_append_reg;
  reg [W-1:0] ctx_v_scale_reg[0:CTXS-1];
  reg [BEAT_W-1:0] ctx_o_base_reg[0:CTXS-1];
  reg [STRIDE_W-1:0] ctx_head_stride_reg[0:CTXS-1];
  reg [STRIDE_W-1:0] ctx_token_stride_reg[0:CTXS-1];
  reg [BEAT_W-1:0] ctx_stats_base_reg[0:CTXS-1];

  wire [`BMX_ATT_D_CODE_W-1:0] desc_d_code = ctx_desc[`BMX_ATT_DESC_D];
  wire [`BMX_ATT_KV_FMT_W-1:0] desc_kv_fmt = ctx_desc[`BMX_ATT_CTL_KV_FMT];
  wire [ROWS_W-1:0] desc_tokens = ctx_desc[`BMX_ATT_DESC_T];
  /* verilator lint_off UNUSEDSIGNAL */  // G is at most 16 and used modulo 16
  wire [ROWS_W-1:0] desc_heads = ctx_desc[`BMX_ATT_DESC_G];
  /* verilator lint_on UNUSEDSIGNAL */
  // R = G * T is at most 16, so R - 1 follows from both fields modulo 16
  wire [ROW_W-1:0] desc_last_row = desc_heads[ROW_W-1:0] * desc_tokens[ROW_W-1:0] - 1'b1;
  wire [ROW_W-1:0] desc_last_head = desc_heads[ROW_W-1:0] - 1'b1;
  wire [         WORD_W-1:0] desc_last_word = (desc_d_code == `BMX_ATT_D_64) ? 5'd7 :
      (desc_d_code == `BMX_ATT_D_128) ? 5'd15 : 5'd31;
  // an appended row holds D elements of the cache format, 2 to 16 beats
  wire [    ROW_BEATS_W-1:0] desc_append_beats = (desc_kv_fmt == `BMX_ATT_KV_BF16) ?
      ({1'b0, desc_last_word[WORD_W-1:1]} + 1'b1) : ({2'b00, desc_last_word[WORD_W-1:2]} + 1'b1);
  /* verilator lint_off UNUSEDSIGNAL */  // high words hold bits 47:32, and all are beat aligned
  wire [31:0] desc_o_high = ctx_desc[`BMX_ATT_DESC_O_HI];
  wire [31:0] desc_o_low = ctx_desc[`BMX_ATT_DESC_O_LO];
  wire [31:0] desc_stats_high = ctx_desc[`BMX_ATT_DESC_STATS_HI];
  wire [31:0] desc_stats_low = ctx_desc[`BMX_ATT_DESC_STATS_LO];
  wire [31:0] desc_head_stride = ctx_desc[`BMX_ATT_DESC_O_HEAD_STRIDE];
  wire [31:0] desc_token_stride = ctx_desc[`BMX_ATT_DESC_O_TOKEN_STRIDE];
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (ctx_valid) begin
      ctx_tag_reg[ctx_ctx]          <= ctx_job;
      ctx_last_row_reg[ctx_ctx]     <= desc_last_row;
      ctx_last_head_reg[ctx_ctx]    <= desc_last_head;
      ctx_tokens_reg[ctx_ctx]       <= desc_tokens;
      ctx_last_word_reg[ctx_ctx]    <= desc_last_word;
      ctx_append_beats_reg[ctx_ctx] <= desc_append_beats;
      ctx_bf16_reg[ctx_ctx]         <= ctx_desc[`BMX_ATT_CTL_OUT_BF16];
      ctx_partial_reg[ctx_ctx]      <= ctx_desc[`BMX_ATT_CTL_PARTIAL];
      ctx_append_reg[ctx_ctx]       <= ctx_desc[`BMX_ATT_CTL_APPEND];
      ctx_v_scale_reg[ctx_ctx]      <= ctx_desc[`BMX_ATT_DESC_V_SCALE];
      ctx_o_base_reg[ctx_ctx]       <= {desc_o_high[HIGH_W+4:0], desc_o_low[31:5]};
      ctx_head_stride_reg[ctx_ctx]  <= desc_head_stride[31:5];
      ctx_token_stride_reg[ctx_ctx] <= desc_token_stride[31:5];
      ctx_stats_base_reg[ctx_ctx]   <= {desc_stats_high[HIGH_W+4:0], desc_stats_low[31:5]};
    end
  end

  // job state
  reg  [STATE_W-1:0] state_reg;
  reg  [STATE_W-1:0] state_next;
  reg  [  CTX_W-1:0] job_ctx_reg;
  reg  [  JOB_W-1:0] job_tag_reg;
  reg  [  ROW_W-1:0] job_last_row_reg;
  reg  [ WORD_W-1:0] job_last_word_reg;
  reg                job_bf16_reg;
  reg                job_partial_reg;
  reg                job_append_reg;
  reg  [ BEAT_W-1:0] job_stats_base_reg;

  wire               job_take = accdone_valid && (state_reg == J_IDLE);
  wire               job_poisoned = poison[job_tag_reg];

  always @(posedge clk) begin
    if (job_take) begin
      job_ctx_reg        <= accdone_ctx;
      job_tag_reg        <= ctx_tag_reg[accdone_ctx];
      job_last_row_reg   <= ctx_last_row_reg[accdone_ctx];
      job_last_word_reg  <= ctx_last_word_reg[accdone_ctx];
      job_bf16_reg       <= ctx_bf16_reg[accdone_ctx];
      job_partial_reg    <= ctx_partial_reg[accdone_ctx];
      job_append_reg     <= ctx_append_reg[accdone_ctx];
      job_stats_base_reg <= ctx_stats_base_reg[accdone_ctx];
    end
  end

  // row factors
  reg  [ROW_W-1:0] row_reg;
  wire             fq_valid;
  wire             fq_pop;
  wire [JOB_W-1:0] fq_job;
  wire             fq_zero;
  wire [    W-1:0] fq_factor;
  wire             stats_taken;
  wire             stats_hold;
  wire             factor_idle;

  bmx_att_out_factor u_factor (
      .clk        (clk),
      .rst_n      (rst_n),
      .poison     (poison),
      .flush      (flush),
      .st_valid   (st_valid),
      .st_ready   (st_ready),
      .st_l       (st_l),
      .st_seen    (st_seen),
      .st_nan     (st_nan),
      .st_job     (ctx_tag_reg[st_ctx]),
      .st_last_row(ctx_last_row_reg[st_ctx]),
      .st_partial (ctx_partial_reg[st_ctx]),
      .st_v_scale (ctx_v_scale_reg[st_ctx]),
      .stats_taken(stats_taken),
      .stats_hold (stats_hold),
      .fq_row     (row_reg),
      .fq_valid   (fq_valid),
      .fq_pop     (fq_pop),
      .fq_job     (fq_job),
      .fq_zero    (fq_zero),
      .fq_factor  (fq_factor),
      .factor_idle(factor_idle)
  );

  // row addresses
  wire              addr_ready;
  wire              addr_step;
  wire [BEAT_W-1:0] row_addr;

  bmx_att_out_addr u_addr (
      .clk              (clk),
      .rst_n            (rst_n),
      .flush            (flush),
      .load             (job_take),
      .load_base        (ctx_o_base_reg[accdone_ctx]),
      .load_head_stride (ctx_head_stride_reg[accdone_ctx]),
      .load_token_stride(ctx_token_stride_reg[accdone_ctx]),
      .load_last_head   (ctx_last_head_reg[accdone_ctx]),
      .step             (addr_step),
      .ready            (addr_ready),
      .addr             (row_addr)
  );

  // segment bases of the rows in flight
  wire               seg_room;
  /* verilator lint_off UNUSEDSIGNAL */  // watched by the checker
  wire               seg_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  wire               seg_pop;
  wire [ BEAT_W-1:0] seg_base;
  wire [SEG_PTR_W:0] seg_level;

  bmx_fifo #(
      .WIDTH(BEAT_W),
      .DEPTH(SEG_DEPTH),
      .PTR_W(SEG_PTR_W)
  ) u_segments (
      .clk    (clk),
      .rst_n  (rst_n),
      .flush  (flush),
      .s_valid(addr_step),
      .s_ready(seg_room),
      .s_data (row_addr),
      .m_valid(seg_valid),
      .m_ready(seg_pop),
      .m_data (seg_base),
      .level  (seg_level)
  );

  // credit: every beat in flight has room in the beat queue, and every
  // header it or the open burst can still need has room in the header queue
  wire [BEAT_PTR_W:0] beat_level;
  wire [HEAD_PTR_W:0] head_level;
  wire burst_open;
  reg [FLIGHT_W-1:0] flight_reg;

  wire [CREDIT_W-1:0] beats_owed = {{(CREDIT_W - FLIGHT_W) {1'b0}}, flight_reg} + 1'b1;
  wire [CREDIT_W-1:0] beat_need = {{(CREDIT_W - BEAT_PTR_W - 1) {1'b0}}, beat_level} + beats_owed;
  wire [CREDIT_W-1:0] head_need = {{(CREDIT_W - HEAD_PTR_W - 1) {1'b0}}, head_level} + beats_owed +
      {{(CREDIT_W - 1) {1'b0}}, burst_open};
  wire credit = (beat_need <= BEAT_DEPTH) && (head_need <= HEAD_DEPTH);

  // accumulator reads, word r*32 + w of the job's context. A bf16 beat
  // takes an even and odd word in one read.
  reg [WORD_W-1:0] word_reg;
  reg row_zero_reg;
  reg [W-1:0] row_factor_reg;

  wire [WORD_W-1:0] word_step = job_bf16_reg ? 5'd2 : 5'd1;
  wire word_first = (word_reg == WORD_ZERO);
  wire word_last = ({word_reg[WORD_W-1:1], word_reg[0] || job_bf16_reg} == job_last_word_reg);
  wire row_last = (row_reg == job_last_row_reg);
  wire row_ready = fq_valid && (fq_job == job_tag_reg) && addr_ready && seg_room;
  wire issue = (state_reg == J_ROWS) && !job_poisoned && (!word_first || row_ready) && credit;

  assign fq_pop    = issue && word_first;
  assign addr_step = issue && word_first;

  always @(posedge clk) begin
    if (job_take) begin
      row_reg  <= {ROW_W{1'b0}};
      word_reg <= WORD_ZERO;
    end else if (issue) begin
      word_reg <= word_last ? WORD_ZERO : (word_reg + word_step);
      if (word_last) begin
        row_reg <= row_reg + 1'b1;
      end
    end
    if (fq_pop) begin
      row_zero_reg   <= fq_zero;
      row_factor_reg <= fq_factor;
    end
  end

  // pipeline tags: valid, the first and last beat of a row
  reg [          LAST_AT:1] tag_valid_reg;
  reg [          LAST_AT:1] tag_first_reg;
  reg [          LAST_AT:1] tag_last_reg;
  reg [          LANE_AT:1] tag_zero_reg;
  reg [              W-1:0] tag_factor_reg[1:LANE_AT];
  reg [          CTX_W-1:0] rd_ctx_reg;
  reg [`BMX_ATT_ACC_AW-1:0] rd_addr_reg;
  reg                       rd_pair_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      tag_valid_reg <= {LAST_AT{1'b0}};
    end else begin
      tag_valid_reg <= {tag_valid_reg[LAST_AT-1:1], issue};
    end
  end

  always @(posedge clk) begin : tag_shift
    integer s;
    tag_first_reg <= {tag_first_reg[LAST_AT-1:1], word_first};
    tag_last_reg <= {tag_last_reg[LAST_AT-1:1], word_last};
    tag_zero_reg <= {tag_zero_reg[LANE_AT-1:1], word_first ? fq_zero : row_zero_reg};
    tag_factor_reg[1] <= word_first ? fq_factor : row_factor_reg;
    for (s = 2; s <= LANE_AT; s = s + 1) begin
      tag_factor_reg[s] <= tag_factor_reg[s-1];
    end
    if (issue) begin
      rd_ctx_reg  <= job_ctx_reg;
      rd_addr_reg <= {row_reg, word_reg};
      rd_pair_reg <= job_bf16_reg;
    end
  end

  // products and beats
  wire [DATA_W-1:0] o_beat;

  bmx_att_out_lanes u_lanes (
      .clk      (clk),
      .capture  (tag_valid_reg[DATA_AT]),
      .in_data  (acc_rd_data),
      .in_zero  (tag_zero_reg[LANE_AT]),
      .in_factor(tag_factor_reg[LANE_AT]),
      .bf16     (job_bf16_reg),
      .beat     (o_beat)
  );

  wire o_commit = tag_valid_reg[LAST_AT];

  // statistics beats, (m, l) of four rows each
  reg [STATS_BEAT_W-1:0] stats_beat_reg;
  wire stats_last = (stats_beat_reg == job_last_row_reg[ROW_W-1:ROW_W-STATS_BEAT_W]);
  reg [DATA_W-1:0] stats_data;
  reg [STRB_W-1:0] stats_strb;

  always @(*) begin : stats_pack
    integer i;
    reg [ROW_W-1:0] row;
    for (i = 0; i < STATS_ROWS; i = i + 1) begin
      row = {stats_beat_reg, i[1:0]};
      if (!st_seen[row]) begin
        stats_data[2*W*i+:2*W] = {{W{1'b0}}, `BMX_ATT_FP32_NEG_INF};
      end else if (st_nan[row]) begin
        stats_data[2*W*i+:2*W] = {`BMX_ATT_FP32_QNAN, `BMX_ATT_FP32_QNAN};
      end else begin
        stats_data[2*W*i+:2*W] = {st_l[W*row+:W], st_m[W*row+:W]};
      end
      stats_strb[8*i+:8] = (row <= job_last_row_reg) ? 8'hFF : 8'h00;
    end
  end

  wire stats_send = (state_reg == J_STATS) && !job_poisoned && (flight_reg == {FLIGHT_W{1'b0}}) &&
      stats_hold && st_valid && credit;

  assign stats_taken = stats_send && stats_last;

  always @(posedge clk) begin
    if (job_take) begin
      stats_beat_reg <= {STATS_BEAT_W{1'b0}};
    end else if (stats_send) begin
      stats_beat_reg <= stats_beat_reg + 1'b1;
    end
  end

  // appended rows
  wire              app_issue;
  wire              app_valid;
  wire [DATA_W-1:0] app_data;
  wire              app_first;
  wire              app_last;
  wire [ JOB_W-1:0] app_job;
  wire [BEAT_W-1:0] app_base;
  wire [  JOBS-1:0] app_handed;
  wire              append_idle;
  wire              append_pushed;
  wire              append_answered;
  wire              write_idle;
  wire              app_open = (state_reg == J_IDLE) || (state_reg == J_WAIT);

  // the job whose writes are open, and its context
  reg  [ JOB_W-1:0] open_tag;
  reg  [ CTX_W-1:0] open_ctx;

  always @(*) begin : open_job
    integer t;
    integer c;
    open_tag = {JOB_W{1'b0}};
    open_ctx = {CTX_W{1'b0}};
    for (t = 0; t < JOBS; t = t + 1) begin
      if (write_open[t]) begin
        open_tag = t[JOB_W-1:0];
      end
    end
    for (c = 0; c < CTXS; c = c + 1) begin
      if (ctx_live_reg[c] && (ctx_tag_reg[c] == open_tag)) begin
        open_ctx = c[CTX_W-1:0];
      end
    end
  end

  bmx_att_out_append u_append (
      .clk              (clk),
      .rst_n            (rst_n),
      .poison           (poison),
      .flush            (flush),
      .open_tag         (open_tag),
      .open_tokens      (ctx_tokens_reg[open_ctx]),
      .open_beats       (ctx_append_beats_reg[open_ctx]),
      .new_job_valid    (ctx_valid),
      .new_job          (ctx_job),
      .rw_valid         (rw_valid),
      .rw_dest          (rw_dest),
      .rw_addr          (rw_addr),
      .rw_data          (rw_data),
      .apd_valid        (apd_valid),
      .apd_ready        (apd_ready),
      .apd_addr         (apd_addr),
      .apbuf_free_valid (apbuf_free_valid),
      .append_done_valid(append_done_valid),
      .append_done_job  (append_done_job),
      .send_open        (app_open && credit),
      .send_issue       (app_issue),
      .beat_valid       (app_valid),
      .beat_data        (app_data),
      .beat_first       (app_first),
      .beat_last        (app_last),
      .beat_job         (app_job),
      .beat_base        (app_base),
      .append_pushed    (append_pushed),
      .append_answered  (append_answered),
      .handed           (app_handed),
      .append_idle      (append_idle)
  );

  // beats in flight towards the write queues
  wire flight_up = issue || app_issue;
  wire flight_down = o_commit || app_valid;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      flight_reg <= {FLIGHT_W{1'b0}};
    end else begin
      flight_reg <= flight_reg + {{(FLIGHT_W - 1) {1'b0}}, flight_up} -
          {{(FLIGHT_W - 1) {1'b0}}, flight_down};
    end
  end

  // one source at a time: rows, statistics or appended rows
  wire in_valid = o_commit || stats_send || app_valid;
  wire [DATA_W-1:0] in_data = o_commit ? o_beat : stats_send ? stats_data : app_data;
  wire [STRB_W-1:0] in_strb = stats_send ? stats_strb : {STRB_W{1'b1}};
  wire in_first = o_commit ? tag_first_reg[LAST_AT] : stats_send ?
      (stats_beat_reg == {STATS_BEAT_W{1'b0}}) : app_first;
  wire in_last = o_commit ? tag_last_reg[LAST_AT] : stats_send ? stats_last : app_last;
  wire [JOB_W-1:0] in_job = app_valid ? app_job : job_tag_reg;
  wire [`BMX_ATT_WKIND_W-1:0] in_kind = o_commit ? `BMX_ATT_WKIND_O :
      stats_send ? `BMX_ATT_WKIND_STATS : `BMX_ATT_WKIND_APPEND;
  wire [BEAT_W-1:0] in_base = o_commit ? seg_base : stats_send ? job_stats_base_reg : app_base;

  assign seg_pop = o_commit && tag_first_reg[LAST_AT];

  bmx_att_out_write #(
      .BEAT_DEPTH(BEAT_DEPTH),
      .BEAT_PTR_W(BEAT_PTR_W),
      .HEAD_DEPTH(HEAD_DEPTH),
      .HEAD_PTR_W(HEAD_PTR_W)
  ) u_write (
      .clk            (clk),
      .rst_n          (rst_n),
      .poison         (poison),
      .flush          (flush),
      .in_valid       (in_valid),
      .in_data        (in_data),
      .in_strb        (in_strb),
      .in_first       (in_first),
      .in_last        (in_last),
      .in_job         (in_job),
      .in_kind        (in_kind),
      .in_base        (in_base),
      .beat_level     (beat_level),
      .head_level     (head_level),
      .burst_open     (burst_open),
      .wq_valid       (wq_valid),
      .wq_ready       (wq_ready),
      .wq_addr        (wq_addr),
      .wq_len         (wq_len),
      .wq_job         (wq_job),
      .wq_drop        (wq_drop),
      .wd_valid       (wd_valid),
      .wd_ready       (wd_ready),
      .wd_data        (wd_data),
      .wd_strb        (wd_strb),
      .wdone_valid    (wdone_valid),
      .wdone_job      (wdone_job),
      .wdone_resp     (wdone_resp),
      .werr_valid     (werr_valid),
      .werr_job       (werr_job),
      .werr_code      (werr_code),
      .werr_resp      (werr_resp),
      .append_pushed  (append_pushed),
      .append_answered(append_answered),
      .write_idle     (write_idle)
  );

  // job sequence
  wire reads_done = !(|tag_valid_reg[DATA_AT:1]);
  wire pipe_empty = !(|tag_valid_reg) && (flight_reg == {FLIGHT_W{1'b0}});
  wire written = pipe_empty && !burst_open && (beat_level == {(BEAT_PTR_W + 1) {1'b0}}) &&
      (head_level == {(HEAD_PTR_W + 1) {1'b0}}) && (seg_level == {(SEG_PTR_W + 1) {1'b0}});
  wire open_now = write_open[job_tag_reg] && (!job_append_reg || app_handed[job_tag_reg]);

  always @(*) begin
    state_next = state_reg;
    case (state_reg)
      J_IDLE: begin
        if (job_take) begin
          state_next = J_WAIT;
        end
      end
      J_WAIT: begin
        if (open_now) begin
          state_next = J_ROWS;
        end
      end
      J_ROWS: begin
        if (issue && word_last && row_last) begin
          state_next = J_TAIL;
        end
      end
      J_TAIL: begin
        if (reads_done) begin
          state_next = job_partial_reg ? J_STATS : J_FINISH;
        end
      end
      J_STATS: begin
        if (stats_taken) begin
          state_next = J_FINISH;
        end
      end
      J_FINISH: begin
        if (written) begin
          state_next = J_IDLE;
        end
      end
      default: begin
        if (pipe_empty && !burst_open) begin
          state_next = J_IDLE;
        end
      end
    endcase
    if ((state_reg != J_IDLE) && (state_reg != J_DROP) && job_poisoned) begin
      state_next = J_DROP;
    end
  end

  // the context is free once its last word and, for a partial job, its
  // statistics have been taken
  wire free_now = !job_poisoned && (((state_reg == J_TAIL) && reads_done && !job_partial_reg) ||
      stats_taken);
  wire done_now = !job_poisoned && (state_reg == J_FINISH) && written;

  reg odone_reg;
  reg ctx_free_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      state_reg    <= J_IDLE;
      odone_reg    <= 1'b0;
      ctx_free_reg <= 1'b0;
      ctx_live_reg <= {CTXS{1'b0}};
    end else begin
      state_reg    <= state_next;
      odone_reg    <= done_now;
      ctx_free_reg <= free_now;
      if (free_now) begin
        ctx_live_reg[job_ctx_reg] <= 1'b0;
      end
      if (ctx_valid) begin
        ctx_live_reg[ctx_ctx] <= 1'b1;
      end
    end
  end

  assign accdone_ready = (state_reg == J_IDLE);
  assign acc_rd_valid = tag_valid_reg[1];
  assign acc_rd_ctx = rd_ctx_reg;
  assign acc_rd_addr = rd_addr_reg;
  assign acc_rd_pair = rd_pair_reg;
  assign odone_valid = odone_reg;
  assign odone_job = job_tag_reg;
  assign ctx_free_valid = ctx_free_reg;
  assign ctx_free_ctx = job_ctx_reg;
  assign out_idle = (state_reg == J_IDLE) && factor_idle && write_idle && append_idle &&
      (flight_reg == {FLIGHT_W{1'b0}}) && (seg_level == {(SEG_PTR_W + 1) {1'b0}}) && !odone_reg &&
      !ctx_free_reg;

endmodule
