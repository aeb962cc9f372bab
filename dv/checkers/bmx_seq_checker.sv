`include "bmx_defs.vh"

module bmx_seq_checker (
    input logic clk,
    input logic rst_n,

    // host side
    input logic                   job_valid,
    input logic                   job_ready,
    input logic [`BMX_DESC_W-1:0] job_desc,
    input logic                   done_valid,
    input logic                   done_ready,
    input logic [ `BMX_ERR_W-1:0] done_code,
    input logic [`BMX_RESP_W-1:0] done_resp,
    input logic                   seq_idle,
    input logic                   seq_error,
    input logic                   aborting,
    input logic                   job_abort,
    input logic                   ctx_valid,
    input logic [  `BMX_JOBS-1:0] poison,
    input logic                   flush,

    // commands
    input logic                       ld_valid,
    input logic                       ld_ready,
    input logic [     `BMX_JOB_W-1:0] ld_job,
    input logic [    `BMX_KIND_W-1:0] ld_kind,
    input logic                       ld_half,
    input logic [`BMX_TILE_IDX_W-1:0] ld_tm0,
    input logic [`BMX_TILE_IDX_W-1:0] ld_tn0,
    input logic [   `BMX_BLOCK_W-1:0] ld_bm,
    input logic [   `BMX_BLOCK_W-1:0] ld_bn,
    input logic [     `BMX_DIM_W-1:0] ld_k0,
    input logic [      `BMX_KP_W-1:0] ld_kv,
    input logic [   `BMX_PITCH_W-1:0] ld_pitch,
    input logic [   `BMX_BANK_AW-1:0] ld_base,
    input logic                       ld_issued,
    input logic                       ld_issued_half,
    input logic                       rdone_valid,
    input logic [    `BMX_DEST_W-1:0] rdone_dest,
    input logic                       rdone_spad_half,
    input logic                       rdone_scale_half,
    input logic                       rerr_valid,
    input logic [    `BMX_DEST_W-1:0] rerr_dest,
    input logic [     `BMX_JOB_W-1:0] rerr_job,

    input logic                     cmp_valid,
    input logic                     cmp_ready,
    input logic [   `BMX_JOB_W-1:0] cmp_job,
    input logic                     cmp_half,
    input logic [  `BMX_TILE_W-1:0] cmp_ti,
    input logic [  `BMX_TILE_W-1:0] cmp_tj,
    input logic [`BMX_GROUPS_W-1:0] cmp_groups,
    input logic [ `BMX_VALID_W-1:0] cmp_kv_last,
    input logic [ `BMX_VALID_W-1:0] cmp_mv,
    input logic [ `BMX_VALID_W-1:0] cmp_nv,
    input logic [  `BMX_SLOT_W-1:0] cmp_slot,
    input logic                     cmp_first,
    input logic                     cmp_last,
    input logic                     cmp_release,
    input logic [ `BMX_PITCH_W-1:0] cmp_a_pitch,
    input logic [ `BMX_PITCH_W-1:0] cmp_b_pitch,
    input logic [ `BMX_BANK_AW-1:0] cmp_b_base,
    input logic                     half_free,
    input logic                     half_free_id,

    input logic                    dr_valid,
    input logic                    dr_ready,
    input logic [  `BMX_JOB_W-1:0] dr_job,
    input logic [ `BMX_SLOT_W-1:0] dr_slot0,
    input logic [`BMX_BLOCK_W-1:0] dr_bn,
    input logic [`BMX_VALID_W-1:0] dr_mv,
    input logic                    dr_done,

    input logic                       st_valid,
    input logic                       st_ready,
    input logic [     `BMX_JOB_W-1:0] st_job,
    input logic [`BMX_TILE_IDX_W-1:0] st_tm,
    input logic [`BMX_TILE_IDX_W-1:0] st_tn0,
    input logic [   `BMX_BLOCK_W-1:0] st_bn,
    input logic                       st_first,
    input logic                       st_done,
    input logic [     `BMX_JOB_W-1:0] st_done_job,
    input logic [      `BMX_JOBS-1:0] wr_pending,
    input logic                       wdone_valid,
    input logic [     `BMX_JOB_W-1:0] wdone_job,
    input logic [                1:0] wdone_resp,

    input logic units_idle,
    input logic spad_idle,

    // internal state
    input logic [             1:0] state,
    input logic [  `BMX_JOB_W-1:0] head,
    input logic [  `BMX_JOB_W-1:0] tail,
    input logic [    `BMX_JOB_W:0] count,
    input logic [   `BMX_JOBS-1:0] tag_valid,
    input logic [   `BMX_JOBS-1:0] tag_walked,
    input logic                    walk_take,
    input logic [  `BMX_JOB_W-1:0] walk_job,
    input logic [             1:0] records,
    input logic                    accept,
    input logic                    shape_valid,
    input logic [             8:0] shape_kp,
    input logic [             5:0] stores          [ 0:`BMX_JOBS-1],
    input logic [`BMX_BANK_AW-1:0] a_words         [ 0:`BMX_JOBS-1],
    input logic [   `BMX_JOBS-1:0] trans_a,
    input logic [   `BMX_JOBS-1:0] trans_b,
    input logic [   `BMX_JOBS-1:0] fence,
    input logic [             1:0] half_state      [           0:1],
    input logic                    load_start,
    input logic                    load_fill_half,
    input logic [  `BMX_JOB_W-1:0] load_stage_job,
    input logic                    build,
    input logic                    build_first,
    input logic [ `BMX_SLOT_W-1:0] build_slot,
    input logic [             1:0] slot_state      [0:`BMX_SLOTS-1],
    input logic                    slot_drain_valid,
    input logic [  `BMX_SLOTS-1:0] slot_drain_mask,
    input logic                    slot_free_valid,
    input logic [  `BMX_SLOTS-1:0] slot_free_mask,
    input logic                    row_valid,
    input logic                    pend_push_ready,
    input logic                    busy_push_ready,
    input logic                    busy_valid
);

  localparam logic [1:0] SEQ_REPORT = 2'd3;

  localparam logic [1:0] HALF_FREE = 2'd0;
  localparam logic [1:0] HALF_LOADING = 2'd1;
  localparam logic [1:0] HALF_LOADED = 2'd2;
  localparam logic [1:0] HALF_COMPUTING = 2'd3;

  localparam logic [1:0] SLOT_FREE = 2'd0;
  localparam logic [1:0] SLOT_ACCUMULATING = 2'd1;
  localparam logic [1:0] SLOT_DONE = 2'd2;
  localparam logic [1:0] SLOT_DRAINING = 2'd3;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // handshakes hold their payload
  a_job_hold :
  // the host may withdraw an offer once an abort is under way
  assert property (job_valid && !job_ready |=> (job_valid && $stable(
      job_desc
  )) || job_abort || aborting);
  // the host keeps offering jobs while an error done waits, and relies on
  // every one of them being taken and discarded
  a_job_discard_reporting :
  assert property (done_valid && (done_code != `BMX_ERR_NONE) |-> job_ready && !accept);
  // the host fetches nothing new while a job can be discarded
  a_discard_error :
  assert property (job_valid && job_ready && !accept |-> seq_error);
  a_error_done_error :
  assert property (done_valid && (done_code != `BMX_ERR_NONE) |-> seq_error);
  a_ld_hold :
  assert property (ld_valid && !ld_ready |=> ld_valid && $stable(
      {ld_job, ld_kind, ld_half, ld_tm0, ld_tn0, ld_bm, ld_bn, ld_k0, ld_kv, ld_pitch, ld_base}
  ));
  a_cmp_hold :
  assert property (cmp_valid && !cmp_ready |=> cmp_valid && $stable(
      {cmp_job, cmp_half, cmp_ti, cmp_tj, cmp_groups, cmp_kv_last, cmp_mv, cmp_nv, cmp_slot,
       cmp_first, cmp_last, cmp_release, cmp_a_pitch, cmp_b_pitch, cmp_b_base}
  ));
  a_dr_hold :
  assert property (dr_valid && !dr_ready |=> dr_valid && $stable({dr_job, dr_slot0, dr_bn, dr_mv}));
  a_st_hold :
  assert property (st_valid && !st_ready |=> st_valid && $stable(
      {st_job, st_tm, st_tn0, st_bn, st_first}
  ));
  a_done_hold :
  assert property (done_valid && !done_ready && (state != SEQ_REPORT) |=> (done_valid && $stable(
      {done_code, done_resp}
  )) || aborting);

  // command ranges
  a_ld_range :
  assert property (ld_valid |-> (ld_bm != 5'd0) && (ld_bm <= 5'd16) && (ld_bn != 5'd0) && (ld_bn <= 5'd16)
                   && (ld_bm * ld_bn <= 9'd16) && (ld_kv != 9'd0) && (ld_kv <= 9'd256));
  a_cmp_range :
  assert property (cmp_valid |-> (cmp_groups != 4'd0) && (cmp_groups <= 4'd8) && (cmp_kv_last != 6'd0)
                   && (cmp_kv_last <= 6'd32) && (cmp_mv != 6'd0) && (cmp_mv <= 6'd32)
                   && (cmp_nv != 6'd0) && (cmp_nv <= 6'd32));
  a_dr_range :
  assert property (dr_valid |-> (dr_bn != 5'd0) && ({1'b0, dr_slot0} + dr_bn <= 6'd16));

  // both operand regions fit the bank and never overlap
  function automatic logic [11:0] region_words(input logic k_rows, input logic [8:0] kv,
                                               input logic [4:0] tiles, input logic [4:0] pitch);
    logic [11:0] row_groups;
    row_groups = k_rows ? ({3'd0, kv} + 12'd7) >> 3 : {7'd0, tiles} << 2;
    return row_groups * {7'd0, pitch};
  endfunction

  a_ld_a_fits :
  assert property (ld_valid && (ld_kind == `BMX_LD_A) |-> region_words(
      trans_a[ld_job], ld_kv, ld_bm, ld_pitch
  ) <= {4'd0, a_words[ld_job]});
  a_ld_b_fits :
  assert property (ld_valid && (ld_kind == `BMX_LD_B) |-> (ld_base == a_words[ld_job])
                   && ({4'd0, ld_base} + region_words(
      !trans_b[ld_job], ld_kv, ld_bn, ld_pitch
  ) <= 12'd256));
  a_kp_known :
  assert property (shape_valid |-> (shape_kp != 9'd0) && (shape_kp[4:0] == 5'd0));

  // job tags
  a_count :
  assert property (count <= 3'd4);
  a_tag_free :
  assert property (accept |-> !tag_valid[tail]);
  a_ctx_once :
  assert property (ctx_valid |-> $past(accept));
  a_records :
  assert property (records <= 2'd1);
  a_walk_once :
  assert property (walk_take |-> tag_valid[walk_job] && !tag_walked[walk_job]);
  a_ld_job_inside :
  assert property (ld_valid |-> tag_valid[ld_job]);
  a_cmp_job_inside :
  assert property (cmp_valid |-> tag_valid[cmp_job]);
  a_dr_job_inside :
  assert property (dr_valid |-> tag_valid[dr_job]);
  a_st_job_inside :
  assert property (st_valid |-> tag_valid[st_job]);
  a_idle_empty :
  assert property (seq_idle |-> (tag_valid == {`BMX_JOBS{1'b0}}));

  // halves
  for (genvar h = 0; h < 2; h++) begin : g_half
    a_free_next :
    assert property (!flush && (half_state[h] == HALF_FREE) |=>
                     (half_state[h] == HALF_FREE) || (half_state[h] == HALF_LOADING));
    a_loading_next :
    assert property (!flush && (half_state[h] == HALF_LOADING) |=>
                     (half_state[h] == HALF_LOADING) || (half_state[h] == HALF_LOADED)
                     || (half_state[h] == HALF_COMPUTING));
    a_loaded_next :
    assert property (!flush && (half_state[h] == HALF_LOADED) |=>
                     (half_state[h] == HALF_LOADED) || (half_state[h] == HALF_COMPUTING));
    a_computing_next :
    assert property (!flush && (half_state[h] == HALF_COMPUTING) |=>
                     (half_state[h] == HALF_COMPUTING) || (half_state[h] == HALF_FREE));
  end

  a_start_free :
  assert property (load_start |-> (half_state[load_fill_half] == HALF_FREE) && !poison[load_stage_job]);
  a_ld_loading :
  assert property (ld_valid |-> (half_state[ld_half] == HALF_LOADING));
  a_issued_loading :
  assert property (ld_issued |-> (half_state[ld_issued_half] == HALF_LOADING));
  a_rdone_loading_spad :
  assert property (rdone_valid
                   && ((rdone_dest == `BMX_DEST_SPAD_A) || (rdone_dest == `BMX_DEST_SPAD_B))
                   |-> (half_state[rdone_spad_half] == HALF_LOADING));
  a_rdone_loading_scale :
  assert property (rdone_valid
                   && ((rdone_dest == `BMX_DEST_SCALE_A) || (rdone_dest == `BMX_DEST_SCALE_B))
                   |-> (half_state[rdone_scale_half] == HALF_LOADING));
  a_cmp_computing :
  assert property (cmp_valid |-> (half_state[cmp_half] == HALF_COMPUTING));
  a_half_free_computing :
  assert property (half_free |-> (half_state[half_free_id] == HALF_COMPUTING));

  // tile slots
  a_first_on_free :
  assert property (build && build_first |-> (slot_state[build_slot] == SLOT_FREE));
  a_next_on_accumulating :
  assert property (build && !build_first |-> (slot_state[build_slot] == SLOT_ACCUMULATING));
  for (genvar s = 0; s < `BMX_SLOTS; s++) begin : g_slot
    a_drain_done :
    assert property (slot_drain_valid && slot_drain_mask[s] |-> (slot_state[s] == SLOT_DONE));
    a_free_draining :
    assert property (slot_free_valid && slot_free_mask[s] |-> (slot_state[s] == SLOT_DRAINING));
  end
  a_row_room :
  assert property (row_valid |-> pend_push_ready);
  a_busy_room :
  assert property (dr_valid && dr_ready |-> busy_push_ready);
  a_dr_done_known :
  assert property (dr_done |-> busy_valid);

  // C gate and store accounting
  a_dr_gate :
  assert property ($rose(dr_valid) && !poison[dr_job] |-> (dr_job == head) && (records == 2'd0));
  a_st_gate :
  assert property ($rose(st_valid) && !poison[st_job] |-> (st_job == head) && (records == 2'd0));
  for (genvar t = 0; t < `BMX_JOBS; t++) begin : g_job
    a_stores_room :
    assert property (stores[t] != 6'h3F);
    a_st_done_known :
    assert property (st_done && (st_done_job == t) |-> (stores[t] != 6'd0));
    a_poison_sticky :
    assert property (!flush && poison[t] && tag_valid[t] |=> poison[t]);
  end

  // a half is read from its first command until its release is answered or
  // the feeders go idle, and no load is sent to it meanwhile
  logic [1:0] reading_reg;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      reading_reg <= 2'b00;
    end else begin
      for (int h = 0; h < 2; h++) begin
        if (spad_idle || (half_free && half_free_id == 1'(h))) reading_reg[h] <= 1'b0;
        if (cmp_valid && cmp_ready && cmp_half == 1'(h)) reading_reg[h] <= 1'b1;
      end
    end
  end

  a_ld_half_unread :
  assert property (ld_valid |-> !reading_reg[ld_half]);

  // an error beat poisons its job in the next cycle, so that the AXI master
  // raises no request of it or of a later job from the cycle after that
  a_error_beat_poison :
  assert property (rerr_valid && (rerr_dest != `BMX_DEST_DESC) && tag_valid[rerr_job] &&
                   (state <= 2'd1) |=> poison[$past(
      rerr_job
  )]);

  // error responses seen by each job since it was accepted
  logic [`BMX_JOBS-1:0] error_reg;
  logic [`BMX_JOBS-1:0] error_now;
  logic [`BMX_JOBS-1:0] wr_pending_past_reg;

  always_comb begin
    for (int t = 0; t < `BMX_JOBS; t++) begin
      error_now[t] = error_reg[t] || (wdone_valid && wdone_resp[1] && wdone_job == 2'(t)) ||
                     (rerr_valid && rerr_dest != `BMX_DEST_DESC && rerr_job == 2'(t));
    end
  end

  always_ff @(posedge clk) begin
    wr_pending_past_reg <= wr_pending;
    if (!rst_n) begin
      error_reg <= '0;
    end else begin
      error_reg <= error_now & tag_valid;
      if (accept) error_reg[tail] <= 1'b0;
    end
  end

  // a good done only after the job's stores and its last write response, and
  // never for a job that has seen an error response
  a_done_written :
  assert property (done_valid && (state != SEQ_REPORT) |->
                   (stores[head] == 6'd0) && !wr_pending[head] && !wr_pending_past_reg[head]);
  a_done_clean :
  assert property (done_valid && (state != SEQ_REPORT) |-> !error_now[head]);

  // a fenced job loads only once every earlier job has its good record
  a_fence :
  assert property (ld_valid && fence[ld_job] && !poison[ld_job] |-> (ld_job == head) && (records == 2'd0));

  // done and flush
  a_done_order :
  assert property (done_valid && (state != SEQ_REPORT) |->
                   tag_valid[head] && (done_code == `BMX_ERR_NONE) && (done_resp == `BMX_RESP_OKAY));
  a_report_empty :
  assert property (done_valid && (state == SEQ_REPORT) |->
                   (tag_valid == {`BMX_JOBS{1'b0}}) && (done_code != `BMX_ERR_NONE));
  a_flush_idle :
  assert property (flush |-> units_idle && !ld_valid && !cmp_valid && !dr_valid && !st_valid);
  a_flush_pulse :
  assert property (flush |=> !flush);
  a_flush_poisoned :
  assert property (flush |-> ((tag_valid & ~poison) == {`BMX_JOBS{1'b0}}));

endmodule

bind bmx_seq bmx_seq_checker u_seq_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .job_valid       (job_valid),
    .job_ready       (job_ready),
    .job_desc        (job_desc),
    .done_valid      (done_valid),
    .done_ready      (done_ready),
    .done_code       (done_code),
    .done_resp       (done_resp),
    .seq_idle        (seq_idle),
    .seq_error       (seq_error),
    .aborting        (u_retire.u_fail.abort_reg),
    .job_abort       (job_abort),
    .ctx_valid       (ctx_valid),
    .poison          (poison),
    .flush           (flush),
    .ld_valid        (ld_valid),
    .ld_ready        (ld_ready),
    .ld_job          (ld_job),
    .ld_kind         (ld_kind),
    .ld_half         (ld_half),
    .ld_tm0          (ld_tm0),
    .ld_tn0          (ld_tn0),
    .ld_bm           (ld_bm),
    .ld_bn           (ld_bn),
    .ld_k0           (ld_k0),
    .ld_kv           (ld_kv),
    .ld_pitch        (ld_pitch),
    .ld_base         (ld_base),
    .ld_issued       (ld_issued),
    .ld_issued_half  (ld_issued_half),
    .rdone_valid     (rdone_valid),
    .rdone_dest      (rdone_dest),
    .rdone_spad_half (rdone_addr[11]),
    .rdone_scale_half(rdone_addr[7]),
    .rerr_valid      (rerr_valid),
    .rerr_dest       (rerr_dest),
    .rerr_job        (rerr_job),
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
    .half_free       (half_free),
    .half_free_id    (half_free_id),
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
    .st_done         (st_done),
    .st_done_job     (st_done_job),
    .wr_pending      (wr_pending),
    .wdone_valid     (wdone_valid),
    .wdone_job       (wdone_job),
    .wdone_resp      (wdone_resp),
    .units_idle      (u_retire.units_idle),
    .spad_idle       (spad_idle),
    .state           (u_retire.u_fail.state_reg),
    .head            (head),
    .tail            (u_jobs.u_tags.tail_reg),
    .count           (u_jobs.u_tags.count_reg),
    .tag_valid       (tag_valid),
    .tag_walked      (u_jobs.u_tags.tag_walked_reg),
    .walk_take       (walk_take),
    .walk_job        (walk_job),
    .records         (u_retire.u_fail.records_reg),
    .accept          (u_jobs.accept),
    .shape_valid     (u_jobs.shape_valid),
    .shape_kp        (u_jobs.shape_kp),
    .stores          (u_retire.stores_reg),
    .a_words         (u_jobs.job_a_words_reg),
    .trans_a         (u_jobs.job_trans_a_reg),
    .trans_b         (u_jobs.job_trans_b_reg),
    .fence           (u_jobs.job_fence_reg),
    .half_state      (u_load.half_state_reg),
    .load_start      (u_load.start),
    .load_fill_half  (u_load.fill_half_reg),
    .load_stage_job  (u_load.stage_job_reg),
    .build           (u_cmp.build),
    .build_first     (u_cmp.view_first),
    .build_slot      (u_cmp.slot_reg),
    .slot_state      (u_cmp.slot_state_reg),
    .slot_drain_valid(slot_drain_valid),
    .slot_drain_mask (slot_drain_mask),
    .slot_free_valid (slot_free_valid),
    .slot_free_mask  (slot_free_mask),
    .row_valid       (row_valid),
    .pend_push_ready (u_drain.pend_push_ready),
    .busy_push_ready (u_drain.busy_push_ready),
    .busy_valid      (u_drain.busy_valid)
);
