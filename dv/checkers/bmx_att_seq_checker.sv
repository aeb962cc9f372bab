`include "bmx_att_defs.vh"

module bmx_att_seq_checker (
    input logic clk,
    input logic rst_n,

    // host side
    input logic                       job_valid,
    input logic                       job_ready,
    input logic [`BMX_ATT_DESC_W-1:0] job_desc,
    input logic                       done_valid,
    input logic                       done_ready,
    input logic [     `BMX_ERR_W-1:0] done_code,
    input logic [    `BMX_RESP_W-1:0] done_resp,
    input logic                       rec_ok,
    input logic                       job_abort,
    input logic                       seq_idle,
    input logic                       seq_error,

    // job context
    input logic                      ctx_valid,
    input logic [`BMX_ATT_CTX_W-1:0] ctx_ctx,
    input logic [    `BMX_JOB_W-1:0] ctx_job,
    input logic [     `BMX_JOBS-1:0] poison,
    input logic                      flush,
    input logic [     `BMX_JOBS-1:0] write_open,

    // walker, errors and completion
    input logic                      walk_valid,
    input logic                      walk_ready,
    input logic [`BMX_ATT_CTX_W-1:0] walk_ctx,
    input logic                      rerr_valid,
    input logic [   `BMX_DEST_W-1:0] rerr_dest,
    input logic [    `BMX_JOB_W-1:0] rerr_job,
    input logic [   `BMX_RESP_W-1:0] rerr_resp,
    input logic                      perr_valid,
    input logic [    `BMX_JOB_W-1:0] perr_job,
    input logic                      werr_valid,
    input logic [    `BMX_JOB_W-1:0] werr_job,
    input logic [    `BMX_ERR_W-1:0] werr_code,
    input logic                      odone_valid,
    input logic [    `BMX_JOB_W-1:0] odone_job,
    input logic                      ctx_free_valid,
    input logic [`BMX_ATT_CTX_W-1:0] ctx_free_ctx,
    input logic [     `BMX_JOBS-1:0] wr_pending,
    input logic                      units_idle,

    // internal state
    input logic [              1:0] state,
    input logic                     aborting,
    input logic                     accept,
    input logic [   `BMX_JOB_W-1:0] head,
    input logic [   `BMX_JOB_W-1:0] tail,
    input logic [   `BMX_JOB_W-1:0] walk_ptr,
    input logic [     `BMX_JOB_W:0] count,
    input logic [    `BMX_JOBS-1:0] tag_valid,
    input logic [    `BMX_JOBS-1:0] tag_fence,
    input logic [`BMX_ATT_CTXS-1:0] ctx_busy,
    input logic [              1:0] records
);

  localparam logic [1:0] SEQ_REPORT = 2'd3;
  localparam int JOBS = `BMX_JOBS;
  localparam int CTXS = `BMX_ATT_CTXS;
  localparam int JOB_W = `BMX_JOB_W;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  wire reporting = (state == SEQ_REPORT);
  wire done_take = done_valid && done_ready;
  wire good_take = done_take && !reporting;
  wire walk_take = walk_valid && walk_ready;
  wire rerr_error = rerr_valid && (rerr_dest != `BMX_ATT_DEST_DESC);

  // shadow state, kept from the ports alone
  logic [JOB_W-1:0] next_done_reg;
  logic [JOB_W-1:0] next_walk_reg;
  logic [JOBS-1:0] walked_reg;
  logic [JOBS-1:0] odone_reg;
  logic [CTXS-1:0] owned_reg;
  logic [1:0] owed_reg;
  logic [JOBS-1:0] pending_past_reg;

  always_ff @(posedge clk) begin
    pending_past_reg <= wr_pending;
    if (!rst_n || flush) begin
      next_done_reg <= '0;
      next_walk_reg <= '0;
      walked_reg    <= '0;
      odone_reg     <= '0;
      owned_reg     <= '0;
    end else begin
      if (good_take) next_done_reg <= next_done_reg + 1'b1;
      if (walk_take) begin
        next_walk_reg <= next_walk_reg + 1'b1;
        walked_reg[walk_ptr] <= 1'b1;
      end
      if (odone_valid) odone_reg[odone_job] <= 1'b1;
      if (accept) begin
        walked_reg[tail] <= 1'b0;
        odone_reg[tail]  <= 1'b0;
      end
      if (ctx_free_valid) owned_reg[ctx_free_ctx] <= 1'b0;
      if (ctx_valid) owned_reg[ctx_ctx] <= 1'b1;
    end
  end

  // good records the host owes; an abort drops them
  always_ff @(posedge clk) begin
    if (!rst_n || (flush && aborting)) begin
      owed_reg <= '0;
    end else begin
      owed_reg <= owed_reg + 2'(good_take) - 2'(rec_ok && (owed_reg != 2'd0));
    end
  end

  // no unknown control after reset
  a_known :
  assert property (!$isunknown(
      {job_ready, done_valid, ctx_valid, walk_valid, poison, flush, write_open, seq_idle, seq_error}
  ));

  // handshakes
  a_job_hold :
  // the host may withdraw an offer once an abort is under way
  assert property (job_valid && !job_ready |=> (job_valid && $stable(
      job_desc
  )) || job_abort || aborting);
  a_done_hold :
  assert property (done_valid && !done_ready |=> (done_valid && $stable(
      {done_code, done_resp}
  )) || job_abort || aborting);
  a_walk_hold :
  assert property (walk_valid && !walk_ready |=> (walk_valid && $stable(
      {walk_ptr, walk_ctx}
  )) || poison[$past(
      walk_ptr
  )]);
  a_discard_error :
  assert property (job_valid && job_ready && !accept |-> seq_error);
  a_error_done_error :
  assert property (done_valid && (done_code != `BMX_ERR_NONE) |-> seq_error);

  // tags and contexts
  a_count :
  assert property (count <= 3'(JOBS));
  a_count_tags :
  assert property (count == 3'($countones(tag_valid)));
  a_tag_free :
  assert property (accept |-> !tag_valid[tail]);
  a_ctx_once :
  assert property (ctx_valid |-> $past(accept) && (ctx_job == $past(tail)));
  a_ctx_not_busy :
  assert property (ctx_valid |-> !owned_reg[ctx_ctx]);
  a_ctx_free_owned :
  assert property (ctx_free_valid |-> owned_reg[ctx_free_ctx]);
  a_ctx_shadow :
  assert property (ctx_busy == (owned_reg | (ctx_valid ? CTXS'(1) << ctx_ctx : '0)));
  a_idle_empty :
  assert property (seq_idle |-> (tag_valid == '0) && (ctx_busy == '0));

  // walker start in ring order, once per tag, never for a poisoned tag
  a_walk_order :
  assert property (walk_valid |-> (walk_ptr == next_walk_reg) && tag_valid[walk_ptr] &&
                   !walked_reg[walk_ptr] && !poison[walk_ptr]);

  // a fenced job starts once every earlier job has its good record
  a_fence :
  assert property (walk_valid && tag_fence[walk_ptr] |-> (walk_ptr == head) && (owed_reg == 2'd0));

  // write gate: the oldest job, with no good record outstanding
  a_write_open_one :
  assert property ($onehot0(write_open));
  for (genvar t = 0; t < JOBS; t++) begin : g_tag
    a_write_open :
    assert property (write_open[t] |-> tag_valid[t] && (head == JOB_W'(t)) && (owed_reg == 2'd0));
    a_poison_sticky :
    assert property (!flush && poison[t] && tag_valid[t] |=> poison[t]);
    a_poison_valid :
    assert property (poison[t] |-> tag_valid[t]);
  end

  // dones in ring order, after every write response, and clean
  a_done_order :
  assert property (done_valid && !reporting |-> tag_valid[head] && (head == next_done_reg) &&
                   (done_code == `BMX_ERR_NONE) && (done_resp == `BMX_RESP_OKAY));
  a_done_written :
  assert property (done_valid && !reporting |-> odone_reg[head] && !wr_pending[head] &&
                   !pending_past_reg[head] && !poison[head]);
  // the output unit reports a write error within the settle window, so no error can meet a
  // good done on offer
  a_no_late_error :
  assert property (done_valid && !reporting |-> !(werr_valid && (werr_job == head)) &&
                   !(rerr_error && (rerr_job == head)) && !(perr_valid && (perr_job == head)));
  a_report_empty :
  assert property (done_valid && reporting |-> (tag_valid == '0) && (done_code != `BMX_ERR_NONE));
  a_error_code :
  assert property (done_valid && (done_code != `BMX_ERR_NONE) |->
                   ((done_code >= `BMX_ATT_ERR_TABLE_READ) && (done_code <= `BMX_ATT_ERR_PAGE)) ||
                   ((done_code >= `BMX_ATT_ERR_O_WRITE) && (done_code <= `BMX_ATT_ERR_APPEND_WRITE)));
  // an error beat or a page failure poisons its job in the next cycle
  a_error_beat_poison :
  assert property (rerr_error && tag_valid[rerr_job] && (state <= 2'd1) |=> poison[$past(
      rerr_job
  )]);
  a_page_poison :
  assert property (perr_valid && tag_valid[perr_job] && (state <= 2'd1) |=> poison[$past(
      perr_job
  )]);
  a_rerr_dest :
  assert property (rerr_valid |-> rerr_dest <= `BMX_ATT_DEST_APPEND);
  a_werr_code :
  assert property (werr_valid |-> (werr_code >= `BMX_ATT_ERR_O_WRITE) &&
                   (werr_code <= `BMX_ATT_ERR_APPEND_WRITE));
  a_records :
  assert property (records == owed_reg);

  // flush
  a_flush_pulse :
  assert property (flush |=> !flush);
  a_flush_idle :
  assert property (flush |-> units_idle && !walk_valid && !ctx_valid);
  a_flush_poisoned :
  assert property (flush |-> ((tag_valid & ~poison) == '0));
  a_abort_no_done :
  assert property (aborting |-> !done_valid);

  c_four_tags :
  cover property (count == 3'd4);
  c_two_contexts :
  cover property (ctx_busy == '1);
  c_fence_wait :
  cover property (tag_valid[walk_ptr] && !walked_reg[walk_ptr] && tag_fence[walk_ptr] &&
                  !walk_valid && !poison[walk_ptr]);
  c_write_wait :
  cover property (tag_valid[head] && (owed_reg != 2'd0));
  c_error_done :
  cover property (done_take && reporting);
  c_good_after_error :
  cover property (good_take && (poison != '0));
  c_abort_flush :
  cover property (flush && aborting);
  c_two_errors :
  cover property ((rerr_error + perr_valid + werr_valid) > 2'd1);

endmodule

bind bmx_att_seq bmx_att_seq_checker u_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .job_valid     (job_valid),
    .job_ready     (job_ready),
    .job_desc      (job_desc),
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
    .odone_valid   (odone_valid),
    .odone_job     (odone_job),
    .ctx_free_valid(ctx_free_valid),
    .ctx_free_ctx  (ctx_free_ctx),
    .wr_pending    (wr_pending),
    .units_idle    (units_idle),
    .state         (u_fail.state_reg),
    .aborting      (u_fail.abort_reg),
    .accept        (accept),
    .head          (head),
    .tail          (tail),
    .walk_ptr      (walk_ptr_reg),
    .count         (u_tags.count_reg),
    .tag_valid     (tag_valid),
    .tag_fence     (tag_fence_reg),
    .ctx_busy      (ctx_busy_reg),
    .records       (u_fail.records_reg)
);

// the walker starts a job on the context that the job was given, while it still owns it
module bmx_att_seq_proof_checker (
    input logic clk,
    input logic rst_n,

    input logic                      ctx_valid,
    input logic [`BMX_ATT_CTX_W-1:0] ctx_ctx,
    input logic [    `BMX_JOB_W-1:0] ctx_job,
    input logic                      flush,
    input logic                      walk_valid,
    input logic [`BMX_ATT_CTX_W-1:0] walk_ctx,
    input logic                      ctx_free_valid,
    input logic [`BMX_ATT_CTX_W-1:0] ctx_free_ctx,
    input logic [    `BMX_JOB_W-1:0] walk_ptr
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic [`BMX_ATT_CTX_W-1:0] ctx_of_reg[`BMX_JOBS];
  logic [`BMX_ATT_CTXS-1:0] owned_reg;
  logic [`BMX_ATT_CTX_W-1:0] walk_tag_ctx;
  logic walk_ctx_owned;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      owned_reg <= '0;
    end else begin
      if (ctx_free_valid) owned_reg[ctx_free_ctx] <= 1'b0;
      if (ctx_valid) begin
        owned_reg[ctx_ctx]  <= 1'b1;
        ctx_of_reg[ctx_job] <= ctx_ctx;
      end
    end
  end

  // a job can be offered in the cycle of its ctx_valid
  assign walk_tag_ctx   = (ctx_valid && (ctx_job == walk_ptr)) ? ctx_ctx : ctx_of_reg[walk_ptr];
  assign walk_ctx_owned = owned_reg[walk_ctx] || (ctx_valid && (ctx_ctx == walk_ctx));

  a_walk_ctx :
  assert property (walk_valid |-> walk_ctx_owned && (walk_tag_ctx == walk_ctx));

endmodule

bind bmx_att_seq bmx_att_seq_proof_checker u_proof_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .ctx_valid     (ctx_valid),
    .ctx_ctx       (ctx_ctx),
    .ctx_job       (ctx_job),
    .flush         (flush),
    .walk_valid    (walk_valid),
    .walk_ctx      (walk_ctx),
    .ctx_free_valid(ctx_free_valid),
    .ctx_free_ctx  (ctx_free_ctx),
    .walk_ptr      (walk_ptr_reg)
);
