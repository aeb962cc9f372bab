`include "bmx_att_defs.vh"

module bmx_att_seq_formal (
    input wire clk,
    input wire rst_n,

    input wire                       job_valid,
    input wire [`BMX_ATT_DESC_W-1:0] job_desc,
    input wire [   `BMX_INDEX_W-1:0] job_index,
    input wire                       done_ready,
    input wire                       rec_ok,
    input wire                       job_abort,

    input wire walk_ready,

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

  wire                       job_ready;
  wire                       done_valid;
  wire [     `BMX_ERR_W-1:0] done_code;
  wire [    `BMX_RESP_W-1:0] done_resp;
  wire                       seq_idle;
  wire                       seq_error;
  wire                       ctx_valid;
  wire [          CTX_W-1:0] ctx_ctx;
  wire [          JOB_W-1:0] ctx_job;
  wire [`BMX_ATT_DESC_W-1:0] ctx_desc;
  wire [           JOBS-1:0] poison;
  wire                       flush;
  wire [           JOBS-1:0] write_open;
  wire                       walk_valid;
  wire [          CTX_W-1:0] walk_ctx;

  bmx_att_seq dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .job_valid     (job_valid),
      .job_ready     (job_ready),
      .job_desc      (job_desc),
      .job_index     (job_index),
      .done_valid    (done_valid),
      .done_ready    (done_ready),
      .done_code     (done_code),
      .done_resp     (done_resp),
      .rec_ok        (rec_ok),
      .job_abort     (job_abort),
      .seq_idle      (seq_idle),
      .seq_error     (seq_error),
      .ctx_valid     (ctx_valid),
      .ctx_ctx       (ctx_ctx),
      .ctx_job       (ctx_job),
      .ctx_desc      (ctx_desc),
      .poison        (poison),
      .flush         (flush),
      .write_open    (write_open),
      .walk_valid    (walk_valid),
      .walk_ready    (walk_ready),
      .walk_ctx      (walk_ctx),
      .rerr_valid    (rerr_valid),
      .rerr_dest     (rerr_dest),
      .rerr_job      (rerr_job),
      .rerr_resp     (rerr_resp),
      .perr_valid    (perr_valid),
      .perr_job      (perr_job),
      .werr_valid    (werr_valid),
      .werr_job      (werr_job),
      .werr_code     (werr_code),
      .werr_resp     (werr_resp),
      .odone_valid   (odone_valid),
      .odone_job     (odone_job),
      .ctx_free_valid(ctx_free_valid),
      .ctx_free_ctx  (ctx_free_ctx),
      .wr_pending    (wr_pending),
      .walk_idle     (walk_idle),
      .kv_idle       (kv_idle),
      .qk_idle       (qk_idle),
      .softmax_idle  (softmax_idle),
      .pv_idle       (pv_idle),
      .out_idle      (out_idle),
      .axi_idle      (axi_idle)
  );

  // reset in the first cycle
  `include "bmx_formal_reset.vh"

  wire done_fire = done_valid && done_ready;
  wire done_good = done_fire && (done_code == `BMX_ERR_NONE);
  wire walk_take = walk_valid && walk_ready;
  wire [JOB_W-1:0] walk_tag = dut.walk_ptr_reg;

  // jobs inside in ring order, with their contexts, fence bits and walker starts
  reg [JOBS-1:0] live_reg;
  reg [JOBS-1:0] walked_reg;
  reg [JOBS-1:0] odone_reg;
  reg [JOBS-1:0] fence_reg;
  reg [JOB_W-1:0] oldest_reg;
  reg [JOB_W-1:0] next_walk_reg;
  reg [CTX_W-1:0] ctx_of_reg[0:JOBS-1];
  reg [CTXS-1:0] owned_reg;
  reg [JOB_W-1:0] owner_reg[0:CTXS-1];

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      live_reg      <= {JOBS{1'b0}};
      walked_reg    <= {JOBS{1'b0}};
      oldest_reg    <= {JOB_W{1'b0}};
      next_walk_reg <= {JOB_W{1'b0}};
      owned_reg     <= {CTXS{1'b0}};
    end else begin
      if (ctx_free_valid) begin
        owned_reg[ctx_free_ctx] <= 1'b0;
      end
      if (ctx_valid) begin
        live_reg[ctx_job]   <= 1'b1;
        walked_reg[ctx_job] <= 1'b0;
        odone_reg[ctx_job]  <= 1'b0;
        fence_reg[ctx_job]  <= ctx_desc[`BMX_ATT_CTL_FENCE];
        ctx_of_reg[ctx_job] <= ctx_ctx;
        owned_reg[ctx_ctx]  <= 1'b1;
        owner_reg[ctx_ctx]  <= ctx_job;
      end
      if (odone_valid) begin
        odone_reg[odone_job] <= 1'b1;
      end
      if (walk_take) begin
        walked_reg[walk_tag] <= 1'b1;
        next_walk_reg        <= next_walk_reg + 1'b1;
      end
      if (done_good) begin
        live_reg[oldest_reg] <= 1'b0;
        oldest_reg           <= oldest_reg + 1'b1;
      end
    end
  end

  reg [JOBS-1:0] pending_past_reg;

  always @(posedge clk) begin
    pending_past_reg <= wr_pending;
  end

  // good records owed by the host, dropped by an abort
  reg [1:0] owed_reg;

  always @(posedge clk) begin
    if (!rst_n || (flush && dut.u_fail.abort_reg)) begin
      owed_reg <= 2'd0;
    end else begin
      owed_reg <= owed_reg + {1'b0, done_good} - {1'b0, rec_ok};
    end
  end

  // The host holds an offer until it is taken, answers each good done with at most one
  // rec_ok, and aborts only on a failed record write. The output unit frees only the
  // context of a job that the walker has taken, reports completion and pending writes only
  // of jobs inside, starts no write of a job after its completion, and reports write
  // errors with their own codes.
  reg job_wait_reg;
  reg [`BMX_ATT_DESC_W-1:0] job_desc_reg;

  always @(posedge clk) begin
    job_wait_reg <= rst_n && job_valid && !job_ready && !job_abort;
    job_desc_reg <= job_desc;
  end

  wire [JOB_W-1:0] free_owner = owner_reg[ctx_free_ctx];

  always @(*) begin
    if (rst_n) begin
      assume (!werr_valid || (werr_code >= `BMX_ATT_ERR_O_WRITE &&
                              werr_code <= `BMX_ATT_ERR_APPEND_WRITE));
      assume (!rec_ok || owed_reg != 2'd0);
      assume (!job_abort || owed_reg != 2'd0);
      assume (!ctx_free_valid || (owned_reg[ctx_free_ctx] && walked_reg[free_owner]));
      assume (!odone_valid || (live_reg[odone_job] && walked_reg[odone_job]));
      assume ((wr_pending & ~live_reg) == {JOBS{1'b0}});
    end
    if (rst_n && !init_reg) begin
      assume ((wr_pending & ~pending_past_reg & odone_reg) == {JOBS{1'b0}});
    end
    if (rst_n && !init_reg && job_wait_reg && !dut.u_fail.abort_reg) begin
      assume (job_valid && job_desc == job_desc_reg);
    end
  end

  // a job is inside from its acceptance, one cycle ahead of its ctx_valid
  wire [JOBS-1:0] ctx_job_bit = {{(JOBS - 1) {1'b0}}, ctx_valid} << ctx_job;
  wire [JOBS-1:0] live_now = live_reg | ctx_job_bit;
  wire [JOBS-1:0] walked_now = walked_reg & ~ctx_job_bit;
  wire [JOBS-1:0] fence_now = ctx_valid ? ((fence_reg & ~ctx_job_bit) |
      ({JOBS{ctx_desc[`BMX_ATT_CTL_FENCE]}} & ctx_job_bit)) : fence_reg;
  wire [CTX_W-1:0] walk_tag_ctx = (ctx_valid && ctx_job == walk_tag) ? ctx_ctx :
      ctx_of_reg[walk_tag];
  wire walk_ctx_owned = owned_reg[walk_ctx] || (ctx_valid && ctx_ctx == walk_ctx);

  integer t;
  reg [JOBS-1:0] gate_ok;

  always @(*) begin
    for (t = 0; t < JOBS; t = t + 1) begin
      gate_ok[t] = !write_open[t] || (live_now[t] && oldest_reg == t && owed_reg == 2'd0);
    end
  end

  always @(posedge clk) begin
    if (rst_n && !init_reg) begin
      // a context goes to one job at a time and the walker starts a job on its own one
      a_ctx_free : assert (!ctx_valid || !owned_reg[ctx_ctx]);
      a_walk_ctx : assert (!walk_valid || (walk_ctx_owned && walk_tag_ctx == walk_ctx));
      // walker starts in ring order, once per job
      a_walk_order :
      assert (!walk_valid || (walk_tag == next_walk_reg && live_now[walk_tag] &&
                                             !walked_now[walk_tag]));
      // a fenced job starts only as the oldest, with every earlier record back
      a_fence :
      assert (!walk_valid || !fence_now[walk_tag] || (walk_tag == oldest_reg && owed_reg == 2'd0));
      // the write gate opens for the oldest job only, with every earlier record back good
      a_write_gate : assert (gate_ok == {JOBS{1'b1}});
      // good dones in ring order, after the output and every write response
      a_done_order :
      assert (!(done_valid && done_code == `BMX_ERR_NONE) ||
                              (live_reg[oldest_reg] && odone_reg[oldest_reg] &&
                               !wr_pending[oldest_reg]));
    end
  end

endmodule
