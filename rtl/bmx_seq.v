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

    // read completions and error beats
    input wire                        rdone_valid,
    input wire [     `BMX_DEST_W-1:0] rdone_dest,
    input wire [`BMX_DEST_ADDR_W-1:0] rdone_addr,
    input wire                        rerr_valid,
    input wire [     `BMX_DEST_W-1:0] rerr_dest,
    input wire [      `BMX_JOB_W-1:0] rerr_job,
    input wire [     `BMX_RESP_W-1:0] rerr_resp,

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

  localparam JOB_W = `BMX_JOB_W;
  localparam TILES_W = `BMX_TILES_W;
  localparam BLOCK_W = `BMX_BLOCK_W;
  localparam KP_W = `BMX_KP_W;
  localparam WORDS_W = `BMX_BANK_AW;

  // jobs and their state
  wire [            JOB_W-1:0] head;
  wire [        `BMX_JOBS-1:0] tag_valid;
  wire                         jobs_empty;
  wire                         shape_busy;
  wire                         running;
  wire                         flushing;
  wire                         done_good;
  wire                         gate_open;

  // sub-unit wires
  wire [            JOB_W-1:0] walk_job;
  wire                         walk_ready;
  wire                         walk_take;
  wire [       `BMX_ROW_W-1:0] walk_m_tail;
  wire [       `BMX_ROW_W-1:0] walk_n_tail;
  wire [       `BMX_DIM_W-1:0] walk_k;
  wire [          TILES_W-1:0] walk_mt;
  wire [          TILES_W-1:0] walk_nt;
  wire [          BLOCK_W-1:0] walk_bm;
  wire [          BLOCK_W-1:0] walk_bn;
  wire [             KP_W-1:0] walk_kp;
  wire [          WORDS_W-1:0] walk_a_words;
  wire                         walk_mx;
  wire                         walk_trans_a;
  wire                         walk_trans_b;
  wire                         walk_fence;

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

  // intake, tags, job table and context
  bmx_seq_jobs u_jobs (
      .clk         (clk),
      .rst_n       (rst_n),
      .job_valid   (job_valid),
      .job_ready   (job_ready),
      .job_desc    (job_desc),
      .running     (running),
      .flushing    (flushing),
      .done_good   (done_good),
      .head        (head),
      .tag_valid   (tag_valid),
      .empty       (jobs_empty),
      .shape_busy  (shape_busy),
      .walk_job    (walk_job),
      .walk_ready  (walk_ready),
      .walk_take   (walk_take),
      .walk_m_tail (walk_m_tail),
      .walk_n_tail (walk_n_tail),
      .walk_k      (walk_k),
      .walk_mt     (walk_mt),
      .walk_nt     (walk_nt),
      .walk_bm     (walk_bm),
      .walk_bn     (walk_bn),
      .walk_kp     (walk_kp),
      .walk_a_words(walk_a_words),
      .walk_mx     (walk_mx),
      .walk_trans_a(walk_trans_a),
      .walk_trans_b(walk_trans_b),
      .walk_fence  (walk_fence),
      .ctx_valid   (ctx_valid),
      .ctx_job     (ctx_job),
      .ctx_desc    (ctx_desc)
  );

  // store accounting, errors, abort and done in ring order
  bmx_seq_retire u_retire (
      .clk            (clk),
      .rst_n          (rst_n),
      .done_valid     (done_valid),
      .done_ready     (done_ready),
      .done_code      (done_code),
      .done_resp      (done_resp),
      .done_good      (done_good),
      .rec_ok         (rec_ok),
      .job_abort      (job_abort),
      .seq_idle       (seq_idle),
      .seq_error      (seq_error),
      .running        (running),
      .flushing       (flushing),
      .poison         (poison),
      .gate_open      (gate_open),
      .head           (head),
      .tag_valid      (tag_valid),
      .jobs_empty     (jobs_empty),
      .shape_busy     (shape_busy),
      .rerr_valid     (rerr_valid),
      .rerr_dest      (rerr_dest),
      .rerr_job       (rerr_job),
      .rerr_resp      (rerr_resp),
      .wr_pending     (wr_pending),
      .wdone_valid    (wdone_valid),
      .wdone_job      (wdone_job),
      .wdone_resp     (wdone_resp),
      .st_fire        (st_fire),
      .st_fire_job    (st_fire_job),
      .st_fire_job_end(st_fire_job_end),
      .st_done        (st_done),
      .st_done_job    (st_done_job),
      .ld_valid       (ld_valid),
      .cmp_valid      (cmp_valid),
      .dr_valid       (dr_valid),
      .st_valid       (st_valid),
      .agen_idle      (agen_idle),
      .axi_idle       (axi_idle),
      .spad_idle      (spad_idle),
      .racc_idle      (racc_idle),
      .epi_idle       (epi_idle)
  );

  // load, compute and drain walkers
  bmx_seq_load u_load (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (flushing),
      .walk_job       (walk_job),
      .walk_ready     (walk_ready),
      .walk_take      (walk_take),
      .walk_m_tail    (walk_m_tail),
      .walk_n_tail    (walk_n_tail),
      .walk_k         (walk_k),
      .walk_mt        (walk_mt),
      .walk_nt        (walk_nt),
      .walk_bm        (walk_bm),
      .walk_bn        (walk_bn),
      .walk_kp        (walk_kp),
      .walk_a_words   (walk_a_words),
      .walk_mx        (walk_mx),
      .walk_trans_a   (walk_trans_a),
      .walk_trans_b   (walk_trans_b),
      .walk_fence     (walk_fence),
      .poison         (poison),
      .gate_open      (gate_open),
      .gate_job       (head),
      .ld_valid       (ld_valid),
      .ld_ready       (ld_ready),
      .ld_job         (ld_job),
      .ld_kind        (ld_kind),
      .ld_half        (ld_half),
      .ld_tm0         (ld_tm0),
      .ld_tn0         (ld_tn0),
      .ld_bm          (ld_bm),
      .ld_bn          (ld_bn),
      .ld_k0          (ld_k0),
      .ld_kv          (ld_kv),
      .ld_pitch       (ld_pitch),
      .ld_base        (ld_base),
      .ld_issued      (ld_issued),
      .ld_issued_half (ld_issued_half),
      .ld_issued_kind (ld_issued_kind),
      .ld_issued_count(ld_issued_count),
      .rdone_valid    (rdone_valid),
      .rdone_dest     (rdone_dest),
      .rdone_addr     (rdone_addr),
      .view_half      (view_half),
      .view_start     (view_start),
      .view_state     (view_state),
      .view_loaded    (view_loaded),
      .view_job       (view_job),
      .view_tm0       (view_tm0),
      .view_tn0       (view_tn0),
      .view_bm        (view_bm),
      .view_bn        (view_bn),
      .view_groups    (view_groups),
      .view_kv_last   (view_kv_last),
      .view_a_pitch   (view_a_pitch),
      .view_b_pitch   (view_b_pitch),
      .view_b_base    (view_b_base),
      .view_first     (view_first),
      .view_last      (view_last),
      .view_edge_row  (view_edge_row),
      .view_edge_col  (view_edge_col),
      .view_job_end   (view_job_end),
      .view_mv_edge   (view_mv_edge),
      .view_nv_edge   (view_nv_edge),
      .half_free      (half_free),
      .half_free_id   (half_free_id)
  );

  bmx_seq_cmp u_cmp (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush           (flushing),
      .poison          (poison),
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
      .poison          (poison),
      .gate_open       (gate_open),
      .gate_job        (head),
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

  assign flush = flushing;

endmodule
