`include "bmx_att_defs.vh"

module bmx_att_seq (
    input wire clk,
    input wire rst_n,

    // jobs from the host
    input  wire                       job_valid,
    output wire                       job_ready,
    input  wire [`BMX_ATT_DESC_W-1:0] job_desc,
    /* verilator lint_off UNUSEDSIGNAL */
    // the host keeps the ring index of every job it hands over
    input  wire [   `BMX_INDEX_W-1:0] job_index,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                       done_valid,
    input  wire                       done_ready,
    output wire [     `BMX_ERR_W-1:0] done_code,
    output wire [    `BMX_RESP_W-1:0] done_resp,
    input  wire                       rec_ok,
    input  wire                       job_abort,
    output wire                       seq_idle,
    output wire                       seq_error,

    // job context
    output wire                       ctx_valid,
    output wire [ `BMX_ATT_CTX_W-1:0] ctx_ctx,
    output wire [     `BMX_JOB_W-1:0] ctx_job,
    output wire [`BMX_ATT_DESC_W-1:0] ctx_desc,
    output wire [      `BMX_JOBS-1:0] poison,
    output wire                       flush,
    output wire [      `BMX_JOBS-1:0] write_open,

    // walker start
    output wire                      walk_valid,
    input  wire                      walk_ready,
    output wire [`BMX_ATT_CTX_W-1:0] walk_ctx,

    // errors and completion
    input wire                      rerr_valid,
    input wire [   `BMX_DEST_W-1:0] rerr_dest,
    input wire [    `BMX_JOB_W-1:0] rerr_job,
    input wire [   `BMX_RESP_W-1:0] rerr_resp,
    input wire                      perr_valid,
    input wire [    `BMX_JOB_W-1:0] perr_job,
    input wire                      werr_valid,
    input wire [    `BMX_JOB_W-1:0] werr_job,
    input wire [    `BMX_ERR_W-1:0] werr_code,
    input wire [   `BMX_RESP_W-1:0] werr_resp,
    input wire                      odone_valid,
    input wire [    `BMX_JOB_W-1:0] odone_job,
    input wire                      ctx_free_valid,
    input wire [`BMX_ATT_CTX_W-1:0] ctx_free_ctx,
    input wire [     `BMX_JOBS-1:0] wr_pending,

    // unit idle
    input wire walk_idle,
    input wire kv_idle,
    input wire qk_idle,
    input wire softmax_idle,
    input wire pv_idle,
    input wire out_idle,
    input wire axi_idle
);

  localparam JOBS = `BMX_JOBS;
  localparam JOB_W = `BMX_JOB_W;
  localparam CTXS = `BMX_ATT_CTXS;
  localparam CTX_W = `BMX_ATT_CTX_W;
  localparam DESC_W = `BMX_ATT_DESC_W;
  localparam ERR_W = `BMX_ERR_W;
  localparam RESP_W = `BMX_RESP_W;
  localparam [JOB_W-1:0] JOB_ONE = 1;
  localparam [CTX_W-1:0] CTX_ONE = 1;

  // a tag's writes count as settled once wr_pending has been low for this many cycles before
  // the current one, so that a write error that the output unit reports up to this many
  // cycles after the response still fails the job before its done
  localparam SETTLE = 3;

  // tags in ring order
  wire [ JOB_W-1:0] head;
  wire [ JOB_W-1:0] tail;
  wire [  JOBS-1:0] tag_valid;
  wire [  JOBS-1:0] tag_walked;
  wire              tags_full;
  wire              tags_empty;
  reg  [ JOB_W-1:0] walk_ptr_reg;
  reg  [ JOB_W-1:0] walk_ptr_next;
  reg  [  JOBS-1:0] tag_odone_reg;
  reg  [  JOBS-1:0] tag_odone_next;
  reg  [  JOBS-1:0] tag_fence_reg;
  reg  [ CTX_W-1:0] tag_ctx_reg                                               [0:JOBS-1];
  reg  [  CTXS-1:0] ctx_busy_reg;
  reg  [  CTXS-1:0] ctx_busy_next;
  reg  [SETTLE-1:0] pending_reg                                               [0:JOBS-1];

  // job context
  reg               ctx_valid_reg;
  reg  [ CTX_W-1:0] ctx_ctx_reg;
  reg  [ JOB_W-1:0] ctx_job_reg;
  reg  [DESC_W-1:0] ctx_desc_reg;

  // error sequence
  wire              flushing;
  wire              records_back;
  wire              done_good;

  // intake needs a free tag and context, and discards every job offered after an error
  wire              intake_open = !seq_error;
  wire              tag_free = !tags_full;
  wire              ctx_free = (ctx_busy_reg != {CTXS{1'b1}});
  wire [ CTX_W-1:0] new_ctx = ctx_busy_reg[0] ? CTX_ONE : {CTX_W{1'b0}};
  wire              accept = job_valid && intake_open && tag_free && ctx_free;
  assign job_ready = !intake_open || (tag_free && ctx_free);

  // write gate and fence: the oldest job, once every good record is back
  genvar g;
  generate
    for (g = 0; g < JOBS; g = g + 1) begin : g_open
      localparam [JOB_W-1:0] TAG = g;
      assign write_open[g] = tag_valid[g] && (head == TAG) && records_back;
    end
  endgenerate

  // walker start in ring order
  wire walk_fence_open = !tag_fence_reg[walk_ptr_reg] || ((walk_ptr_reg == head) && records_back);
  assign walk_valid = intake_open && tag_valid[walk_ptr_reg] && !tag_walked[walk_ptr_reg] &&
                      !poison[walk_ptr_reg] && walk_fence_open;
  assign walk_ctx = tag_ctx_reg[walk_ptr_reg];
  wire walk_take = walk_valid && walk_ready;

  // error responses by kind and age
  wire rerr_error = rerr_valid && (rerr_dest != `BMX_ATT_DEST_DESC) && tag_valid[rerr_job];
  wire perr_error = perr_valid && tag_valid[perr_job];
  wire werr_error = werr_valid && tag_valid[werr_job];
  wire [JOB_W-1:0] rerr_age = rerr_job - head;
  wire [JOB_W-1:0] perr_age = perr_job - head;
  wire [JOB_W-1:0] werr_age = werr_job - head;

  reg [ERR_W-1:0] rerr_code;
  always @(*) begin
    case (rerr_dest)
      `BMX_ATT_DEST_Q:      rerr_code = `BMX_ATT_ERR_Q_READ;
      `BMX_ATT_DEST_K:      rerr_code = `BMX_ATT_ERR_K_READ;
      `BMX_ATT_DEST_V:      rerr_code = `BMX_ATT_ERR_V_READ;
      `BMX_ATT_DEST_APPEND: rerr_code = `BMX_ATT_ERR_APPEND_READ;
      default:              rerr_code = `BMX_ATT_ERR_TABLE_READ;
    endcase
  end

  // the oldest error of the cycle, a read before a page error before a write on one tag
  wire pick_read = rerr_error && (!perr_error || (rerr_age <= perr_age)) &&
                   (!werr_error || (rerr_age <= werr_age));
  wire pick_page = !pick_read && perr_error && (!werr_error || (perr_age <= werr_age));
  wire error_any = rerr_error || perr_error || werr_error;
  wire [JOB_W-1:0] error_job = pick_read ? rerr_job : pick_page ? perr_job : werr_job;
  wire [ERR_W-1:0] error_code = pick_read ? rerr_code : pick_page ? `BMX_ATT_ERR_PAGE : werr_code;
  wire [RESP_W-1:0] error_resp = pick_read ? rerr_resp : pick_page ? `BMX_RESP_OKAY : werr_resp;

  // completion of the head job
  wire [SETTLE-1:0] head_pending = pending_reg[head];
  wire head_settled = !wr_pending[head] && (head_pending == {SETTLE{1'b0}});
  wire head_error = (rerr_error && (rerr_job == head)) ||
                    (perr_error && (perr_job == head)) || (werr_error && (werr_job == head));
  wire head_done = tag_odone_reg[head] && head_settled && !head_error;

  // unit state
  wire units_idle = walk_idle && kv_idle && qk_idle && softmax_idle && pv_idle && out_idle &&
                    axi_idle;
  wire commands_quiet = !walk_valid && !ctx_valid_reg;
  wire jobs_empty = tags_empty && (ctx_busy_reg == {CTXS{1'b0}});

  // tags and contexts
  bmx_seq_tags u_tags (
      .clk       (clk),
      .rst_n     (rst_n),
      .accept    (accept),
      .done_good (done_good),
      .flushing  (flushing),
      .walk_take (walk_take),
      .walk_job  (walk_ptr_reg),
      .head      (head),
      .tail      (tail),
      .tag_valid (tag_valid),
      .tag_walked(tag_walked),
      .full      (tags_full),
      .empty     (tags_empty)
  );

  always @(*) begin
    walk_ptr_next  = walk_ptr_reg;
    tag_odone_next = tag_odone_reg;
    ctx_busy_next  = ctx_busy_reg;

    if (walk_take) begin
      walk_ptr_next = walk_ptr_reg + JOB_ONE;
    end
    if (odone_valid && tag_valid[odone_job]) begin
      tag_odone_next[odone_job] = 1'b1;
    end
    if (ctx_free_valid) begin
      ctx_busy_next[ctx_free_ctx] = 1'b0;
    end
    if (accept) begin
      tag_odone_next[tail]   = 1'b0;
      ctx_busy_next[new_ctx] = 1'b1;
    end
    if (done_good) begin
      tag_odone_next[head] = 1'b0;
    end

    if (flushing) begin
      walk_ptr_next  = {JOB_W{1'b0}};
      tag_odone_next = {JOBS{1'b0}};
      ctx_busy_next  = {CTXS{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      walk_ptr_reg  <= {JOB_W{1'b0}};
      tag_odone_reg <= {JOBS{1'b0}};
      ctx_busy_reg  <= {CTXS{1'b0}};
    end else begin
      walk_ptr_reg  <= walk_ptr_next;
      tag_odone_reg <= tag_odone_next;
      ctx_busy_reg  <= ctx_busy_next;
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      tag_fence_reg[tail] <= job_desc[`BMX_ATT_CTL_FENCE];
      tag_ctx_reg[tail]   <= new_ctx;
    end
  end

  // write responses outstanding in the last cycles, per tag
  always @(posedge clk) begin : pending_update
    integer t;
    for (t = 0; t < JOBS; t = t + 1) begin
      if (!rst_n) begin
        pending_reg[t] <= {SETTLE{1'b1}};
      end else begin
        pending_reg[t] <= {pending_reg[t][SETTLE-2:0], wr_pending[t]};
      end
    end
  end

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
      ctx_ctx_reg  <= new_ctx;
      ctx_job_reg  <= tail;
      ctx_desc_reg <= job_desc;
    end
  end

  assign ctx_valid = ctx_valid_reg;
  assign ctx_ctx = ctx_ctx_reg;
  assign ctx_job = ctx_job_reg;
  assign ctx_desc = ctx_desc_reg;
  assign flush = flushing;

  /* verilator lint_off PINCONNECTEMPTY */
  bmx_seq_fail u_fail (
      .clk           (clk),
      .rst_n         (rst_n),
      .done_valid    (done_valid),
      .done_ready    (done_ready),
      .done_code     (done_code),
      .done_resp     (done_resp),
      .done_good     (done_good),
      .rec_ok        (rec_ok),
      .job_abort     (job_abort),
      .seq_idle      (seq_idle),
      .seq_error     (seq_error),
      .running       (),
      .flushing      (flushing),
      .poison        (poison),
      .gate_open     (records_back),
      .head          (head),
      .tag_valid     (tag_valid),
      .head_done     (head_done),
      .jobs_empty    (jobs_empty),
      .drain_hold    (1'b0),
      .error_valid   (error_any),
      .error_job     (error_job),
      .error_code    (error_code),
      .error_resp    (error_resp),
      .commands_quiet(commands_quiet),
      .units_idle    (units_idle)
  );
  /* verilator lint_on PINCONNECTEMPTY */

endmodule
