`include "bmx_defs.vh"

module bmx_seq (
    input wire clk,
    input wire rst_n,

    // jobs from the host
    input  wire                    job_valid,
    output wire                    job_ready,
    input  wire [ `BMX_DESC_W-1:0] job_desc,
    /* verilator lint_off UNUSEDSIGNAL */
    // the host keeps the ring index of every job it hands over
    input  wire [`BMX_INDEX_W-1:0] job_index,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                    done_valid,
    input  wire                    done_ready,
    output wire [  `BMX_ERR_W-1:0] done_code,
    output wire [ `BMX_RESP_W-1:0] done_resp,
    input  wire                    rec_ok,
    input  wire                    job_abort,
    output wire                    seq_idle,
    output wire                    seq_error,

    // job context
    output wire                   ctx_valid,
    output wire [ `BMX_JOB_W-1:0] ctx_job,
    output wire [`BMX_DESC_W-1:0] ctx_desc,
    output wire [  `BMX_JOBS-1:0] poison,
    output wire                   flush,

    // loads
    output wire                       ld_valid,
    input  wire                       ld_ready,
    output wire [     `BMX_JOB_W-1:0] ld_job,
    output wire [    `BMX_KIND_W-1:0] ld_kind,
    output wire                       ld_half,
    output wire [`BMX_TILE_IDX_W-1:0] ld_tm0,
    output wire [`BMX_TILE_IDX_W-1:0] ld_tn0,
    output wire [   `BMX_BLOCK_W-1:0] ld_bm,
    output wire [   `BMX_BLOCK_W-1:0] ld_bn,
    output wire [     `BMX_DIM_W-1:0] ld_k0,
    output wire [      `BMX_KP_W-1:0] ld_kv,
    output wire [   `BMX_PITCH_W-1:0] ld_pitch,
    output wire [   `BMX_BANK_AW-1:0] ld_base,
    input  wire                       ld_issued,
    input  wire                       ld_issued_half,
    input  wire [    `BMX_KIND_W-1:0] ld_issued_kind,
    input  wire [   `BMX_ISSUE_W-1:0] ld_issued_count,

    // read completions
    input wire                        rdone_valid,
    input wire [     `BMX_DEST_W-1:0] rdone_dest,
    input wire [`BMX_DEST_ADDR_W-1:0] rdone_addr,
    input wire [      `BMX_JOB_W-1:0] rdone_job,
    input wire [     `BMX_RESP_W-1:0] rdone_resp,

    // compute
    output wire                     cmp_valid,
    input  wire                     cmp_ready,
    output wire [   `BMX_JOB_W-1:0] cmp_job,
    output wire                     cmp_half,
    output wire [  `BMX_TILE_W-1:0] cmp_ti,
    output wire [  `BMX_TILE_W-1:0] cmp_tj,
    output wire [`BMX_GROUPS_W-1:0] cmp_groups,
    output wire [ `BMX_VALID_W-1:0] cmp_kv_last,
    output wire [ `BMX_VALID_W-1:0] cmp_mv,
    output wire [ `BMX_VALID_W-1:0] cmp_nv,
    output wire [  `BMX_SLOT_W-1:0] cmp_slot,
    output wire                     cmp_first,
    output wire                     cmp_last,
    output wire                     cmp_release,
    output wire [ `BMX_PITCH_W-1:0] cmp_a_pitch,
    output wire [ `BMX_PITCH_W-1:0] cmp_b_pitch,
    output wire [ `BMX_BANK_AW-1:0] cmp_b_base,
    input  wire                     half_free,
    input  wire                     half_free_id,

    // drain
    output wire                    dr_valid,
    input  wire                    dr_ready,
    output wire [  `BMX_JOB_W-1:0] dr_job,
    output wire [ `BMX_SLOT_W-1:0] dr_slot0,
    output wire [`BMX_BLOCK_W-1:0] dr_bn,
    output wire [`BMX_VALID_W-1:0] dr_mv,
    input  wire                    dr_done,

    // stores
    output wire                       st_valid,
    input  wire                       st_ready,
    output wire [     `BMX_JOB_W-1:0] st_job,
    output wire [`BMX_TILE_IDX_W-1:0] st_tm,
    output wire [`BMX_TILE_IDX_W-1:0] st_tn0,
    output wire [   `BMX_BLOCK_W-1:0] st_bn,
    output wire                       st_first,
    input  wire                       st_done,
    input  wire [     `BMX_JOB_W-1:0] st_done_job,
    input  wire [      `BMX_JOBS-1:0] wr_pending,
    input  wire                       wdone_valid,
    input  wire [     `BMX_JOB_W-1:0] wdone_job,
    input  wire [    `BMX_RESP_W-1:0] wdone_resp,

    // unit idle
    input wire agen_idle,
    input wire axi_idle,
    input wire spad_idle,
    input wire racc_idle,
    input wire epi_idle
);

  localparam STATE_W = 2;
  localparam [STATE_W-1:0] SEQ_RUN = 0;
  localparam [STATE_W-1:0] SEQ_DRAIN = 1;
  localparam [STATE_W-1:0] SEQ_FLUSH = 2;
  localparam [STATE_W-1:0] SEQ_REPORT = 3;

  localparam JOBS = `BMX_JOBS;
  localparam JOB_W = `BMX_JOB_W;
  localparam COUNT_W = JOB_W + 1;
  localparam STORES_W = 6;
  localparam QUIET_W = 3;
  localparam [QUIET_W-1:0] QUIET_CYCLES = 5;
  localparam TAIL_W = `BMX_ROW_W;
  localparam TILES_W = `BMX_TILES_W;
  localparam BLOCK_W = `BMX_BLOCK_W;
  localparam KP_W = `BMX_KP_W;
  localparam WORDS_W = `BMX_BANK_AW;
  localparam ERR_W = `BMX_ERR_W;
  localparam RESP_W = `BMX_RESP_W;
  localparam RECORDS_W = 2;

  // sequencer state
  reg  [          STATE_W-1:0] state_reg;
  reg  [          STATE_W-1:0] state_next;

  // job tags, allocated in turn
  reg  [            JOB_W-1:0] head_reg;
  reg  [            JOB_W-1:0] head_next;
  reg  [            JOB_W-1:0] tail_reg;
  reg  [            JOB_W-1:0] tail_next;
  reg  [          COUNT_W-1:0] count_reg;
  reg  [          COUNT_W-1:0] count_next;
  reg  [             JOBS-1:0] tag_valid_reg;
  reg  [             JOBS-1:0] tag_valid_next;
  reg  [             JOBS-1:0] tag_ready_reg;
  reg  [             JOBS-1:0] tag_ready_next;
  reg  [             JOBS-1:0] tag_walked_reg;
  reg  [             JOBS-1:0] tag_walked_next;

  // job table
  reg  [           TAIL_W-1:0] job_m_reg                           [0:JOBS-1];
  reg  [           TAIL_W-1:0] job_n_reg                           [0:JOBS-1];
  reg  [       `BMX_DIM_W-1:0] job_k_reg                           [0:JOBS-1];
  reg  [          TILES_W-1:0] job_mt_reg                          [0:JOBS-1];
  reg  [          TILES_W-1:0] job_nt_reg                          [0:JOBS-1];
  reg  [          BLOCK_W-1:0] job_bm_reg                          [0:JOBS-1];
  reg  [          BLOCK_W-1:0] job_bn_reg                          [0:JOBS-1];
  reg  [             KP_W-1:0] job_kp_reg                          [0:JOBS-1];
  reg  [          WORDS_W-1:0] job_a_words_reg                     [0:JOBS-1];
  reg  [             JOBS-1:0] job_mx_reg;
  reg  [             JOBS-1:0] job_trans_a_reg;
  reg  [             JOBS-1:0] job_trans_b_reg;
  reg  [             JOBS-1:0] job_fence_reg;

  // store accounting
  reg  [         STORES_W-1:0] stores_reg                          [0:JOBS-1];
  reg  [         STORES_W-1:0] stores_next                         [0:JOBS-1];
  reg  [             JOBS-1:0] stores_end_reg;
  reg  [             JOBS-1:0] stores_end_next;
  reg  [             JOBS-1:0] finished_reg;
  reg  [             JOBS-1:0] finished_next;

  // job order and errors
  reg  [        RECORDS_W-1:0] records_reg;
  reg  [        RECORDS_W-1:0] records_next;
  reg  [             JOBS-1:0] poison_reg;
  reg  [             JOBS-1:0] poison_next;
  reg                          fail_valid_reg;
  reg                          fail_valid_next;
  reg  [            JOB_W-1:0] fail_job_reg;
  reg  [            JOB_W-1:0] fail_job_next;
  reg  [            ERR_W-1:0] fail_code_reg;
  reg  [            ERR_W-1:0] fail_code_next;
  reg  [           RESP_W-1:0] fail_resp_reg;
  reg  [           RESP_W-1:0] fail_resp_next;
  reg                          abort_reg;
  reg                          abort_next;
  reg  [          QUIET_W-1:0] quiet_reg;
  reg  [          QUIET_W-1:0] quiet_next;

  // done
  reg                          done_valid_reg;
  reg                          done_valid_next;
  reg  [       `BMX_ERR_W-1:0] done_code_reg;
  reg  [       `BMX_ERR_W-1:0] done_code_next;
  reg  [      `BMX_RESP_W-1:0] done_resp_reg;
  reg  [      `BMX_RESP_W-1:0] done_resp_next;

  // job context
  reg                          ctx_valid_reg;
  reg  [            JOB_W-1:0] ctx_job_reg;
  reg  [      `BMX_DESC_W-1:0] ctx_desc_reg;

  // sub-unit wires
  wire                         shape_valid;
  wire [            JOB_W-1:0] shape_job;
  wire [          TILES_W-1:0] shape_mt;
  wire [          TILES_W-1:0] shape_nt;
  wire [          BLOCK_W-1:0] shape_bm;
  wire [          BLOCK_W-1:0] shape_bn;
  wire [             KP_W-1:0] shape_kp;
  wire [          WORDS_W-1:0] shape_a_words;
  wire                         shape_busy;

  wire [            JOB_W-1:0] walk_job;
  wire                         walk_take;
  wire                         view_half;
  wire                         view_loaded;
  wire                         view_start;
  wire [`BMX_HALF_STATE_W-1:0] view_state;
  wire [            JOB_W-1:0] view_job;
  wire [  `BMX_TILE_IDX_W-1:0] view_tm0;
  wire [  `BMX_TILE_IDX_W-1:0] view_tn0;
  wire [     `BMX_BLOCK_W-1:0] view_bm;
  wire [     `BMX_BLOCK_W-1:0] view_bn;
  wire [    `BMX_GROUPS_W-1:0] view_groups;
  wire [     `BMX_VALID_W-1:0] view_kv_last;
  wire [     `BMX_PITCH_W-1:0] view_a_pitch;
  wire [     `BMX_PITCH_W-1:0] view_b_pitch;
  wire [     `BMX_BANK_AW-1:0] view_b_base;
  wire                         view_first;
  wire                         view_last;
  wire                         view_edge_row;
  wire                         view_edge_col;
  wire                         view_job_end;
  wire [     `BMX_VALID_W-1:0] view_mv_edge;
  wire [     `BMX_VALID_W-1:0] view_nv_edge;

  wire                         row_valid;
  wire [            JOB_W-1:0] row_job;
  wire [      `BMX_SLOT_W-1:0] row_slot0;
  wire [     `BMX_BLOCK_W-1:0] row_bn;
  wire [     `BMX_VALID_W-1:0] row_mv;
  wire [  `BMX_TILE_IDX_W-1:0] row_tm;
  wire [  `BMX_TILE_IDX_W-1:0] row_tn0;
  wire                         row_first;
  wire                         row_job_end;

  wire                         slot_drain_valid;
  wire [       `BMX_SLOTS-1:0] slot_drain_mask;
  wire                         slot_free_valid;
  wire [       `BMX_SLOTS-1:0] slot_free_mask;
  wire                         st_fire;
  wire [            JOB_W-1:0] st_fire_job;
  wire                         st_fire_job_end;

  // intake
  wire [       `BMX_DIM_W-1:0] desc_m = job_desc[`BMX_DESC_M];
  wire [       `BMX_DIM_W-1:0] desc_n = job_desc[`BMX_DESC_N];
  wire                         running = (state_reg == SEQ_RUN);
  wire                         flushing = (state_reg == SEQ_FLUSH);
  wire                         discard = !running;
  assign job_ready = discard || (count_reg != JOBS[COUNT_W-1:0]);
  wire accept = job_valid && job_ready && running;

  // done
  wire done_fire = done_valid_reg && done_ready;
  wire done_good = done_fire && (state_reg != SEQ_REPORT);

  // C gate and fence: the head job once every good record is back
  wire gate_open = (records_reg == {RECORDS_W{1'b0}});

  // errors by read destination
  wire rdone_error = rdone_valid && rdone_resp[`BMX_RESP_ERROR_BIT] && (rdone_dest != `BMX_DEST_DESC)
                     && tag_valid_reg[rdone_job];
  wire wdone_error = wdone_valid && wdone_resp[`BMX_RESP_ERROR_BIT] && tag_valid_reg[wdone_job];

  // an error response in the cycle that clears wr_pending must not let the job
  // finish, because its poison only rises in the next cycle
  wire head_finished = tag_valid_reg[head_reg] && finished_reg[head_reg] && !poison_reg[head_reg]
                       && !wr_pending[head_reg] && !(wdone_error && (wdone_job == head_reg));
  reg [ERR_W-1:0] rdone_code;

  always @(*) begin
    case (rdone_dest)
      `BMX_DEST_SCALE_A, `BMX_DEST_SCALE_B: rdone_code = `BMX_ERR_SCALE_READ;
      `BMX_DEST_VECTOR: rdone_code = `BMX_ERR_VECTOR_READ;
      `BMX_DEST_C_IN: rdone_code = `BMX_ERR_C_READ;
      default: rdone_code = `BMX_ERR_OPERAND_READ;
    endcase
  end

  wire [JOB_W-1:0] rdone_age = rdone_job - head_reg;
  wire [JOB_W-1:0] wdone_age = wdone_job - head_reg;
  wire [JOB_W-1:0] fail_age = fail_job_reg - head_reg;
  wire pick_write = wdone_error && (!rdone_error || (wdone_age < rdone_age));
  wire error_seen = (rdone_error || wdone_error) && (running || (state_reg == SEQ_DRAIN));
  wire [JOB_W-1:0] error_job = pick_write ? wdone_job : rdone_job;
  wire [JOB_W-1:0] error_age = pick_write ? wdone_age : rdone_age;
  wire error_older = error_seen && (!fail_valid_reg || (error_age < fail_age));

  // quiet: nothing offered and every unit idle
  wire units_idle = agen_idle && axi_idle && spad_idle && racc_idle && epi_idle;
  reg units_idle_reg;

  // registered so that no idle input reaches seq_idle in the same cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      units_idle_reg <= 1'b1;
    end else begin
      units_idle_reg <= units_idle;
    end
  end
  wire outputs_quiet = !ld_valid && !cmp_valid && !dr_valid && !st_valid && !done_valid_reg;
  wire all_poisoned = ((tag_valid_reg & ~poison_reg) == {JOBS{1'b0}});

  // tags
  always @(*) begin
    head_next       = head_reg;
    tail_next       = tail_reg;
    count_next      = count_reg;
    tag_valid_next  = tag_valid_reg;
    tag_ready_next  = tag_ready_reg;
    tag_walked_next = tag_walked_reg;

    // a tag is walked once, so the loader never restarts the oldest job
    // when it wraps onto it with four jobs inside
    if (walk_take) begin
      tag_walked_next[walk_job] = 1'b1;
    end
    if (accept) begin
      tag_valid_next[tail_reg]  = 1'b1;
      tag_ready_next[tail_reg]  = 1'b0;
      tag_walked_next[tail_reg] = 1'b0;
      tail_next                 = tail_reg + 1'b1;
    end
    if (shape_valid) begin
      tag_ready_next[shape_job] = 1'b1;
    end
    if (done_good) begin
      tag_valid_next[head_reg] = 1'b0;
      tag_ready_next[head_reg] = 1'b0;
      head_next                = head_reg + 1'b1;
    end
    count_next = count_reg + {{JOB_W{1'b0}}, accept} - {{JOB_W{1'b0}}, done_good};

    if (flushing) begin
      head_next       = {JOB_W{1'b0}};
      tail_next       = {JOB_W{1'b0}};
      count_next      = {COUNT_W{1'b0}};
      tag_valid_next  = {JOBS{1'b0}};
      tag_ready_next  = {JOBS{1'b0}};
      tag_walked_next = {JOBS{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      head_reg       <= {JOB_W{1'b0}};
      tail_reg       <= {JOB_W{1'b0}};
      count_reg      <= {COUNT_W{1'b0}};
      tag_valid_reg  <= {JOBS{1'b0}};
      tag_ready_reg  <= {JOBS{1'b0}};
      tag_walked_reg <= {JOBS{1'b0}};
    end else begin
      head_reg       <= head_next;
      tail_reg       <= tail_next;
      count_reg      <= count_next;
      tag_valid_reg  <= tag_valid_next;
      tag_ready_reg  <= tag_ready_next;
      tag_walked_reg <= tag_walked_next;
    end
  end

  // job table
  always @(posedge clk) begin
    if (accept) begin
      job_m_reg[tail_reg]       <= desc_m[TAIL_W-1:0];
      job_n_reg[tail_reg]       <= desc_n[TAIL_W-1:0];
      job_k_reg[tail_reg]       <= job_desc[`BMX_DESC_K];
      job_mx_reg[tail_reg]      <= (job_desc[`BMX_CTL_IN_FMT] == `BMX_IN_MXFP4);
      job_trans_a_reg[tail_reg] <= job_desc[`BMX_CTL_TRANS_A];
      job_trans_b_reg[tail_reg] <= job_desc[`BMX_CTL_TRANS_B];
      job_fence_reg[tail_reg]   <= job_desc[`BMX_CTL_FENCE];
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
      .in_job     (tail_reg),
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
      ctx_job_reg  <= tail_reg;
      ctx_desc_reg <= job_desc;
    end
  end

  // store accounting: a job is finished once every store is done, and its done
  // waits for its write responses one cycle later
  always @(*) begin : stores_end_logic
    integer t;
    stores_end_next = stores_end_reg;
    for (t = 0; t < JOBS; t = t + 1) begin
      stores_next[t] = stores_reg[t]
                     + {{(STORES_W - 1) {1'b0}}, st_fire && (st_fire_job == t[JOB_W-1:0])}
                     - {{(STORES_W - 1) {1'b0}}, st_done && (st_done_job == t[JOB_W-1:0])};
      if (st_fire && st_fire_job_end && (st_fire_job == t[JOB_W-1:0])) begin
        stores_end_next[t] = 1'b1;
      end
      finished_next[t] = tag_valid_reg[t] && stores_end_next[t] && (stores_next[t] == {STORES_W{1'b0}});
      if ((done_good && (head_reg == t[JOB_W-1:0])) || flushing) begin
        stores_next[t]     = {STORES_W{1'b0}};
        stores_end_next[t] = 1'b0;
        finished_next[t]   = 1'b0;
      end
    end
  end

  always @(posedge clk) begin : stores_end_update
    integer t;
    if (!rst_n) begin
      stores_end_reg <= {JOBS{1'b0}};
      finished_reg   <= {JOBS{1'b0}};
      for (t = 0; t < JOBS; t = t + 1) begin
        stores_reg[t] <= {STORES_W{1'b0}};
      end
    end else begin
      stores_end_reg <= stores_end_next;
      finished_reg   <= finished_next;
      for (t = 0; t < JOBS; t = t + 1) begin
        stores_reg[t] <= stores_next[t];
      end
    end
  end

  // good records owed by the host; an extra rec_ok (error record) is ignored
  always @(*) begin
    records_next = records_reg;
    if (done_good && !(rec_ok && (records_reg != {RECORDS_W{1'b0}}))) begin
      records_next = records_reg + 1'b1;
    end else if (!done_good && rec_ok && (records_reg != {RECORDS_W{1'b0}})) begin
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
  always @(*) begin : fail_valid_logic
    integer t;
    fail_valid_next = fail_valid_reg;
    fail_job_next   = fail_job_reg;
    fail_code_next  = fail_code_reg;
    fail_resp_next  = fail_resp_reg;
    abort_next      = abort_reg || job_abort;

    if (error_older) begin
      fail_valid_next = 1'b1;
      fail_job_next   = error_job;
      fail_code_next  = pick_write ? `BMX_ERR_C_WRITE : rdone_code;
      fail_resp_next  = pick_write ? wdone_resp : rdone_resp;
    end
    if ((flushing && abort_reg) || (done_fire && (state_reg == SEQ_REPORT))) begin
      fail_valid_next = 1'b0;
    end
    // an abort in the flush cycle itself is kept for one more flush
    if (flushing) begin
      abort_next = job_abort;
    end

    for (t = 0; t < JOBS; t = t + 1) begin
      poison_next[t] = tag_valid_reg[t] && !flushing
                     && (abort_next || (fail_valid_next
                                        && ((t[JOB_W-1:0] - head_reg) >= (fail_job_next - head_reg))));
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
        // earlier jobs finish first, then every unit must stay idle for a few
        // cycles so that a command taken in the last cycle shows as busy
        if (all_poisoned && !shape_busy && outputs_quiet && units_idle_reg) begin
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
    if (job_abort && (state_reg != SEQ_FLUSH)) begin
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
    end else if (!done_valid_reg && head_finished && (running || (state_reg == SEQ_DRAIN))) begin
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

  // units
  bmx_seq_load u_load (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flushing),
      .walk_job(walk_job),
      .walk_ready(tag_valid_reg[walk_job] && tag_ready_reg[walk_job] && !tag_walked_reg[walk_job]),
      .walk_take(walk_take),
      .walk_m_tail(job_m_reg[walk_job]),
      .walk_n_tail(job_n_reg[walk_job]),
      .walk_k(job_k_reg[walk_job]),
      .walk_mt(job_mt_reg[walk_job]),
      .walk_nt(job_nt_reg[walk_job]),
      .walk_bm(job_bm_reg[walk_job]),
      .walk_bn(job_bn_reg[walk_job]),
      .walk_kp(job_kp_reg[walk_job]),
      .walk_a_words(job_a_words_reg[walk_job]),
      .walk_mx(job_mx_reg[walk_job]),
      .walk_trans_a(job_trans_a_reg[walk_job]),
      .walk_trans_b(job_trans_b_reg[walk_job]),
      .walk_fence(job_fence_reg[walk_job]),
      .poison(poison_reg),
      .gate_open(gate_open),
      .gate_job(head_reg),
      .ld_valid(ld_valid),
      .ld_ready(ld_ready),
      .ld_job(ld_job),
      .ld_kind(ld_kind),
      .ld_half(ld_half),
      .ld_tm0(ld_tm0),
      .ld_tn0(ld_tn0),
      .ld_bm(ld_bm),
      .ld_bn(ld_bn),
      .ld_k0(ld_k0),
      .ld_kv(ld_kv),
      .ld_pitch(ld_pitch),
      .ld_base(ld_base),
      .ld_issued(ld_issued),
      .ld_issued_half(ld_issued_half),
      .ld_issued_kind(ld_issued_kind),
      .ld_issued_count(ld_issued_count),
      .rdone_valid(rdone_valid),
      .rdone_dest(rdone_dest),
      .rdone_addr(rdone_addr),
      .view_half(view_half),
      .view_start(view_start),
      .view_state(view_state),
      .view_loaded(view_loaded),
      .view_job(view_job),
      .view_tm0(view_tm0),
      .view_tn0(view_tn0),
      .view_bm(view_bm),
      .view_bn(view_bn),
      .view_groups(view_groups),
      .view_kv_last(view_kv_last),
      .view_a_pitch(view_a_pitch),
      .view_b_pitch(view_b_pitch),
      .view_b_base(view_b_base),
      .view_first(view_first),
      .view_last(view_last),
      .view_edge_row(view_edge_row),
      .view_edge_col(view_edge_col),
      .view_job_end(view_job_end),
      .view_mv_edge(view_mv_edge),
      .view_nv_edge(view_nv_edge),
      .half_free(half_free),
      .half_free_id(half_free_id)
  );

  bmx_seq_cmp u_cmp (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush           (flushing),
      .poison          (poison_reg),
      .view_half       (view_half),
      .view_start      (view_start),
      .view_state      (view_state),
      .view_loaded     (view_loaded),
      .view_job        (view_job),
      .view_tm0        (view_tm0),
      .view_tn0        (view_tn0),
      .view_bm         (view_bm),
      .view_bn         (view_bn),
      .view_groups     (view_groups),
      .view_kv_last    (view_kv_last),
      .view_a_pitch    (view_a_pitch),
      .view_b_pitch    (view_b_pitch),
      .view_b_base     (view_b_base),
      .view_first      (view_first),
      .view_last       (view_last),
      .view_edge_row   (view_edge_row),
      .view_edge_col   (view_edge_col),
      .view_job_end    (view_job_end),
      .view_mv_edge    (view_mv_edge),
      .view_nv_edge    (view_nv_edge),
      .cmp_valid       (cmp_valid),
      .cmp_ready       (cmp_ready),
      .cmp_job         (cmp_job),
      .cmp_half        (cmp_half),
      .cmp_ti          (cmp_ti),
      .cmp_tj          (cmp_tj),
      .cmp_groups      (cmp_groups),
      .cmp_kv_last     (cmp_kv_last),
      .cmp_mv          (cmp_mv),
      .cmp_nv          (cmp_nv),
      .cmp_slot        (cmp_slot),
      .cmp_first       (cmp_first),
      .cmp_last        (cmp_last),
      .cmp_release     (cmp_release),
      .cmp_a_pitch     (cmp_a_pitch),
      .cmp_b_pitch     (cmp_b_pitch),
      .cmp_b_base      (cmp_b_base),
      .row_valid       (row_valid),
      .row_job         (row_job),
      .row_slot0       (row_slot0),
      .row_bn          (row_bn),
      .row_mv          (row_mv),
      .row_tm          (row_tm),
      .row_tn0         (row_tn0),
      .row_first       (row_first),
      .row_job_end     (row_job_end),
      .slot_drain_valid(slot_drain_valid),
      .slot_drain_mask (slot_drain_mask),
      .slot_free_valid (slot_free_valid),
      .slot_free_mask  (slot_free_mask)
  );

  bmx_seq_drain u_drain (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush           (flushing),
      .poison          (poison_reg),
      .gate_open       (gate_open),
      .gate_job        (head_reg),
      .row_valid       (row_valid),
      .row_job         (row_job),
      .row_slot0       (row_slot0),
      .row_bn          (row_bn),
      .row_mv          (row_mv),
      .row_tm          (row_tm),
      .row_tn0         (row_tn0),
      .row_first       (row_first),
      .row_job_end     (row_job_end),
      .dr_valid        (dr_valid),
      .dr_ready        (dr_ready),
      .dr_job          (dr_job),
      .dr_slot0        (dr_slot0),
      .dr_bn           (dr_bn),
      .dr_mv           (dr_mv),
      .dr_done         (dr_done),
      .st_valid        (st_valid),
      .st_ready        (st_ready),
      .st_job          (st_job),
      .st_tm           (st_tm),
      .st_tn0          (st_tn0),
      .st_bn           (st_bn),
      .st_first        (st_first),
      .st_fire         (st_fire),
      .st_fire_job     (st_fire_job),
      .st_fire_job_end (st_fire_job_end),
      .slot_drain_valid(slot_drain_valid),
      .slot_drain_mask (slot_drain_mask),
      .slot_free_valid (slot_free_valid),
      .slot_free_mask  (slot_free_mask)
  );

  assign done_valid = done_valid_reg;
  assign done_code = done_code_reg;
  assign done_resp = done_resp_reg;
  assign seq_idle   = running && (count_reg == {COUNT_W{1'b0}}) && !shape_busy && outputs_quiet && units_idle_reg;
  assign seq_error = fail_valid_reg || abort_reg || !running;

  assign ctx_valid = ctx_valid_reg;
  assign ctx_job = ctx_job_reg;
  assign ctx_desc = ctx_desc_reg;
  assign poison = poison_reg;
  assign flush = flushing;

endmodule
