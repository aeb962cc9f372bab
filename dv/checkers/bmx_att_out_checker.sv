`include "bmx_att_defs.vh"

module bmx_att_out_checker (
    input logic clk,
    input logic rst_n,

    input logic [`BMX_ATT_CTX_W-1:0] ctx_ctx,
    input logic [    `BMX_JOB_W-1:0] ctx_job,
    input logic                      ctx_valid,
    input logic [     `BMX_JOBS-1:0] poison,
    input logic                      flush,
    input logic [     `BMX_JOBS-1:0] write_open,

    // handshakes at the ports
    input logic                       accdone_valid,
    input logic                       accdone_ready,
    input logic [ `BMX_ATT_CTX_W-1:0] accdone_ctx,
    input logic                       st_valid,
    input logic                       st_ready,
    input logic [ `BMX_ATT_CTX_W-1:0] st_ctx,
    input logic                       apd_valid,
    input logic                       apd_ready,
    input logic [    `BMX_ADDR_W-1:0] apd_addr,
    input logic [     `BMX_JOB_W-1:0] open_tag,
    input logic [                4:0] open_tokens,
    input logic                       acc_rd_valid,
    input logic [ `BMX_ATT_CTX_W-1:0] acc_rd_ctx,
    input logic [`BMX_ATT_ACC_AW-1:0] acc_rd_addr,
    input logic                       acc_rd_pair,

    input logic                        wq_valid,
    input logic                        wq_ready,
    input logic [     `BMX_ADDR_W-1:0] wq_addr,
    input logic [`BMX_BURST_LEN_W-1:0] wq_len,
    input logic [      `BMX_JOB_W-1:0] wq_job,
    input logic                        wq_drop,
    input logic                        wd_valid,
    input logic                        wd_ready,
    input logic [     `BMX_DATA_W-1:0] wd_data,
    input logic [     `BMX_STRB_W-1:0] wd_strb,
    input logic                        wdone_valid,

    input logic                      werr_valid,
    input logic [    `BMX_ERR_W-1:0] werr_code,
    input logic                      odone_valid,
    input logic [    `BMX_JOB_W-1:0] odone_job,
    input logic                      ctx_free_valid,
    input logic [`BMX_ATT_CTX_W-1:0] ctx_free_ctx,
    input logic                      apbuf_free_valid,
    input logic                      append_done_valid,
    input logic                      out_idle,

    // internal state
    input logic [               2:0] state,
    input logic [    `BMX_JOB_W-1:0] job_tag,
    input logic [`BMX_ATT_CTX_W-1:0] job_ctx,
    input logic [`BMX_ATT_ROW_W-1:0] job_last_row,
    input logic [               4:0] job_last_word,
    input logic                      job_bf16,
    input logic [ `BMX_ATT_CTXS-1:0] ctx_live,
    input logic                      issue,
    input logic                      fq_pop,
    input logic                      fq_valid,
    input logic [    `BMX_JOB_W-1:0] fq_job,
    input logic [               3:0] flight,
    input logic                      o_commit,
    input logic                      stats_send,
    input logic                      app_valid,
    input logic                      in_first,
    input logic                      in_last,
    input logic                      commit,
    input logic                      open_drop,
    input logic                      head_push,
    input logic [               3:0] head_push_len,
    input logic                      burst_open,
    input logic [               4:0] beat_level,
    input logic [               4:0] head_level,
    input logic [               4:0] kind_level,
    input logic                      kind_valid,
    input logic                      seg_push,
    input logic                      seg_room,
    input logic                      seg_pop,
    input logic                      seg_valid,
    input logic [               1:0] app_row_level,
    input logic [               1:0] core_busy
);

  localparam logic [2:0] J_IDLE = 3'd0;
  localparam logic [2:0] J_ROWS = 3'd2;
  localparam logic [2:0] J_FINISH = 3'd5;
  localparam int BEAT_DEPTH = 16;
  localparam int HEAD_DEPTH = 16;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || flush);

  // known control after reset
  a_known :
  assert property (!$isunknown(
      {
        wq_valid,
        wd_valid,
        acc_rd_valid,
        st_ready,
        accdone_ready,
        apd_ready,
        werr_valid,
        odone_valid,
        ctx_free_valid,
        apbuf_free_valid,
        append_done_valid,
        out_idle
      }
  ));

  // handshakes into the unit hold their payload, except an offer of a
  // poisoned job, which its sender withdraws
  a_accdone_hold :
  assert property (accdone_valid && !accdone_ready |=> (accdone_valid && $stable(
      accdone_ctx
  )) || (|poison));
  a_st_hold :
  assert property (st_valid && !st_ready |=> (st_valid && $stable(st_ctx)) || (|poison));
  a_apd_hold :
  assert property (apd_valid && !apd_ready |=> (apd_valid && $stable(apd_addr)) || (|poison));

  // handshakes out of the unit: a header keeps its address, length and tag,
  // only its drop flag may rise
  a_wq_hold :
  assert property (wq_valid && !wq_ready |=> wq_valid && $stable(
      {wq_addr, wq_len, wq_job}
  ) && (wq_drop || !$past(
      wq_drop
  )));
  a_wd_hold :
  assert property (wd_valid && !wd_ready |=> wd_valid && $stable({wd_data, wd_strb}));
  a_wq_aligned :
  assert property (wq_valid |-> wq_addr[4:0] == 5'd0);
  a_wq_page :
  assert property (wq_valid |-> ({1'b0, wq_addr[11:5]} + {4'd0, wq_len}) <= 8'd127);
  a_wd_strobe :
  assert property (wd_valid |-> wd_strb != '0);

  // no write of a job before its gate opens, and none of a poisoned job
  a_wq_open :
  assert property (wq_valid && !wq_drop |-> write_open[wq_job]);
  logic [`BMX_JOBS-1:0] poison_last;
  always @(posedge clk) poison_last <= poison;
  a_wq_poison :
  assert property (wq_valid && !wq_drop |-> !poison_last[wq_job]);

  // queues
  a_beat_room :
  assert property (commit |-> beat_level < BEAT_DEPTH);
  a_head_room :
  assert property (head_push |-> head_level < HEAD_DEPTH);
  a_credit_beats :
  assert property (beat_level + flight <= BEAT_DEPTH);
  a_credit_heads :
  assert property (head_level + flight + burst_open <= HEAD_DEPTH);
  a_kind_response :
  assert property (wdone_valid |-> kind_valid);
  a_kind_bound :
  assert property (kind_level <= 5'd16);
  a_seg_room :
  assert property (seg_push |-> seg_room);
  a_seg_pop :
  assert property (seg_pop |-> seg_valid);
  a_app_rows :
  assert property (app_row_level <= 2'd2);
  // a job with append has exactly 2T rows, K and V of each new token
  logic [5:0] apd_count[`BMX_JOBS];
  always @(posedge clk) begin
    for (int t = 0; t < `BMX_JOBS; t++) begin
      if (!rst_n || flush || (ctx_valid && (ctx_job == 2'(t)))) begin
        apd_count[t] <= '0;
      end else if (apd_valid && apd_ready && (open_tag == 2'(t))) begin
        apd_count[t] <= apd_count[t] + 6'd1;
      end
    end
  end
  a_apd_rows :
  assert property (apd_valid && apd_ready |-> apd_count[open_tag] < {open_tokens, 1'b0});

  a_fq_pop :
  assert property (fq_pop |-> fq_valid && (fq_job == job_tag));

  // one source at a time into the write queues, and a drop header never
  // meets the header of a closing burst
  a_one_source :
  assert property ($onehot0({o_commit, stats_send, app_valid}));
  a_drop_alone :
  assert property (!(open_drop && commit));
  a_segment_closed :
  assert property (commit && in_first |-> !burst_open);

  // every header claims beats already committed, and every committed beat is
  // claimed by exactly one header
  int committed;
  int claimed;
  int sent;
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      committed <= 0;
      claimed   <= 0;
      sent      <= 0;
    end else begin
      committed <= committed + (commit ? 1 : 0);
      claimed   <= claimed + (head_push ? int'(head_push_len) + 1 : 0);
      sent      <= sent + ((wd_valid && wd_ready) ? 1 : 0);
    end
  end
  a_claim_committed :
  assert property (claimed <= committed);
  a_sent_committed :
  assert property (sent <= committed);
  a_idle_claimed :
  assert property (out_idle |-> (claimed == committed) && (sent == committed));

  // accumulator reads walk the job's context word by word, or pair by pair
  // for bf16, row by row
  logic [`BMX_ATT_ACC_AW-1:0] next_read;
  logic [`BMX_ATT_ACC_AW-1:0] read_end;
  assign read_end = acc_rd_addr | {8'd0, acc_rd_pair};
  always @(posedge clk) begin
    if (!rst_n || flush || (state == J_IDLE)) begin
      next_read <= '0;
    end else if (acc_rd_valid) begin
      next_read <= (read_end[4:0] == job_last_word) ? {acc_rd_addr[8:5] + 4'd1, 5'd0} :
          read_end + 9'd1;
    end
  end
  a_read_order :
  assert property (acc_rd_valid |-> (acc_rd_addr == next_read) && (acc_rd_ctx == job_ctx) &&
                   (acc_rd_pair == job_bf16) && (acc_rd_addr[8:5] <= job_last_row) &&
                   (read_end[4:0] <= job_last_word));
  a_read_live :
  assert property (acc_rd_valid |-> ctx_live[acc_rd_ctx]);
  a_issue_rows :
  assert property (issue |-> (state == J_ROWS) || (flight != 4'd0) || poison[job_tag]);

  // completion: odone after the job's last beat and header, ctx_free of a
  // live context, nothing in flight when idle
  a_odone_written :
  assert property (odone_valid |-> (odone_job == job_tag) && $past(
      (beat_level == 5'd0) && (head_level == 5'd0) && !burst_open && (flight == 4'd0)
  ));
  a_odone_state :
  assert property (odone_valid |-> $past(state == J_FINISH));
  logic [`BMX_ATT_CTXS-1:0] live_last;
  always @(posedge clk) live_last <= ctx_live;
  a_free_live :
  assert property (ctx_free_valid |-> live_last[ctx_free_ctx] && (ctx_free_ctx == job_ctx));
  a_idle_quiet :
  assert property (out_idle |-> !wq_valid && !wd_valid && !acc_rd_valid && (flight == 4'd0));
  a_werr_code :
  assert property (werr_valid |-> (werr_code == `BMX_ATT_ERR_O_WRITE) ||
                   (werr_code == `BMX_ATT_ERR_STATS_WRITE) ||
                   (werr_code == `BMX_ATT_ERR_APPEND_WRITE));
  a_flush_idle :
  assert property (@(posedge clk) disable iff (!rst_n) flush |=> out_idle);

  c_full_burst :
  cover property (wq_valid && wq_ready && (wq_len == 4'd15));
  c_page_cut :
  cover property (head_push && !in_last && (head_push_len != 4'd15) && !open_drop);
  c_drop :
  cover property (wq_valid && wq_ready && wq_drop);
  c_drop_open :
  cover property (open_drop);
  c_header_early :
  cover property (wq_valid && wq_ready && !wq_drop && (claimed > sent));
  c_beat_stall :
  cover property (wd_valid && !wd_ready);
  c_credit_stall :
  cover property ((state == J_ROWS) && !issue && (flight != 4'd0));
  c_stats :
  cover property (stats_send && in_last);
  c_append_row :
  cover property (app_valid && in_last);
  c_append_done :
  cover property (append_done_valid);
  c_apbuf_free :
  cover property (apbuf_free_valid);
  c_werr_o :
  cover property (werr_valid && (werr_code == `BMX_ATT_ERR_O_WRITE));
  c_werr_append :
  cover property (werr_valid && (werr_code == `BMX_ATT_ERR_APPEND_WRITE));
  c_cores_busy :
  cover property (core_busy == 2'b11);
  c_factor_late :
  cover property ((state == J_ROWS) && !issue && (flight == 4'd0) && !fq_valid);
  // a new job takes the context whose job is still being written
  c_ctx_reuse :
  cover property (ctx_valid && (ctx_ctx == job_ctx) && (state != J_IDLE));

endmodule

bind bmx_att_out bmx_att_out_checker u_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .ctx_ctx          (ctx_ctx),
    .ctx_job          (ctx_job),
    .ctx_valid        (ctx_valid),
    .poison           (poison),
    .flush            (flush),
    .write_open       (write_open),
    .accdone_valid    (accdone_valid),
    .accdone_ready    (accdone_ready),
    .accdone_ctx      (accdone_ctx),
    .st_valid         (st_valid),
    .st_ready         (st_ready),
    .st_ctx           (st_ctx),
    .apd_valid        (apd_valid),
    .apd_ready        (apd_ready),
    .apd_addr         (apd_addr),
    .open_tag         (open_tag),
    .open_tokens      (ctx_tokens_reg[open_ctx]),
    .acc_rd_valid     (acc_rd_valid),
    .acc_rd_ctx       (acc_rd_ctx),
    .acc_rd_addr      (acc_rd_addr),
    .acc_rd_pair      (acc_rd_pair),
    .wq_valid         (wq_valid),
    .wq_ready         (wq_ready),
    .wq_addr          (wq_addr),
    .wq_len           (wq_len),
    .wq_job           (wq_job),
    .wq_drop          (wq_drop),
    .wd_valid         (wd_valid),
    .wd_ready         (wd_ready),
    .wd_data          (wd_data),
    .wd_strb          (wd_strb),
    .wdone_valid      (wdone_valid),
    .werr_valid       (werr_valid),
    .werr_code        (werr_code),
    .odone_valid      (odone_valid),
    .odone_job        (odone_job),
    .ctx_free_valid   (ctx_free_valid),
    .ctx_free_ctx     (ctx_free_ctx),
    .apbuf_free_valid (apbuf_free_valid),
    .append_done_valid(append_done_valid),
    .out_idle         (out_idle),
    .state            (state_reg),
    .job_tag          (job_tag_reg),
    .job_ctx          (job_ctx_reg),
    .job_last_row     (job_last_row_reg),
    .job_last_word    (job_last_word_reg),
    .job_bf16         (job_bf16_reg),
    .ctx_live         (ctx_live_reg),
    .issue            (issue),
    .fq_pop           (fq_pop),
    .fq_valid         (fq_valid),
    .fq_job           (fq_job),
    .flight           (flight_reg),
    .o_commit         (o_commit),
    .stats_send       (stats_send),
    .app_valid        (app_valid),
    .in_first         (in_first),
    .in_last          (in_last),
    .commit           (u_write.commit),
    .open_drop        (u_write.open_drop),
    .head_push        (u_write.head_push),
    .head_push_len    (u_write.head_in[u_write.JOB_W+u_write.KIND_W+:4]),
    .burst_open       (burst_open),
    .beat_level       (beat_level),
    .head_level       (head_level),
    .kind_level       (u_write.kind_level),
    .kind_valid       (u_write.kind_valid),
    .seg_push         (addr_step),
    .seg_room         (seg_room),
    .seg_pop          (seg_pop),
    .seg_valid        (seg_valid),
    .app_row_level    (u_append.row_level),
    .core_busy        (u_factor.core_busy)
);

// accumulator buffers: read only between their hand-over and their release, released once
// the last read's data and the statistics have been taken; writes only through the gate
module bmx_att_out_proof_checker (
    input logic clk,
    input logic rst_n,

    input logic                      flush,
    input logic [     `BMX_JOBS-1:0] write_open,
    input logic                      accdone_valid,
    input logic                      accdone_ready,
    input logic [`BMX_ATT_CTX_W-1:0] accdone_ctx,
    input logic                      ctx_valid,
    input logic [`BMX_ATT_CTX_W-1:0] ctx_ctx,
    input logic                      st_valid,
    input logic                      st_ready,
    input logic [`BMX_ATT_CTX_W-1:0] st_ctx,
    input logic                      acc_rd_valid,
    input logic [`BMX_ATT_CTX_W-1:0] acc_rd_ctx,
    input logic                      ctx_free_valid,
    input logic [`BMX_ATT_CTX_W-1:0] ctx_free_ctx,
    input logic                      wq_valid,
    input logic                      wq_ready,
    input logic                      wq_drop,
    input logic [    `BMX_JOB_W-1:0] wq_job
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || flush);

  logic [`BMX_ATT_CTXS-1:0] handed_reg;
  logic [`BMX_ATT_CTXS-1:0] stats_owed_reg;
  logic rd_past_valid_reg;
  logic [`BMX_ATT_CTX_W-1:0] rd_past_ctx_reg;

  always_ff @(posedge clk) begin
    rd_past_valid_reg <= rst_n && acc_rd_valid;
    rd_past_ctx_reg   <= acc_rd_ctx;
    if (!rst_n || flush) begin
      handed_reg     <= '0;
      stats_owed_reg <= '0;
    end else begin
      if (ctx_free_valid) handed_reg[ctx_free_ctx] <= 1'b0;
      if (accdone_valid && accdone_ready) handed_reg[accdone_ctx] <= 1'b1;
      if (st_valid && st_ready) stats_owed_reg[st_ctx] <= 1'b0;
      if (ctx_valid) stats_owed_reg[ctx_ctx] <= 1'b1;
    end
  end

  a_acc_rd_owned :
  assert property (acc_rd_valid |-> handed_reg[acc_rd_ctx]);
  a_free_owned :
  assert property (ctx_free_valid |-> handed_reg[ctx_free_ctx]);
  a_free_landed :
  assert property (ctx_free_valid |-> !(acc_rd_valid && (acc_rd_ctx == ctx_free_ctx)) &&
                   !(rd_past_valid_reg && (rd_past_ctx_reg == ctx_free_ctx)));
  // a partial job hands its statistics over in the cycle of its release
  a_free_stats :
  assert property (ctx_free_valid |-> !stats_owed_reg[ctx_free_ctx] ||
                   (st_valid && st_ready && (st_ctx == ctx_free_ctx)));
  a_write_gate :
  assert property (wq_valid && wq_ready && !wq_drop |-> write_open[wq_job]);

endmodule

bind bmx_att_out bmx_att_out_proof_checker u_proof_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .flush         (flush),
    .write_open    (write_open),
    .accdone_valid (accdone_valid),
    .accdone_ready (accdone_ready),
    .accdone_ctx   (accdone_ctx),
    .ctx_valid     (ctx_valid),
    .ctx_ctx       (ctx_ctx),
    .st_valid      (st_valid),
    .st_ready      (st_ready),
    .st_ctx        (st_ctx),
    .acc_rd_valid  (acc_rd_valid),
    .acc_rd_ctx    (acc_rd_ctx),
    .ctx_free_valid(ctx_free_valid),
    .ctx_free_ctx  (ctx_free_ctx),
    .wq_valid      (wq_valid),
    .wq_ready      (wq_ready),
    .wq_drop       (wq_drop),
    .wq_job        (wq_job)
);
