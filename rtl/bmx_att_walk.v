`include "bmx_att_defs.vh"

module bmx_att_walk (
    input wire clk,
    input wire rst_n,

    // job context
    input wire                       ctx_valid,
    input wire [ `BMX_ATT_CTX_W-1:0] ctx_ctx,
    input wire [     `BMX_JOB_W-1:0] ctx_job,
    /* verilator lint_off UNUSEDSIGNAL */  // only the walker's fields are kept
    input wire [`BMX_ATT_DESC_W-1:0] ctx_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [      `BMX_JOBS-1:0] poison,
    input wire                       flush,
    input wire [      `BMX_JOBS-1:0] write_open,

    // job start
    input  wire                      walk_valid,
    output wire                      walk_ready,
    input  wire [`BMX_ATT_CTX_W-1:0] walk_ctx,

    // read requests
    output wire                        rq_valid,
    input  wire                        rq_ready,
    output wire [     `BMX_ADDR_W-1:0] rq_addr,
    output wire [    `BMX_BYTES_W-1:0] rq_bytes,
    output wire [      `BMX_JOB_W-1:0] rq_job,
    output wire [     `BMX_DEST_W-1:0] rq_dest,
    output wire [`BMX_DEST_ADDR_W-1:0] rq_dest_addr,

    // read data and completions
    input wire                        rw_valid,
    input wire [     `BMX_DEST_W-1:0] rw_dest,
    input wire [`BMX_DEST_ADDR_W-1:0] rw_addr,
    input wire [     `BMX_DATA_W-1:0] rw_data,
    input wire                        rdone_valid,
    input wire [     `BMX_DEST_W-1:0] rdone_dest,
    input wire [`BMX_DEST_ADDR_W-1:0] rdone_addr,
    input wire [      `BMX_JOB_W-1:0] rdone_job,
    input wire [     `BMX_RESP_W-1:0] rdone_resp,

    // ring slots and blocks
    output wire                       kv_open_valid,
    output wire                       kv_open_v,
    output wire [`BMX_ATT_SLOT_W-1:0] kv_open_slot,
    output wire [ `BMX_ATT_CTX_W-1:0] kv_open_ctx,
    output wire [ `BMX_ATT_BLOCK-1:0] kv_open_mask,
    output wire                       kblk_valid,
    input  wire                       kblk_ready,
    output wire [ `BMX_ATT_CTX_W-1:0] kblk_ctx,
    output wire [`BMX_ATT_SLOT_W-1:0] kblk_slot,
    output wire [ `BMX_ATT_POS_W-1:0] kblk_pos0,
    output wire                       kblk_last,
    output wire                       vblk_valid,
    input  wire                       vblk_ready,
    output wire [ `BMX_ATT_CTX_W-1:0] vblk_ctx,
    output wire [`BMX_ATT_SLOT_W-1:0] vblk_slot,
    output wire [ `BMX_ATT_POS_W-1:0] vblk_pos0,
    output wire                       vblk_last,
    input  wire                       kfree_valid,
    input  wire                       vfree_valid,
    output wire                       qload_valid,
    output wire [ `BMX_ATT_CTX_W-1:0] qload_ctx,

    // append
    output wire                   apd_valid,
    input  wire                   apd_ready,
    output wire [`BMX_ADDR_W-1:0] apd_addr,
    input  wire                   apbuf_free_valid,
    input  wire                   append_done_valid,
    input  wire [ `BMX_JOB_W-1:0] append_done_job,

    // page errors
    output wire                  perr_valid,
    output wire [`BMX_JOB_W-1:0] perr_job,

    output wire walk_idle
);

  localparam ADDR_W = `BMX_ADDR_W;
  localparam STRIDE_W = `BMX_STRIDE_W;
  localparam JOB_W = `BMX_JOB_W;
  localparam JOBS = `BMX_JOBS;
  localparam CTX_W = `BMX_ATT_CTX_W;
  localparam CTXS = `BMX_ATT_CTXS;
  localparam DEST_W = `BMX_DEST_W;
  localparam DEST_ADDR_W = `BMX_DEST_ADDR_W;
  localparam BYTES_W = `BMX_BYTES_W;
  localparam POS_W = `BMX_ATT_POS_W;
  localparam BLOCKS_W = `BMX_ATT_BLOCKS_W;
  localparam COUNT_W = BLOCKS_W + 1;
  localparam BLOCK_W = `BMX_ATT_BLOCK_W;
  localparam ROW_W = `BMX_ATT_ROW_W;
  localparam RING_AW = `BMX_ATT_RING_AW;
  localparam P_W = `BMX_ATT_P_CODE_W;
  localparam TAB_W = BLOCK_W + P_W + 1;
  localparam SETUP = 6;

  // poison and the write gate through registers, to keep them off the request path
  reg [JOBS-1:0] poison_reg;
  reg [JOBS-1:0] write_open_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      poison_reg     <= {JOBS{1'b0}};
      write_open_reg <= {JOBS{1'b0}};
    end else begin
      poison_reg     <= poison;
      write_open_reg <= write_open;
    end
  end

  // descriptor fields and constants of the job under the walker
  wire [CTXS*(ROW_W+1)-1:0] ctx_rows;
  wire [CTXS*JOB_W-1:0] ctx_tags;
  wire [CTX_W-1:0] job_ctx;
  wire [JOB_W-1:0] job_tag;
  wire job_append;
  wire [ROW_W:0] job_g;
  wire [ROW_W:0] job_t;
  wire [POS_W-1:0] job_s;
  wire [ADDR_W-1:0] job_k;
  wire [ADDR_W-1:0] job_v;
  wire [STRIDE_W-1:0] job_page_stride;
  wire [STRIDE_W-1:0] job_token_stride;
  wire [ADDR_W-1:0] job_q;
  wire [STRIDE_W-1:0] job_q_head;
  wire [STRIDE_W-1:0] job_q_token;
  wire [ADDR_W-1:0] job_new_k;
  wire [ADDR_W-1:0] job_new_v;
  wire [STRIDE_W-1:0] job_new_stride;
  wire [2:0] row_shift;
  wire [BYTES_W-1:0] row_bytes;
  wire [TAB_W-1:0] page_less;
  wire [BLOCK_W-1:0] page_block0;
  wire [BYTES_W-1:0] q_bytes;
  wire coalesce;
  wire [BLOCKS_W-1:0] last_block;
  wire [BLOCK_W:0] last_rows;
  wire [ADDR_W-1:0] table_addr;
  wire [COUNT_W-1:0] pages;
  wire [COUNT_W-1:0] push_from;
  wire [COUNT_W-1:0] push_pages;
  wire [TAB_W+STRIDE_W-1:0] first_skip;
  wire [ADDR_W:0] limit;
  wire [COUNT_W-1:0] append_index;
  wire [TAB_W-1:0] append_in_page;
  wire append_in_slice;
  wire [BLOCKS_W-1:0] hold_from;

  // job under the walker: take, field load, setup, run until every source is done
  reg active_reg;
  reg load_reg;
  reg [SETUP-1:0] setup_reg;
  reg started_reg;
  reg failed_reg;

  wire walk_take = walk_valid && walk_ready;
  wire loaded = active_reg && !load_reg;
  wire job_poisoned = poison_reg[job_tag];
  wire drop = loaded && job_poisoned;

  wire page_fail;
  wire table_done;
  wire table_idle;
  wire page_busy;
  wire kv_done;
  wire q_done;
  wire apd_done;
  wire job_end = started_reg && !failed_reg && table_done && table_idle && !page_busy && kv_done &&
      q_done && apd_done;
  wire perr_fire = started_reg && !failed_reg && !job_poisoned && page_fail;
  wire kill = drop || perr_fire || flush;
  wire finish = kill || job_end;
  wire start = setup_reg[SETUP-1] && !kill;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      active_reg  <= 1'b0;
      load_reg    <= 1'b0;
      setup_reg   <= {SETUP{1'b0}};
      started_reg <= 1'b0;
      failed_reg  <= 1'b0;
    end else begin
      load_reg  <= walk_take;
      setup_reg <= kill ? {SETUP{1'b0}} : {setup_reg[SETUP-2:0], load_reg};
      if (walk_take) begin
        active_reg <= 1'b1;
      end else if (drop || job_end) begin
        active_reg <= 1'b0;
      end
      if (start) begin
        started_reg <= 1'b1;
      end else if (drop || job_end) begin
        started_reg <= 1'b0;
      end
      if (perr_fire) begin
        failed_reg <= 1'b1;
      end else if (drop) begin
        failed_reg <= 1'b0;
      end
    end
  end

  bmx_att_walk_job u_job (
      .clk             (clk),
      .ctx_valid       (ctx_valid),
      .ctx_ctx         (ctx_ctx),
      .ctx_job         (ctx_job),
      .ctx_desc        (ctx_desc),
      .ctx_rows        (ctx_rows),
      .ctx_tags        (ctx_tags),
      .take            (walk_take),
      .take_ctx        (walk_ctx),
      .load            (load_reg),
      .setup           (setup_reg[0]),
      .job_ctx         (job_ctx),
      .job_tag         (job_tag),
      .job_append      (job_append),
      .job_g           (job_g),
      .job_t           (job_t),
      .job_s           (job_s),
      .job_k           (job_k),
      .job_v           (job_v),
      .job_page_stride (job_page_stride),
      .job_token_stride(job_token_stride),
      .job_q           (job_q),
      .job_q_head      (job_q_head),
      .job_q_token     (job_q_token),
      .job_new_k       (job_new_k),
      .job_new_v       (job_new_v),
      .job_new_stride  (job_new_stride),
      .row_shift       (row_shift),
      .row_bytes       (row_bytes),
      .page_less       (page_less),
      .page_block0     (page_block0),
      .q_bytes         (q_bytes),
      .coalesce        (coalesce),
      .last_block      (last_block),
      .last_rows       (last_rows),
      .table_addr      (table_addr),
      .pages           (pages),
      .push_from       (push_from),
      .push_pages      (push_pages),
      .first_skip      (first_skip),
      .limit           (limit),
      .append_index    (append_index),
      .append_in_page  (append_in_page),
      .append_in_slice (append_in_slice),
      .hold_from       (hold_from)
  );

  // block table
  wire tb_offer;
  wire tb_take;
  wire [ADDR_W-1:0] tb_addr;
  wire [BYTES_W-1:0] tb_bytes;
  wire [DEST_ADDR_W-1:0] tb_dest_addr;
  wire page_room;
  wire page_reserve;
  wire table_page_valid;
  wire [`BMX_ATT_PAGE_NUM_W-1:0] table_page_num;
  wire table_page_push;
  wire [COUNT_W-1:0] table_page_index;

  bmx_att_walk_table u_table (
      .clk            (clk),
      .rst_n          (rst_n),
      .kill           (finish),
      .start          (start),
      .job            (job_tag),
      .table_addr     (table_addr),
      .pages          (pages),
      .push_from      (push_from),
      .push_pages     (push_pages),
      .rw_valid       (rw_valid),
      .rw_dest        (rw_dest),
      .rw_addr        (rw_addr),
      .rw_data        (rw_data),
      .rdone_valid    (rdone_valid),
      .rdone_dest     (rdone_dest),
      .rdone_addr     (rdone_addr),
      .rdone_job      (rdone_job),
      .rdone_resp     (rdone_resp),
      .offer_valid    (tb_offer),
      .offer_take     (tb_take),
      .offer_addr     (tb_addr),
      .offer_bytes    (tb_bytes),
      .offer_dest_addr(tb_dest_addr),
      .page_room      (page_room),
      .page_reserve   (page_reserve),
      .page_valid     (table_page_valid),
      .page_num       (table_page_num),
      .page_push      (table_page_push),
      .page_index     (table_page_index),
      .done           (table_done),
      .idle           (table_idle)
  );

  // page addresses and their check
  wire page_out_valid;
  wire page_out_push;
  wire [COUNT_W-1:0] page_out_index;
  wire [ADDR_W-1:0] page_out_k;
  wire [ADDR_W-1:0] page_out_v;
  wire page_out_fail;

  bmx_att_walk_page u_page (
      .clk        (clk),
      .rst_n      (rst_n),
      .kill       (finish),
      .page_stride(job_page_stride),
      .k_base     (job_k),
      .v_base     (job_v),
      .limit_base (limit),
      .in_valid   (table_page_valid),
      .in_page    (table_page_num),
      .in_push    (table_page_push),
      .in_index   (table_page_index),
      .out_valid  (page_out_valid),
      .out_push   (page_out_push),
      .out_index  (page_out_index),
      .out_k      (page_out_k),
      .out_v      (page_out_v),
      .out_fail   (page_out_fail),
      .busy       (page_busy)
  );

  assign page_fail = page_out_valid && page_out_fail;

  // key and value blocks
  wire kv_offer;
  wire kv_take;
  wire [ADDR_W-1:0] kv_addr;
  wire [BYTES_W-1:0] kv_bytes;
  wire [DEST_W-1:0] kv_dest;
  wire [DEST_ADDR_W-1:0] kv_dest_addr;
  wire kv_idle;
  wire done_valid;
  wire done_v;
  wire [RING_AW-1:0] done_addr;
  wire hold_all;
  wire hold_tail;

  bmx_att_walk_kv u_kv (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (flush),
      .poison         (poison_reg),
      .start          (start),
      .kill           (finish),
      .job            (job_tag),
      .ctx            (job_ctx),
      .row_shift      (row_shift),
      .coalesce       (coalesce),
      .token_stride   (job_token_stride),
      .last_block     (last_block),
      .last_rows      (last_rows),
      .slice_start    (job_s),
      .page_block0    (page_block0),
      .page_block_mask(page_less[TAB_W-1:BLOCK_W]),
      .hold_all       (hold_all),
      .hold_tail      (hold_tail),
      .hold_block     (hold_from),
      .page_reserve   (page_reserve),
      .page_room      (page_room),
      .page_valid     (page_out_valid && page_out_push && !page_out_fail),
      .page_k         (page_out_k),
      .page_v         (page_out_v),
      .first_skip     (first_skip),
      .offer_valid    (kv_offer),
      .offer_take     (kv_take),
      .offer_addr     (kv_addr),
      .offer_bytes    (kv_bytes),
      .offer_dest     (kv_dest),
      .offer_dest_addr(kv_dest_addr),
      .done_valid     (done_valid),
      .done_v         (done_v),
      .done_addr      (done_addr),
      .kv_open_valid  (kv_open_valid),
      .kv_open_v      (kv_open_v),
      .kv_open_slot   (kv_open_slot),
      .kv_open_ctx    (kv_open_ctx),
      .kv_open_mask   (kv_open_mask),
      .kblk_valid     (kblk_valid),
      .kblk_ready     (kblk_ready),
      .kblk_ctx       (kblk_ctx),
      .kblk_slot      (kblk_slot),
      .kblk_pos0      (kblk_pos0),
      .kblk_last      (kblk_last),
      .vblk_valid     (vblk_valid),
      .vblk_ready     (vblk_ready),
      .vblk_ctx       (vblk_ctx),
      .vblk_slot      (vblk_slot),
      .vblk_pos0      (vblk_pos0),
      .vblk_last      (vblk_last),
      .kfree_valid    (kfree_valid),
      .vfree_valid    (vfree_valid),
      .kv_done        (kv_done),
      .kv_idle        (kv_idle)
  );

  // query rows
  wire q_offer;
  wire q_take;
  wire [ADDR_W-1:0] q_addr;
  wire [DEST_ADDR_W-1:0] q_dest_addr;

  bmx_att_walk_q u_q (
      .clk            (clk),
      .rst_n          (rst_n),
      .kill           (finish),
      .start          (start),
      .ctx            (job_ctx),
      .heads          (job_g),
      .tokens         (job_t),
      .q_base         (job_q),
      .head_stride    (job_q_head),
      .token_stride   (job_q_token),
      .offer_valid    (q_offer),
      .offer_take     (q_take),
      .offer_addr     (q_addr),
      .offer_dest_addr(q_dest_addr),
      .done           (q_done)
  );

  // append: source reads into the staging rows and the cache address of each row
  wire ap_offer;
  wire ap_take;
  wire [ADDR_W-1:0] ap_addr;
  wire [BYTES_W-1:0] ap_bytes;
  wire [DEST_ADDR_W-1:0] ap_dest_addr;
  wire ap_idle;

  bmx_att_walk_append u_append (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush           (flush),
      .kill            (kill),
      .poison          (poison_reg),
      .start           (start),
      .append          (job_append),
      .job             (job_tag),
      .tokens          (job_t),
      .row_bytes       (row_bytes),
      .token_stride    (job_token_stride),
      .page_index      (append_index),
      .in_page         (append_in_page),
      .page_mask       (page_less),
      .new_k           (job_new_k),
      .new_v           (job_new_v),
      .new_stride      (job_new_stride),
      .write_open      (write_open_reg[job_tag]),
      .page_valid      (page_out_valid && !page_out_fail),
      .page_at         (page_out_index),
      .page_k          (page_out_k),
      .page_v          (page_out_v),
      .offer_valid     (ap_offer),
      .offer_take      (ap_take),
      .offer_addr      (ap_addr),
      .offer_bytes     (ap_bytes),
      .offer_dest_addr (ap_dest_addr),
      .apbuf_free_valid(apbuf_free_valid),
      .apd_valid       (apd_valid),
      .apd_ready       (apd_ready),
      .apd_addr        (apd_addr),
      .done            (apd_done),
      .idle            (ap_idle)
  );

  // appends whose writes are not all answered yet. A block holding an appended position of
  // the job waits for its own append, and every K and V read waits for those of earlier jobs.
  reg [JOBS-1:0] append_open_reg;

  always @(posedge clk) begin : append_open_update
    integer tag;
    if (!rst_n || flush) begin
      append_open_reg <= {JOBS{1'b0}};
    end else begin
      for (tag = 0; tag < JOBS; tag = tag + 1) begin
        if (start && job_append && (job_tag == tag[JOB_W-1:0])) begin
          append_open_reg[tag] <= 1'b1;
        end else if (append_done_valid && (append_done_job == tag[JOB_W-1:0])) begin
          append_open_reg[tag] <= 1'b0;
        end
      end
    end
  end

  wire [JOBS-1:0] job_onehot = {{(JOBS - 1) {1'b0}}, 1'b1} << job_tag;
  assign hold_all  = |(append_open_reg & ~job_onehot);
  assign hold_tail = append_in_slice && append_open_reg[job_tag];

  // request register
  bmx_att_walk_issue u_issue (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush           (flush),
      .kill            (kill),
      .poison          (poison_reg),
      .job             (job_tag),
      .table_valid     (tb_offer),
      .table_take      (tb_take),
      .table_addr      (tb_addr),
      .table_bytes     (tb_bytes),
      .table_dest_addr (tb_dest_addr),
      .append_valid    (ap_offer),
      .append_take     (ap_take),
      .append_addr     (ap_addr),
      .append_bytes    (ap_bytes),
      .append_dest_addr(ap_dest_addr),
      .q_valid         (q_offer),
      .q_take          (q_take),
      .q_addr          (q_addr),
      .q_bytes         (q_bytes),
      .q_dest_addr     (q_dest_addr),
      .kv_valid        (kv_offer),
      .kv_take         (kv_take),
      .kv_addr         (kv_addr),
      .kv_bytes        (kv_bytes),
      .kv_dest         (kv_dest),
      .kv_dest_addr    (kv_dest_addr),
      .rq_valid        (rq_valid),
      .rq_ready        (rq_ready),
      .rq_addr         (rq_addr),
      .rq_bytes        (rq_bytes),
      .rq_job          (rq_job),
      .rq_dest         (rq_dest),
      .rq_dest_addr    (rq_dest_addr)
  );

  // completions, reads outstanding and Q rows landed
  wire rq_fire = rq_valid && rq_ready;
  wire land_idle;

  bmx_att_walk_land u_land (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (flush),
      .poison     (poison_reg),
      .ctx_rows   (ctx_rows),
      .ctx_tags   (ctx_tags),
      .rq_fire    (rq_fire),
      .rq_job     (rq_job),
      .rdone_valid(rdone_valid),
      .rdone_dest (rdone_dest),
      .rdone_addr (rdone_addr),
      .rdone_job  (rdone_job),
      .done_valid (done_valid),
      .done_v     (done_v),
      .done_addr  (done_addr),
      .qload_valid(qload_valid),
      .qload_ctx  (qload_ctx),
      .idle       (land_idle)
  );

  // page error pulse
  reg perr_valid_reg;
  reg [JOB_W-1:0] perr_job_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      perr_valid_reg <= 1'b0;
    end else begin
      perr_valid_reg <= perr_fire;
    end
  end

  always @(posedge clk) begin
    if (perr_fire) begin
      perr_job_reg <= job_tag;
    end
  end

  assign walk_ready = rst_n && !active_reg;
  assign perr_valid = perr_valid_reg;
  assign perr_job = perr_job_reg;
  assign walk_idle = !active_reg && !rq_valid && land_idle && kv_idle && table_idle && !page_busy &&
      ap_idle && !perr_valid_reg;

endmodule
