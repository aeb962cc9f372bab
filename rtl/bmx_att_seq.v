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
    input wire                      rdone_valid,
    input wire [   `BMX_DEST_W-1:0] rdone_dest,
    input wire [    `BMX_JOB_W-1:0] rdone_job,
    input wire [   `BMX_RESP_W-1:0] rdone_resp,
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
  localparam COUNT_W = JOB_W + 1;
  localparam CTXS = `BMX_ATT_CTXS;
  localparam CTX_W = `BMX_ATT_CTX_W;
  localparam DESC_W = `BMX_ATT_DESC_W;
  localparam ERR_W = `BMX_ERR_W;
  localparam RESP_W = `BMX_RESP_W;
  localparam RECORDS_W = 2;
  localparam QUIET_W = 3;
  localparam [QUIET_W-1:0] QUIET_CYCLES = 5;
  localparam [COUNT_W-1:0] COUNT_FULL = JOBS;
  localparam [JOB_W-1:0] JOB_ONE = 1;
  localparam [CTX_W-1:0] CTX_ONE = 1;

  // a tag's writes count as settled once wr_pending has been low for this many cycles before
  // the current one, so that a write error that the output unit reports up to this many
  // cycles after the response still fails the job before its done
  localparam SETTLE = 3;

  localparam STATE_W = 2;
  localparam [STATE_W-1:0] SEQ_RUN = 0;
  localparam [STATE_W-1:0] SEQ_DRAIN = 1;
  localparam [STATE_W-1:0] SEQ_FLUSH = 2;
  localparam [STATE_W-1:0] SEQ_REPORT = 3;

  // sequencer state
  reg  [  STATE_W-1:0] state_reg;
  reg  [  STATE_W-1:0] state_next;
  reg  [  QUIET_W-1:0] quiet_reg;
  reg  [  QUIET_W-1:0] quiet_next;

  // tags in ring order
  reg  [    JOB_W-1:0] head_reg;
  reg  [    JOB_W-1:0] head_next;
  reg  [    JOB_W-1:0] tail_reg;
  reg  [    JOB_W-1:0] tail_next;
  reg  [    JOB_W-1:0] walk_ptr_reg;
  reg  [    JOB_W-1:0] walk_ptr_next;
  reg  [  COUNT_W-1:0] count_reg;
  reg  [  COUNT_W-1:0] count_next;
  reg  [     JOBS-1:0] tag_valid_reg;
  reg  [     JOBS-1:0] tag_valid_next;
  reg  [     JOBS-1:0] tag_walked_reg;
  reg  [     JOBS-1:0] tag_walked_next;
  reg  [     JOBS-1:0] tag_odone_reg;
  reg  [     JOBS-1:0] tag_odone_next;
  reg  [     JOBS-1:0] tag_fence_reg;
  reg  [    CTX_W-1:0] tag_ctx_reg                                               [0:JOBS-1];
  reg  [     CTXS-1:0] ctx_busy_reg;
  reg  [     CTXS-1:0] ctx_busy_next;
  reg  [   SETTLE-1:0] pending_reg                                               [0:JOBS-1];

  // errors, good records owed and done
  reg  [RECORDS_W-1:0] records_reg;
  reg  [RECORDS_W-1:0] records_next;
  reg  [     JOBS-1:0] poison_reg;
  reg  [     JOBS-1:0] poison_next;
  reg                  fail_valid_reg;
  reg                  fail_valid_next;
  reg  [    JOB_W-1:0] fail_job_reg;
  reg  [    JOB_W-1:0] fail_job_next;
  reg  [    ERR_W-1:0] fail_code_reg;
  reg  [    ERR_W-1:0] fail_code_next;
  reg  [   RESP_W-1:0] fail_resp_reg;
  reg  [   RESP_W-1:0] fail_resp_next;
  reg                  abort_reg;
  reg                  abort_next;
  reg                  done_valid_reg;
  reg                  done_valid_next;
  reg  [    ERR_W-1:0] done_code_reg;
  reg  [    ERR_W-1:0] done_code_next;
  reg  [   RESP_W-1:0] done_resp_reg;
  reg  [   RESP_W-1:0] done_resp_next;

  // job context
  reg                  ctx_valid_reg;
  reg  [    CTX_W-1:0] ctx_ctx_reg;
  reg  [    JOB_W-1:0] ctx_job_reg;
  reg  [   DESC_W-1:0] ctx_desc_reg;
  reg                  units_idle_reg;

  wire                 running = (state_reg == SEQ_RUN);
  wire                 flushing = (state_reg == SEQ_FLUSH);
  wire                 draining = (state_reg == SEQ_DRAIN);
  wire                 reporting = (state_reg == SEQ_REPORT);

  // intake needs a free tag and context, and discards every job offered after an error
  wire                 intake_open = running && !fail_valid_reg && !abort_reg;
  wire                 tag_free = (count_reg != COUNT_FULL);
  wire                 ctx_free = (ctx_busy_reg != {CTXS{1'b1}});
  wire [    CTX_W-1:0] new_ctx = ctx_busy_reg[0] ? CTX_ONE : {CTX_W{1'b0}};
  wire                 accept = job_valid && intake_open && tag_free && ctx_free;
  assign job_ready = !intake_open || (tag_free && ctx_free);

  // write gate and fence: the oldest job, once every good record is back
  wire records_back = (records_reg == {RECORDS_W{1'b0}});

  genvar g;
  generate
    for (g = 0; g < JOBS; g = g + 1) begin : g_open
      localparam [JOB_W-1:0] TAG = g;
      assign write_open[g] = tag_valid_reg[g] && (head_reg == TAG) && records_back;
    end
  endgenerate

  // walker start in ring order
  wire walk_fence_open = !tag_fence_reg[walk_ptr_reg] || ((walk_ptr_reg == head_reg) && records_back);
  assign walk_valid = intake_open && tag_valid_reg[walk_ptr_reg] && !tag_walked_reg[walk_ptr_reg] &&
                      !poison_reg[walk_ptr_reg] && walk_fence_open;
  assign walk_ctx = tag_ctx_reg[walk_ptr_reg];
  wire walk_take = walk_valid && walk_ready;

  // error responses by kind and age
  wire rdone_error = rdone_valid && rdone_resp[`BMX_RESP_ERROR_BIT] &&
                     (rdone_dest != `BMX_ATT_DEST_DESC) && tag_valid_reg[rdone_job];
  wire perr_error = perr_valid && tag_valid_reg[perr_job];
  wire werr_error = werr_valid && tag_valid_reg[werr_job];
  wire [JOB_W-1:0] rdone_age = rdone_job - head_reg;
  wire [JOB_W-1:0] perr_age = perr_job - head_reg;
  wire [JOB_W-1:0] werr_age = werr_job - head_reg;
  wire [JOB_W-1:0] fail_age = fail_job_reg - head_reg;

  reg [ERR_W-1:0] rdone_code;
  always @(*) begin
    case (rdone_dest)
      `BMX_ATT_DEST_Q:      rdone_code = `BMX_ATT_ERR_Q_READ;
      `BMX_ATT_DEST_K:      rdone_code = `BMX_ATT_ERR_K_READ;
      `BMX_ATT_DEST_V:      rdone_code = `BMX_ATT_ERR_V_READ;
      `BMX_ATT_DEST_APPEND: rdone_code = `BMX_ATT_ERR_APPEND_READ;
      default:              rdone_code = `BMX_ATT_ERR_TABLE_READ;
    endcase
  end

  // the oldest error of the cycle, a read before a page error before a write on one tag
  wire pick_read = rdone_error && (!perr_error || (rdone_age <= perr_age)) &&
                   (!werr_error || (rdone_age <= werr_age));
  wire pick_page = !pick_read && perr_error && (!werr_error || (perr_age <= werr_age));
  wire error_any = rdone_error || perr_error || werr_error;
  wire error_seen = error_any && (running || draining);
  wire [JOB_W-1:0] error_job = pick_read ? rdone_job : pick_page ? perr_job : werr_job;
  wire [JOB_W-1:0] error_age = pick_read ? rdone_age : pick_page ? perr_age : werr_age;
  wire [ERR_W-1:0] error_code = pick_read ? rdone_code : pick_page ? `BMX_ATT_ERR_PAGE : werr_code;
  wire [RESP_W-1:0] error_resp = pick_read ? rdone_resp : pick_page ? `BMX_RESP_OKAY : werr_resp;
  wire error_older = error_seen && (!fail_valid_reg || (error_age < fail_age));

  // completion of the head job
  wire [SETTLE-1:0] head_pending = pending_reg[head_reg];
  wire head_settled = !wr_pending[head_reg] && (head_pending == {SETTLE{1'b0}});
  wire head_error = (rdone_error && (rdone_job == head_reg)) ||
                    (perr_error && (perr_job == head_reg)) || (werr_error && (werr_job == head_reg));
  wire head_finished = tag_valid_reg[head_reg] && tag_odone_reg[head_reg] &&
                       !poison_reg[head_reg] && head_settled && !head_error;

  wire done_fire = done_valid_reg && done_ready;
  wire done_good = done_fire && !reporting;

  // unit state
  wire units_idle = walk_idle && kv_idle && qk_idle && softmax_idle && pv_idle && out_idle &&
                    axi_idle;
  wire outputs_quiet = !walk_valid && !ctx_valid_reg && !done_valid_reg;
  wire all_poisoned = ((tag_valid_reg & ~poison_reg) == {JOBS{1'b0}});

  // registered so that no idle input reaches seq_idle in the same cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      units_idle_reg <= 1'b1;
    end else begin
      units_idle_reg <= units_idle;
    end
  end

  // tags and contexts
  always @(*) begin
    head_next       = head_reg;
    tail_next       = tail_reg;
    walk_ptr_next   = walk_ptr_reg;
    count_next      = count_reg;
    tag_valid_next  = tag_valid_reg;
    tag_walked_next = tag_walked_reg;
    tag_odone_next  = tag_odone_reg;
    ctx_busy_next   = ctx_busy_reg;

    if (walk_take) begin
      tag_walked_next[walk_ptr_reg] = 1'b1;
      walk_ptr_next                 = walk_ptr_reg + JOB_ONE;
    end
    if (odone_valid && tag_valid_reg[odone_job]) begin
      tag_odone_next[odone_job] = 1'b1;
    end
    if (ctx_free_valid) begin
      ctx_busy_next[ctx_free_ctx] = 1'b0;
    end
    if (accept) begin
      tag_valid_next[tail_reg]  = 1'b1;
      tag_walked_next[tail_reg] = 1'b0;
      tag_odone_next[tail_reg]  = 1'b0;
      tail_next                 = tail_reg + JOB_ONE;
      ctx_busy_next[new_ctx]    = 1'b1;
    end
    if (done_good) begin
      tag_valid_next[head_reg] = 1'b0;
      tag_odone_next[head_reg] = 1'b0;
      head_next                = head_reg + JOB_ONE;
    end
    count_next = count_reg + {{JOB_W{1'b0}}, accept} - {{JOB_W{1'b0}}, done_good};

    if (flushing) begin
      head_next       = {JOB_W{1'b0}};
      tail_next       = {JOB_W{1'b0}};
      walk_ptr_next   = {JOB_W{1'b0}};
      count_next      = {COUNT_W{1'b0}};
      tag_valid_next  = {JOBS{1'b0}};
      tag_walked_next = {JOBS{1'b0}};
      tag_odone_next  = {JOBS{1'b0}};
      ctx_busy_next   = {CTXS{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      head_reg       <= {JOB_W{1'b0}};
      tail_reg       <= {JOB_W{1'b0}};
      walk_ptr_reg   <= {JOB_W{1'b0}};
      count_reg      <= {COUNT_W{1'b0}};
      tag_valid_reg  <= {JOBS{1'b0}};
      tag_walked_reg <= {JOBS{1'b0}};
      tag_odone_reg  <= {JOBS{1'b0}};
      ctx_busy_reg   <= {CTXS{1'b0}};
    end else begin
      head_reg       <= head_next;
      tail_reg       <= tail_next;
      walk_ptr_reg   <= walk_ptr_next;
      count_reg      <= count_next;
      tag_valid_reg  <= tag_valid_next;
      tag_walked_reg <= tag_walked_next;
      tag_odone_reg  <= tag_odone_next;
      ctx_busy_reg   <= ctx_busy_next;
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      tag_fence_reg[tail_reg] <= job_desc[`BMX_ATT_CTL_FENCE];
      tag_ctx_reg[tail_reg]   <= new_ctx;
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

  // good records owed by the host, ignoring an extra rec_ok
  always @(*) begin
    records_next = records_reg;
    if (done_good && !(rec_ok && !records_back)) begin
      records_next = records_reg + 1'b1;
    end else if (!done_good && rec_ok && !records_back) begin
      records_next = records_reg - 1'b1;
    end
    if (flushing && abort_reg) begin
      records_next = {RECORDS_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      records_reg <= {RECORDS_W{1'b0}};
    end else begin
      records_reg <= records_next;
    end
  end

  // failed job, the oldest with an error, and poison from it onwards
  always @(*) begin : fail_logic
    integer t;
    fail_valid_next = fail_valid_reg;
    fail_job_next   = fail_job_reg;
    fail_code_next  = fail_code_reg;
    fail_resp_next  = fail_resp_reg;
    abort_next      = abort_reg || job_abort;

    if (error_older) begin
      fail_valid_next = 1'b1;
      fail_job_next   = error_job;
      fail_code_next  = error_code;
      fail_resp_next  = error_resp;
    end
    if ((flushing && abort_reg) || (done_fire && reporting)) begin
      fail_valid_next = 1'b0;
    end
    // an abort in the flush cycle itself is kept for one more flush
    if (flushing) begin
      abort_next = job_abort;
    end

    for (t = 0; t < JOBS; t = t + 1) begin
      poison_next[t] = tag_valid_reg[t] && !flushing &&
                       (abort_next || (fail_valid_next &&
                                       ((t[JOB_W-1:0] - head_reg) >= (fail_job_next - head_reg))));
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      fail_valid_reg <= 1'b0;
      abort_reg      <= 1'b0;
      poison_reg     <= {JOBS{1'b0}};
    end else begin
      fail_valid_reg <= fail_valid_next;
      abort_reg      <= abort_next;
      poison_reg     <= poison_next;
    end
  end

  always @(posedge clk) begin
    fail_job_reg  <= fail_job_next;
    fail_code_reg <= fail_code_next;
    fail_resp_reg <= fail_resp_next;
  end

  // error and abort sequence
  always @(*) begin
    state_next = state_reg;
    quiet_next = {QUIET_W{1'b0}};
    case (state_reg)
      SEQ_RUN: begin
        if (fail_valid_reg || abort_reg) begin
          state_next = SEQ_DRAIN;
        end
      end
      SEQ_DRAIN: begin
        // earlier jobs finish first, then every unit must stay idle for a few cycles so that
        // a command taken in the last cycle shows as busy
        if (all_poisoned && outputs_quiet && units_idle_reg) begin
          quiet_next = (quiet_reg == QUIET_CYCLES) ? quiet_reg : quiet_reg + 1'b1;
        end
        if (quiet_reg == QUIET_CYCLES) begin
          state_next = SEQ_FLUSH;
        end
      end
      SEQ_FLUSH: begin
        state_next = (abort_reg || job_abort) ? SEQ_RUN : SEQ_REPORT;
      end
      default: begin
        if (done_fire) begin
          state_next = SEQ_RUN;
        end
      end
    endcase
    if (job_abort && !flushing) begin
      state_next = SEQ_DRAIN;
      quiet_next = {QUIET_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= SEQ_RUN;
      quiet_reg <= {QUIET_W{1'b0}};
    end else begin
      state_reg <= state_next;
      quiet_reg <= quiet_next;
    end
  end

  // done to the host, in ring order
  always @(*) begin
    done_valid_next = done_valid_reg;
    done_code_next  = done_code_reg;
    done_resp_next  = done_resp_reg;
    if (done_fire) begin
      done_valid_next = 1'b0;
    end else if (!done_valid_reg && head_finished && (running || draining)) begin
      done_valid_next = 1'b1;
      done_code_next  = `BMX_ERR_NONE;
      done_resp_next  = `BMX_RESP_OKAY;
    end
    if (flushing && !abort_reg) begin
      done_valid_next = 1'b1;
      done_code_next  = fail_code_reg;
      done_resp_next  = fail_resp_reg;
    end
    // an abort withdraws a done that the host has not taken
    if (job_abort || abort_reg) begin
      done_valid_next = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      done_valid_reg <= 1'b0;
    end else begin
      done_valid_reg <= done_valid_next;
    end
  end

  always @(posedge clk) begin
    done_code_reg <= done_code_next;
    done_resp_reg <= done_resp_next;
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
      ctx_job_reg  <= tail_reg;
      ctx_desc_reg <= job_desc;
    end
  end

  assign ctx_valid = ctx_valid_reg;
  assign ctx_ctx = ctx_ctx_reg;
  assign ctx_job = ctx_job_reg;
  assign ctx_desc = ctx_desc_reg;
  assign poison = poison_reg;
  assign flush = flushing;

  assign done_valid = done_valid_reg;
  assign done_code = done_code_reg;
  assign done_resp = done_resp_reg;
  assign seq_idle = running && (count_reg == {COUNT_W{1'b0}}) &&
                    (ctx_busy_reg == {CTXS{1'b0}}) && outputs_quiet && units_idle_reg;
  assign seq_error = fail_valid_reg || abort_reg || !running;

endmodule
