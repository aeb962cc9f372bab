`include "bmx_att_defs.vh"

module bmx_att_top (
    input wire clk,
    input wire rst_n,

    // register port
    input  wire [`BMX_REG_ADDR_W-1:0] s_axil_awaddr,
    input  wire                       s_axil_awvalid,
    output wire                       s_axil_awready,
    input  wire [`BMX_REG_DATA_W-1:0] s_axil_wdata,
    input  wire [`BMX_REG_STRB_W-1:0] s_axil_wstrb,
    input  wire                       s_axil_wvalid,
    output wire                       s_axil_wready,
    output wire [    `BMX_RESP_W-1:0] s_axil_bresp,
    output wire                       s_axil_bvalid,
    input  wire                       s_axil_bready,
    input  wire [`BMX_REG_ADDR_W-1:0] s_axil_araddr,
    input  wire                       s_axil_arvalid,
    output wire                       s_axil_arready,
    output wire [`BMX_REG_DATA_W-1:0] s_axil_rdata,
    output wire [    `BMX_RESP_W-1:0] s_axil_rresp,
    output wire                       s_axil_rvalid,
    input  wire                       s_axil_rready,

    // memory port
    output wire [       `BMX_ID_W-1:0] m_axi_arid,
    output wire [     `BMX_ADDR_W-1:0] m_axi_araddr,
    output wire [      `BMX_LEN_W-1:0] m_axi_arlen,
    output wire [ `BMX_AXI_SIZE_W-1:0] m_axi_arsize,
    output wire [`BMX_AXI_BURST_W-1:0] m_axi_arburst,
    output wire [`BMX_AXI_CACHE_W-1:0] m_axi_arcache,
    output wire [ `BMX_AXI_PROT_W-1:0] m_axi_arprot,
    output wire                        m_axi_arvalid,
    input  wire                        m_axi_arready,
    input  wire [       `BMX_ID_W-1:0] m_axi_rid,
    input  wire [     `BMX_DATA_W-1:0] m_axi_rdata,
    input  wire [     `BMX_RESP_W-1:0] m_axi_rresp,
    input  wire                        m_axi_rlast,
    input  wire                        m_axi_rvalid,
    output wire                        m_axi_rready,
    output wire [       `BMX_ID_W-1:0] m_axi_awid,
    output wire [     `BMX_ADDR_W-1:0] m_axi_awaddr,
    output wire [      `BMX_LEN_W-1:0] m_axi_awlen,
    output wire [ `BMX_AXI_SIZE_W-1:0] m_axi_awsize,
    output wire [`BMX_AXI_BURST_W-1:0] m_axi_awburst,
    output wire [`BMX_AXI_CACHE_W-1:0] m_axi_awcache,
    output wire [ `BMX_AXI_PROT_W-1:0] m_axi_awprot,
    output wire                        m_axi_awvalid,
    input  wire                        m_axi_awready,
    output wire [     `BMX_DATA_W-1:0] m_axi_wdata,
    output wire [     `BMX_STRB_W-1:0] m_axi_wstrb,
    output wire                        m_axi_wlast,
    output wire                        m_axi_wvalid,
    input  wire                        m_axi_wready,
    input  wire [       `BMX_ID_W-1:0] m_axi_bid,
    input  wire [     `BMX_RESP_W-1:0] m_axi_bresp,
    input  wire                        m_axi_bvalid,
    output wire                        m_axi_bready,

    output wire irq
);

  localparam LANES = `BMX_ATT_LANES;
  localparam BLOCK = `BMX_ATT_BLOCK;
  localparam ROWS = `BMX_ATT_ROWS;

  // job hand-over and completion
  wire                                       job_valid;
  wire                                       job_ready;
  wire [                `BMX_ATT_DESC_W-1:0] job_desc;
  wire [                   `BMX_INDEX_W-1:0] job_index;
  wire                                       done_valid;
  wire                                       done_ready;
  wire [                     `BMX_ERR_W-1:0] done_code;
  wire [                    `BMX_RESP_W-1:0] done_resp;
  wire                                       rec_ok;
  wire                                       job_abort;
  wire                                       seq_idle;
  wire                                       seq_error;

  // job context
  wire                                       ctx_valid;
  wire [                 `BMX_ATT_CTX_W-1:0] ctx_ctx;
  wire [                     `BMX_JOB_W-1:0] ctx_job;
  wire [                `BMX_ATT_DESC_W-1:0] ctx_desc;
  wire [                      `BMX_JOBS-1:0] poison;
  wire                                       flush;
  wire [                      `BMX_JOBS-1:0] write_open;

  // unit idle
  wire                                       walk_idle;
  wire                                       kv_idle;
  wire                                       qk_idle;
  wire                                       softmax_idle;
  wire                                       pv_idle;
  wire                                       out_idle;
  wire                                       axi_idle;

  // walker start and errors
  wire                                       walk_valid;
  wire                                       walk_ready;
  wire [                 `BMX_ATT_CTX_W-1:0] walk_ctx;
  wire                                       perr_valid;
  wire [                     `BMX_JOB_W-1:0] perr_job;

  // read requests
  wire                                       rq_valid;
  wire                                       rq_ready;
  wire [                    `BMX_ADDR_W-1:0] rq_addr;
  wire [                   `BMX_BYTES_W-1:0] rq_bytes;
  wire [                     `BMX_JOB_W-1:0] rq_job;
  wire [                    `BMX_DEST_W-1:0] rq_dest;
  wire [               `BMX_DEST_ADDR_W-1:0] rq_dest_addr;
  wire                                       dq_valid;
  wire                                       dq_ready;
  wire [                    `BMX_ADDR_W-1:0] dq_addr;
  wire [                   `BMX_BYTES_W-1:0] dq_bytes;
  wire [               `BMX_DEST_ADDR_W-1:0] dq_dest_addr;

  // read data and completions
  wire                                       rw_valid;
  wire [                    `BMX_DEST_W-1:0] rw_dest;
  wire [               `BMX_DEST_ADDR_W-1:0] rw_addr;
  /* verilator lint_off UNUSEDSIGNAL */  // beats of a poisoned job land in buffers it still owns
  wire [                     `BMX_JOB_W-1:0] rw_job;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [                    `BMX_DATA_W-1:0] rw_data;
  wire                                       rdone_valid;
  wire [                    `BMX_DEST_W-1:0] rdone_dest;
  wire [               `BMX_DEST_ADDR_W-1:0] rdone_addr;
  wire [                     `BMX_JOB_W-1:0] rdone_job;
  wire [                    `BMX_RESP_W-1:0] rdone_resp;
  wire                                       rerr_valid;
  wire [                    `BMX_DEST_W-1:0] rerr_dest;
  wire [                     `BMX_JOB_W-1:0] rerr_job;
  wire [                    `BMX_RESP_W-1:0] rerr_resp;

  // writes and records
  wire                                       wq_valid;
  wire                                       wq_ready;
  wire [                    `BMX_ADDR_W-1:0] wq_addr;
  wire [               `BMX_BURST_LEN_W-1:0] wq_len;
  wire [                     `BMX_JOB_W-1:0] wq_job;
  wire                                       wq_drop;
  wire                                       wd_valid;
  wire                                       wd_ready;
  wire [                    `BMX_DATA_W-1:0] wd_data;
  wire [                    `BMX_STRB_W-1:0] wd_strb;
  wire [                      `BMX_JOBS-1:0] wr_pending;
  wire                                       wdone_valid;
  wire [                     `BMX_JOB_W-1:0] wdone_job;
  wire [                    `BMX_RESP_W-1:0] wdone_resp;
  wire                                       rec_valid;
  wire                                       rec_ready;
  wire [                    `BMX_ADDR_W-1:0] rec_addr;
  wire [                    `BMX_DATA_W-1:0] rec_data;
  wire                                       rec_done_valid;
  wire [                    `BMX_RESP_W-1:0] rec_done_resp;
  wire                                       werr_valid;
  wire [                     `BMX_JOB_W-1:0] werr_job;
  wire [                     `BMX_ERR_W-1:0] werr_code;
  wire [                    `BMX_RESP_W-1:0] werr_resp;
  wire                                       odone_valid;
  wire [                     `BMX_JOB_W-1:0] odone_job;
  wire                                       ctx_free_valid;
  wire [                 `BMX_ATT_CTX_W-1:0] ctx_free_ctx;

  // ring slots
  wire                                       kv_open_valid;
  wire                                       kv_open_v;
  wire [                `BMX_ATT_SLOT_W-1:0] kv_open_slot;
  wire [                 `BMX_ATT_CTX_W-1:0] kv_open_ctx;
  wire [                          BLOCK-1:0] kv_open_mask;
  wire                                       kblk_valid;
  wire                                       kblk_ready;
  wire [                 `BMX_ATT_CTX_W-1:0] kblk_ctx;
  wire [                `BMX_ATT_SLOT_W-1:0] kblk_slot;
  wire [                 `BMX_ATT_POS_W-1:0] kblk_pos0;
  wire                                       kblk_last;
  wire                                       vblk_valid;
  wire                                       vblk_ready;
  wire [                 `BMX_ATT_CTX_W-1:0] vblk_ctx;
  wire [                `BMX_ATT_SLOT_W-1:0] vblk_slot;
  wire [                 `BMX_ATT_POS_W-1:0] vblk_pos0;
  wire                                       vblk_last;
  wire                                       kfree_valid;
  wire                                       vfree_valid;
  wire                                       qload_valid;
  wire [                 `BMX_ATT_CTX_W-1:0] qload_ctx;

  // ring reads
  wire                                       krd_valid;
  wire [                `BMX_ATT_SLOT_W-1:0] krd_slot;
  wire [               `BMX_ATT_BLOCK_W-1:0] krd_pos;
  wire [              `BMX_ATT_SLICES_W-1:0] krd_chunk;
  wire [                    `BMX_DATA_W-1:0] krd_sig;
  wire [                 `BMX_ATT_EXP_W-1:0] krd_exp;
  wire [`BMX_ATT_SLICE*`BMX_ATT_CLASS_W-1:0] krd_class;
  wire [                 `BMX_ATT_SLICE-1:0] krd_zero;
  wire [                 `BMX_ATT_SLICE-1:0] krd_sign;
  wire                                       vrd_valid;
  wire [                `BMX_ATT_SLOT_W-1:0] vrd_slot;
  wire [               `BMX_ATT_BLOCK_W-1:0] vrd_pos;
  wire [              `BMX_ATT_SLICES_W-1:0] vrd_chunk;
  wire [                    `BMX_DATA_W-1:0] vrd_sig;
  wire [  `BMX_ATT_SLICE*`BMX_ATT_EXP_W-1:0] vrd_exp;
  wire [`BMX_ATT_SLICE*`BMX_ATT_CLASS_W-1:0] vrd_class;

  // scores
  wire                                       sc_valid;
  wire                                       sc_ready;
  wire [                 `BMX_ATT_CTX_W-1:0] sc_ctx;
  wire                                       sc_pass;
  wire [               `BMX_ATT_BLOCK_W-1:0] sc_pos;
  wire [               LANES*`BMX_ACC_W-1:0] sc_score;
  wire [         LANES*`BMX_ATT_CLASS_W-1:0] sc_class;
  wire [                          LANES-1:0] sc_visible;
  wire                                       sc_job_last;

  // probabilities
  wire                                       p_valid;
  wire                                       p_ready;
  wire [                 `BMX_ATT_CTX_W-1:0] p_ctx;
  wire                                       p_pass;
  wire [       LANES*BLOCK*`BMX_ATT_P_W-1:0] p_value;
  wire [             LANES*`BMX_ATT_P_W-1:0] p_corr;
  wire [                          LANES-1:0] p_active;
  wire [                          LANES-1:0] p_first;
  wire [                    LANES*BLOCK-1:0] p_visible;
  wire [                    LANES*BLOCK-1:0] p_zero;
  wire                                       p_job_last;

  // row statistics
  wire                                       st_valid;
  wire                                       st_ready;
  wire [                 `BMX_ATT_CTX_W-1:0] st_ctx;
  wire [                ROWS*`BMX_ACC_W-1:0] st_m;
  wire [                ROWS*`BMX_ACC_W-1:0] st_l;
  wire [                           ROWS-1:0] st_seen;
  wire [                           ROWS-1:0] st_nan;

  // accumulator hand-over
  wire                                       accdone_valid;
  wire                                       accdone_ready;
  wire [                 `BMX_ATT_CTX_W-1:0] accdone_ctx;
  wire                                       acc_rd_valid;
  wire [                 `BMX_ATT_CTX_W-1:0] acc_rd_ctx;
  wire [                `BMX_ATT_ACC_AW-1:0] acc_rd_addr;
  wire                                       acc_rd_pair;
  wire [                  2*`BMX_DATA_W-1:0] acc_rd_data;

  // append
  wire                                       apd_valid;
  wire                                       apd_ready;
  wire [                    `BMX_ADDR_W-1:0] apd_addr;
  wire                                       apbuf_free_valid;
  wire                                       append_done_valid;
  wire [                     `BMX_JOB_W-1:0] append_done_job;

  bmx_att_host u_host (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .irq           (irq),
      .dq_valid      (dq_valid),
      .dq_ready      (dq_ready),
      .dq_addr       (dq_addr),
      .dq_bytes      (dq_bytes),
      .dq_dest_addr  (dq_dest_addr),
      .rw_valid      (rw_valid),
      .rw_dest       (rw_dest),
      .rw_addr       (rw_addr),
      .rw_data       (rw_data),
      .rdone_valid   (rdone_valid),
      .rdone_dest    (rdone_dest),
      .rdone_addr    (rdone_addr),
      .rdone_resp    (rdone_resp),
      .rerr_valid    (rerr_valid),
      .rerr_dest     (rerr_dest),
      .rec_valid     (rec_valid),
      .rec_ready     (rec_ready),
      .rec_addr      (rec_addr),
      .rec_data      (rec_data),
      .rec_done_valid(rec_done_valid),
      .rec_done_resp (rec_done_resp),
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
      .axi_idle      (axi_idle)
  );

  bmx_att_seq u_seq (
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

  bmx_att_walk u_walk (
      .clk              (clk),
      .rst_n            (rst_n),
      .ctx_valid        (ctx_valid),
      .ctx_ctx          (ctx_ctx),
      .ctx_job          (ctx_job),
      .ctx_desc         (ctx_desc),
      .poison           (poison),
      .flush            (flush),
      .write_open       (write_open),
      .walk_valid       (walk_valid),
      .walk_ready       (walk_ready),
      .walk_ctx         (walk_ctx),
      .rq_valid         (rq_valid),
      .rq_ready         (rq_ready),
      .rq_addr          (rq_addr),
      .rq_bytes         (rq_bytes),
      .rq_job           (rq_job),
      .rq_dest          (rq_dest),
      .rq_dest_addr     (rq_dest_addr),
      .rw_valid         (rw_valid),
      .rw_dest          (rw_dest),
      .rw_addr          (rw_addr),
      .rw_data          (rw_data),
      .rdone_valid      (rdone_valid),
      .rdone_dest       (rdone_dest),
      .rdone_addr       (rdone_addr),
      .rdone_job        (rdone_job),
      .rdone_resp       (rdone_resp),
      .kv_open_valid    (kv_open_valid),
      .kv_open_v        (kv_open_v),
      .kv_open_slot     (kv_open_slot),
      .kv_open_ctx      (kv_open_ctx),
      .kv_open_mask     (kv_open_mask),
      .kblk_valid       (kblk_valid),
      .kblk_ready       (kblk_ready),
      .kblk_ctx         (kblk_ctx),
      .kblk_slot        (kblk_slot),
      .kblk_pos0        (kblk_pos0),
      .kblk_last        (kblk_last),
      .vblk_valid       (vblk_valid),
      .vblk_ready       (vblk_ready),
      .vblk_ctx         (vblk_ctx),
      .vblk_slot        (vblk_slot),
      .vblk_pos0        (vblk_pos0),
      .vblk_last        (vblk_last),
      .kfree_valid      (kfree_valid),
      .vfree_valid      (vfree_valid),
      .qload_valid      (qload_valid),
      .qload_ctx        (qload_ctx),
      .apd_valid        (apd_valid),
      .apd_ready        (apd_ready),
      .apd_addr         (apd_addr),
      .apbuf_free_valid (apbuf_free_valid),
      .append_done_valid(append_done_valid),
      .append_done_job  (append_done_job),
      .perr_valid       (perr_valid),
      .perr_job         (perr_job),
      .walk_idle        (walk_idle)
  );

  bmx_axi #(
      .RD_BURSTS_PER_ID(`BMX_ATT_RD_BURSTS_PER_ID)
  ) u_axi (
      .clk           (clk),
      .rst_n         (rst_n),
      .m_axi_arid    (m_axi_arid),
      .m_axi_araddr  (m_axi_araddr),
      .m_axi_arlen   (m_axi_arlen),
      .m_axi_arsize  (m_axi_arsize),
      .m_axi_arburst (m_axi_arburst),
      .m_axi_arcache (m_axi_arcache),
      .m_axi_arprot  (m_axi_arprot),
      .m_axi_arvalid (m_axi_arvalid),
      .m_axi_arready (m_axi_arready),
      .m_axi_rid     (m_axi_rid),
      .m_axi_rdata   (m_axi_rdata),
      .m_axi_rresp   (m_axi_rresp),
      .m_axi_rlast   (m_axi_rlast),
      .m_axi_rvalid  (m_axi_rvalid),
      .m_axi_rready  (m_axi_rready),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_awcache (m_axi_awcache),
      .m_axi_awprot  (m_axi_awprot),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (m_axi_awready),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (m_axi_wready),
      .m_axi_bid     (m_axi_bid),
      .m_axi_bresp   (m_axi_bresp),
      .m_axi_bvalid  (m_axi_bvalid),
      .m_axi_bready  (m_axi_bready),
      .rq_valid      (rq_valid),
      .rq_ready      (rq_ready),
      .rq_addr       (rq_addr),
      .rq_bytes      (rq_bytes),
      .rq_job        (rq_job),
      .rq_dest       (rq_dest),
      .rq_dest_addr  (rq_dest_addr),
      .rq_pitch      ({`BMX_PITCH_W{1'b0}}),
      .rq_wrap_bank  ({`BMX_HALF_BANK_W{1'b0}}),
      .dq_valid      (dq_valid),
      .dq_ready      (dq_ready),
      .dq_addr       (dq_addr),
      .dq_bytes      (dq_bytes),
      .dq_dest_addr  (dq_dest_addr),
      .rw_valid      (rw_valid),
      .rw_dest       (rw_dest),
      .rw_addr       (rw_addr),
      .rw_job        (rw_job),
      .rw_data       (rw_data),
      .rdone_valid   (rdone_valid),
      .rdone_dest    (rdone_dest),
      .rdone_addr    (rdone_addr),
      .rdone_job     (rdone_job),
      .rdone_resp    (rdone_resp),
      .rerr_valid    (rerr_valid),
      .rerr_dest     (rerr_dest),
      .rerr_job      (rerr_job),
      .rerr_resp     (rerr_resp),
      .wq_valid      (wq_valid),
      .wq_ready      (wq_ready),
      .wq_addr       (wq_addr),
      .wq_len        (wq_len),
      .wq_job        (wq_job),
      .wq_drop       (wq_drop),
      .wd_valid      (wd_valid),
      .wd_ready      (wd_ready),
      .wd_data       (wd_data),
      .wd_strb       (wd_strb),
      .wr_pending    (wr_pending),
      .wdone_valid   (wdone_valid),
      .wdone_job     (wdone_job),
      .wdone_resp    (wdone_resp),
      .rec_valid     (rec_valid),
      .rec_ready     (rec_ready),
      .rec_addr      (rec_addr),
      .rec_data      (rec_data),
      .rec_done_valid(rec_done_valid),
      .rec_done_resp (rec_done_resp),
      .poison        (poison),
      .axi_idle      (axi_idle)
  );

  bmx_att_kv u_kv (
      .clk          (clk),
      .rst_n        (rst_n),
      .ctx_valid    (ctx_valid),
      .ctx_ctx      (ctx_ctx),
      .ctx_desc     (ctx_desc),
      .flush        (flush),
      .rw_valid     (rw_valid),
      .rw_dest      (rw_dest),
      .rw_addr      (rw_addr),
      .rw_data      (rw_data),
      .kv_open_valid(kv_open_valid),
      .kv_open_v    (kv_open_v),
      .kv_open_slot (kv_open_slot),
      .kv_open_ctx  (kv_open_ctx),
      .kv_open_mask (kv_open_mask),
      .krd_valid    (krd_valid),
      .krd_slot     (krd_slot),
      .krd_pos      (krd_pos),
      .krd_chunk    (krd_chunk),
      .krd_sig      (krd_sig),
      .krd_exp      (krd_exp),
      .krd_class    (krd_class),
      .krd_zero     (krd_zero),
      .krd_sign     (krd_sign),
      .vrd_valid    (vrd_valid),
      .vrd_slot     (vrd_slot),
      .vrd_pos      (vrd_pos),
      .vrd_chunk    (vrd_chunk),
      .vrd_sig      (vrd_sig),
      .vrd_exp      (vrd_exp),
      .vrd_class    (vrd_class),
      .kv_idle      (kv_idle)
  );

  bmx_att_qk u_qk (
      .clk        (clk),
      .rst_n      (rst_n),
      .ctx_valid  (ctx_valid),
      .ctx_ctx    (ctx_ctx),
      .ctx_job    (ctx_job),
      .ctx_desc   (ctx_desc),
      .poison     (poison),
      .flush      (flush),
      .rw_valid   (rw_valid),
      .rw_dest    (rw_dest),
      .rw_addr    (rw_addr),
      .rw_data    (rw_data),
      .qload_valid(qload_valid),
      .qload_ctx  (qload_ctx),
      .kblk_valid (kblk_valid),
      .kblk_ready (kblk_ready),
      .kblk_ctx   (kblk_ctx),
      .kblk_slot  (kblk_slot),
      .kblk_pos0  (kblk_pos0),
      .kblk_last  (kblk_last),
      .kfree_valid(kfree_valid),
      .krd_valid  (krd_valid),
      .krd_slot   (krd_slot),
      .krd_pos    (krd_pos),
      .krd_chunk  (krd_chunk),
      .krd_sig    (krd_sig),
      .krd_exp    (krd_exp),
      .krd_class  (krd_class),
      .krd_zero   (krd_zero),
      .krd_sign   (krd_sign),
      .sc_valid   (sc_valid),
      .sc_ready   (sc_ready),
      .sc_ctx     (sc_ctx),
      .sc_pass    (sc_pass),
      .sc_pos     (sc_pos),
      .sc_score   (sc_score),
      .sc_class   (sc_class),
      .sc_visible (sc_visible),
      .sc_job_last(sc_job_last),
      .qk_idle    (qk_idle)
  );

  bmx_att_softmax u_softmax (
      .clk         (clk),
      .rst_n       (rst_n),
      .ctx_valid   (ctx_valid),
      .ctx_ctx     (ctx_ctx),
      .ctx_job     (ctx_job),
      .ctx_desc    (ctx_desc),
      .poison      (poison),
      .flush       (flush),
      .sc_valid    (sc_valid),
      .sc_ready    (sc_ready),
      .sc_ctx      (sc_ctx),
      .sc_pass     (sc_pass),
      .sc_pos      (sc_pos),
      .sc_score    (sc_score),
      .sc_class    (sc_class),
      .sc_visible  (sc_visible),
      .sc_job_last (sc_job_last),
      .p_valid     (p_valid),
      .p_ready     (p_ready),
      .p_ctx       (p_ctx),
      .p_pass      (p_pass),
      .p_value     (p_value),
      .p_corr      (p_corr),
      .p_active    (p_active),
      .p_first     (p_first),
      .p_visible   (p_visible),
      .p_zero      (p_zero),
      .p_job_last  (p_job_last),
      .st_valid    (st_valid),
      .st_ready    (st_ready),
      .st_ctx      (st_ctx),
      .st_m        (st_m),
      .st_l        (st_l),
      .st_seen     (st_seen),
      .st_nan      (st_nan),
      .softmax_idle(softmax_idle)
  );

  bmx_att_pv u_pv (
      .clk          (clk),
      .rst_n        (rst_n),
      .ctx_valid    (ctx_valid),
      .ctx_ctx      (ctx_ctx),
      .ctx_job      (ctx_job),
      .ctx_desc     (ctx_desc),
      .poison       (poison),
      .flush        (flush),
      .vblk_valid   (vblk_valid),
      .vblk_ready   (vblk_ready),
      .vblk_ctx     (vblk_ctx),
      .vblk_slot    (vblk_slot),
      .vblk_pos0    (vblk_pos0),
      .vblk_last    (vblk_last),
      .vfree_valid  (vfree_valid),
      .vrd_valid    (vrd_valid),
      .vrd_slot     (vrd_slot),
      .vrd_pos      (vrd_pos),
      .vrd_chunk    (vrd_chunk),
      .vrd_sig      (vrd_sig),
      .vrd_exp      (vrd_exp),
      .vrd_class    (vrd_class),
      .p_valid      (p_valid),
      .p_ready      (p_ready),
      .p_ctx        (p_ctx),
      .p_pass       (p_pass),
      .p_value      (p_value),
      .p_corr       (p_corr),
      .p_active     (p_active),
      .p_first      (p_first),
      .p_visible    (p_visible),
      .p_zero       (p_zero),
      .p_job_last   (p_job_last),
      .accdone_valid(accdone_valid),
      .accdone_ready(accdone_ready),
      .accdone_ctx  (accdone_ctx),
      .acc_rd_valid (acc_rd_valid),
      .acc_rd_ctx   (acc_rd_ctx),
      .acc_rd_addr  (acc_rd_addr),
      .acc_rd_pair  (acc_rd_pair),
      .acc_rd_data  (acc_rd_data),
      .pv_idle      (pv_idle)
  );

  bmx_att_out u_out (
      .clk              (clk),
      .rst_n            (rst_n),
      .ctx_valid        (ctx_valid),
      .ctx_ctx          (ctx_ctx),
      .ctx_job          (ctx_job),
      .ctx_desc         (ctx_desc),
      .poison           (poison),
      .flush            (flush),
      .write_open       (write_open),
      .accdone_valid    (accdone_valid),
      .accdone_ready    (accdone_ready),
      .accdone_ctx      (accdone_ctx),
      .st_valid         (st_valid),
      .st_ready         (st_ready),
      .st_ctx           (st_ctx),
      .st_m             (st_m),
      .st_l             (st_l),
      .st_seen          (st_seen),
      .st_nan           (st_nan),
      .acc_rd_valid     (acc_rd_valid),
      .acc_rd_ctx       (acc_rd_ctx),
      .acc_rd_addr      (acc_rd_addr),
      .acc_rd_pair      (acc_rd_pair),
      .acc_rd_data      (acc_rd_data),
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
      .wdone_job        (wdone_job),
      .wdone_resp       (wdone_resp),
      .werr_valid       (werr_valid),
      .werr_job         (werr_job),
      .werr_code        (werr_code),
      .werr_resp        (werr_resp),
      .odone_valid      (odone_valid),
      .odone_job        (odone_job),
      .ctx_free_valid   (ctx_free_valid),
      .ctx_free_ctx     (ctx_free_ctx),
      .out_idle         (out_idle)
  );

endmodule
