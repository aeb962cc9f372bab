`include "bmx_defs.vh"

module bmx_top (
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

  localparam ROWS = `BMX_ROWS;
  localparam COLS = `BMX_COLS;

  // job hand-over and completion
  wire                        job_valid;
  wire                        job_ready;
  wire [     `BMX_DESC_W-1:0] job_desc;
  wire [    `BMX_INDEX_W-1:0] job_index;
  wire                        done_valid;
  wire                        done_ready;
  wire [      `BMX_ERR_W-1:0] done_code;
  wire [     `BMX_RESP_W-1:0] done_resp;
  wire                        rec_ok;
  wire                        job_abort;
  wire                        seq_idle;
  wire                        seq_error;

  // job context
  wire                        ctx_valid;
  wire [      `BMX_JOB_W-1:0] ctx_job;
  wire [     `BMX_DESC_W-1:0] ctx_desc;
  wire [       `BMX_JOBS-1:0] poison;
  wire                        flush;

  // unit idle
  wire                        agen_idle;
  wire                        axi_idle;
  wire                        spad_idle;
  wire                        racc_idle;
  wire                        epi_idle;

  // loads
  wire                        ld_valid;
  wire                        ld_ready;
  wire [      `BMX_JOB_W-1:0] ld_job;
  wire [     `BMX_KIND_W-1:0] ld_kind;
  wire                        ld_half;
  wire [ `BMX_TILE_IDX_W-1:0] ld_tm0;
  wire [ `BMX_TILE_IDX_W-1:0] ld_tn0;
  wire [    `BMX_BLOCK_W-1:0] ld_bm;
  wire [    `BMX_BLOCK_W-1:0] ld_bn;
  wire [      `BMX_DIM_W-1:0] ld_k0;
  wire [       `BMX_KP_W-1:0] ld_kv;
  wire [    `BMX_PITCH_W-1:0] ld_pitch;
  wire [    `BMX_BANK_AW-1:0] ld_base;
  wire                        ld_issued;
  wire                        ld_issued_half;
  wire [     `BMX_KIND_W-1:0] ld_issued_kind;
  wire [    `BMX_ISSUE_W-1:0] ld_issued_count;

  // stores
  wire                        st_valid;
  wire                        st_ready;
  wire [      `BMX_JOB_W-1:0] st_job;
  wire [ `BMX_TILE_IDX_W-1:0] st_tm;
  wire [ `BMX_TILE_IDX_W-1:0] st_tn0;
  wire [    `BMX_BLOCK_W-1:0] st_bn;
  wire                        st_first;
  wire                        st_done;
  wire [      `BMX_JOB_W-1:0] st_done_job;
  wire                        seg_valid;
  wire                        seg_ready;
  wire [      `BMX_JOB_W-1:0] seg_job;
  wire [     `BMX_ADDR_W-1:0] seg_addr;
  wire [    `BMX_BYTES_W-1:0] seg_bytes;
  wire [      `BMX_ROW_W-1:0] seg_row;
  wire                        seg_last;
  wire                        seg_vector;
  wire                        cin_free_valid;
  wire [`BMX_ROW_BEATS_W-1:0] cin_free_words;
  wire                        vec_idle;

  // read requests
  wire                        rq_valid;
  wire                        rq_ready;
  wire [     `BMX_ADDR_W-1:0] rq_addr;
  wire [    `BMX_BYTES_W-1:0] rq_bytes;
  wire [      `BMX_JOB_W-1:0] rq_job;
  wire [     `BMX_DEST_W-1:0] rq_dest;
  wire [`BMX_DEST_ADDR_W-1:0] rq_dest_addr;
  wire [    `BMX_PITCH_W-1:0] rq_pitch;
  wire [`BMX_HALF_BANK_W-1:0] rq_wrap_bank;
  wire                        dq_valid;
  wire                        dq_ready;
  wire [     `BMX_ADDR_W-1:0] dq_addr;
  wire [    `BMX_BYTES_W-1:0] dq_bytes;
  wire [`BMX_DEST_ADDR_W-1:0] dq_dest_addr;

  // read data
  wire                        rw_valid;
  wire [     `BMX_DEST_W-1:0] rw_dest;
  wire [`BMX_DEST_ADDR_W-1:0] rw_addr;
  // the word's tag belongs to the read data bus, though no unit needs it
  /* verilator lint_off UNUSEDSIGNAL */
  wire [      `BMX_JOB_W-1:0] rw_job;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [     `BMX_DATA_W-1:0] rw_data;
  wire                        rdone_valid;
  wire [     `BMX_DEST_W-1:0] rdone_dest;
  wire [`BMX_DEST_ADDR_W-1:0] rdone_addr;
  /* verilator lint_off UNUSEDSIGNAL */  // completions are matched by destination and address
  wire [      `BMX_JOB_W-1:0] rdone_job;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [     `BMX_RESP_W-1:0] rdone_resp;
  wire                        rerr_valid;
  wire [     `BMX_DEST_W-1:0] rerr_dest;
  wire [      `BMX_JOB_W-1:0] rerr_job;
  wire [     `BMX_RESP_W-1:0] rerr_resp;

  // writes
  wire                        wq_valid;
  wire                        wq_ready;
  wire [     `BMX_ADDR_W-1:0] wq_addr;
  wire [`BMX_BURST_LEN_W-1:0] wq_len;
  wire [      `BMX_JOB_W-1:0] wq_job;
  wire                        wd_valid;
  wire                        wd_ready;
  wire [     `BMX_DATA_W-1:0] wd_data;
  wire [     `BMX_STRB_W-1:0] wd_strb;
  wire                        wq_drop;
  wire [       `BMX_JOBS-1:0] wr_pending;
  wire                        wdone_valid;
  wire [      `BMX_JOB_W-1:0] wdone_job;
  wire [     `BMX_RESP_W-1:0] wdone_resp;
  wire                        rec_valid;
  wire                        rec_ready;
  wire [     `BMX_ADDR_W-1:0] rec_addr;
  wire [     `BMX_DATA_W-1:0] rec_data;
  wire                        rec_done_valid;
  wire [     `BMX_RESP_W-1:0] rec_done_resp;

  // compute
  wire                        cmp_valid;
  wire                        cmp_ready;
  wire [      `BMX_JOB_W-1:0] cmp_job;
  wire                        cmp_half;
  wire [     `BMX_TILE_W-1:0] cmp_ti;
  wire [     `BMX_TILE_W-1:0] cmp_tj;
  wire [   `BMX_GROUPS_W-1:0] cmp_groups;
  wire [    `BMX_VALID_W-1:0] cmp_kv_last;
  wire [    `BMX_VALID_W-1:0] cmp_mv;
  wire [    `BMX_VALID_W-1:0] cmp_nv;
  wire [     `BMX_SLOT_W-1:0] cmp_slot;
  wire                        cmp_first;
  wire                        cmp_last;
  wire                        cmp_release;
  wire [    `BMX_PITCH_W-1:0] cmp_a_pitch;
  wire [    `BMX_PITCH_W-1:0] cmp_b_pitch;
  wire [    `BMX_BANK_AW-1:0] cmp_b_base;
  wire                        half_free;
  wire                        half_free_id;

  // array streams
  wire [          ROWS*8-1:0] arr_a_code;
  wire [          COLS*8-1:0] arr_b_code;
  wire [          ROWS*2-1:0] arr_a_fmt;
  wire [            ROWS-1:0] arr_a_last;
  wire [            ROWS-1:0] row_valid;
  wire [ROWS*`BMX_GSUM_W-1:0] row_sum;
  wire [            ROWS-1:0] row_nan;
  wire [            ROWS-1:0] row_pinf;
  wire [            ROWS-1:0] row_ninf;

  // group control
  wire                        grp_valid;
  wire [      `BMX_JOB_W-1:0] grp_job;
  wire [     `BMX_SLOT_W-1:0] grp_slot;
  wire                        grp_first;
  wire                        grp_last;
  wire [  `BMX_GRP_FMT_W-1:0] grp_fmt;
  wire [          ROWS*8-1:0] grp_ascale;
  wire [    `BMX_SCALE_W-1:0] grp_bscale;

  // drain
  wire                        dr_valid;
  wire                        dr_ready;
  wire [      `BMX_JOB_W-1:0] dr_job;
  wire [     `BMX_SLOT_W-1:0] dr_slot0;
  wire [    `BMX_BLOCK_W-1:0] dr_bn;
  wire [    `BMX_VALID_W-1:0] dr_mv;
  wire                        dr_done;
  wire                        ep_valid;
  wire                        ep_ready;
  wire [      `BMX_JOB_W-1:0] ep_job;
  wire [      `BMX_ROW_W-1:0] ep_row;
  wire [     `BMX_ACC_AW-1:0] ep_word;
  wire                        ep_fp;
  wire [     `BMX_DATA_W-1:0] ep_data;
  wire                        ep_last;

  bmx_host u_host (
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

  bmx_seq u_seq (
      .clk            (clk),
      .rst_n          (rst_n),
      .job_valid      (job_valid),
      .job_ready      (job_ready),
      .job_desc       (job_desc),
      .job_index      (job_index),
      .done_valid     (done_valid),
      .done_ready     (done_ready),
      .done_code      (done_code),
      .done_resp      (done_resp),
      .rec_ok         (rec_ok),
      .job_abort      (job_abort),
      .seq_idle       (seq_idle),
      .seq_error      (seq_error),
      .ctx_valid      (ctx_valid),
      .ctx_job        (ctx_job),
      .ctx_desc       (ctx_desc),
      .poison         (poison),
      .flush          (flush),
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
      .rerr_valid     (rerr_valid),
      .rerr_dest      (rerr_dest),
      .rerr_job       (rerr_job),
      .rerr_resp      (rerr_resp),
      .cmp_valid      (cmp_valid),
      .cmp_ready      (cmp_ready),
      .cmp_job        (cmp_job),
      .cmp_half       (cmp_half),
      .cmp_ti         (cmp_ti),
      .cmp_tj         (cmp_tj),
      .cmp_groups     (cmp_groups),
      .cmp_kv_last    (cmp_kv_last),
      .cmp_mv         (cmp_mv),
      .cmp_nv         (cmp_nv),
      .cmp_slot       (cmp_slot),
      .cmp_first      (cmp_first),
      .cmp_last       (cmp_last),
      .cmp_release    (cmp_release),
      .cmp_a_pitch    (cmp_a_pitch),
      .cmp_b_pitch    (cmp_b_pitch),
      .cmp_b_base     (cmp_b_base),
      .half_free      (half_free),
      .half_free_id   (half_free_id),
      .dr_valid       (dr_valid),
      .dr_ready       (dr_ready),
      .dr_job         (dr_job),
      .dr_slot0       (dr_slot0),
      .dr_bn          (dr_bn),
      .dr_mv          (dr_mv),
      .dr_done        (dr_done),
      .st_valid       (st_valid),
      .st_ready       (st_ready),
      .st_job         (st_job),
      .st_tm          (st_tm),
      .st_tn0         (st_tn0),
      .st_bn          (st_bn),
      .st_first       (st_first),
      .st_done        (st_done),
      .st_done_job    (st_done_job),
      .wr_pending     (wr_pending),
      .wdone_valid    (wdone_valid),
      .wdone_job      (wdone_job),
      .wdone_resp     (wdone_resp),
      .agen_idle      (agen_idle),
      .axi_idle       (axi_idle),
      .spad_idle      (spad_idle),
      .racc_idle      (racc_idle),
      .epi_idle       (epi_idle)
  );

  bmx_agen u_agen (
      .clk            (clk),
      .rst_n          (rst_n),
      .ctx_valid      (ctx_valid),
      .ctx_job        (ctx_job),
      .ctx_desc       (ctx_desc),
      .poison         (poison),
      .flush          (flush),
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
      .st_valid       (st_valid),
      .st_ready       (st_ready),
      .st_job         (st_job),
      .st_tm          (st_tm),
      .st_tn0         (st_tn0),
      .st_bn          (st_bn),
      .st_first       (st_first),
      .rq_valid       (rq_valid),
      .rq_ready       (rq_ready),
      .rq_addr        (rq_addr),
      .rq_bytes       (rq_bytes),
      .rq_job         (rq_job),
      .rq_dest        (rq_dest),
      .rq_dest_addr   (rq_dest_addr),
      .rq_pitch       (rq_pitch),
      .rq_wrap_bank   (rq_wrap_bank),
      .seg_valid      (seg_valid),
      .seg_ready      (seg_ready),
      .seg_job        (seg_job),
      .seg_addr       (seg_addr),
      .seg_bytes      (seg_bytes),
      .seg_row        (seg_row),
      .seg_last       (seg_last),
      .seg_vector     (seg_vector),
      .cin_free_valid (cin_free_valid),
      .cin_free_words (cin_free_words),
      .vec_idle       (vec_idle),
      .agen_idle      (agen_idle)
  );

  bmx_axi u_axi (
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
      .rq_pitch      (rq_pitch),
      .rq_wrap_bank  (rq_wrap_bank),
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

  bmx_spad u_spad (
      .clk         (clk),
      .rst_n       (rst_n),
      .ctx_valid   (ctx_valid),
      .ctx_job     (ctx_job),
      .ctx_desc    (ctx_desc),
      .poison      (poison),
      .flush       (flush),
      .rw_valid    (rw_valid),
      .rw_dest     (rw_dest),
      .rw_addr     (rw_addr),
      .rw_data     (rw_data),
      .cmp_valid   (cmp_valid),
      .cmp_ready   (cmp_ready),
      .cmp_job     (cmp_job),
      .cmp_half    (cmp_half),
      .cmp_ti      (cmp_ti),
      .cmp_tj      (cmp_tj),
      .cmp_groups  (cmp_groups),
      .cmp_kv_last (cmp_kv_last),
      .cmp_mv      (cmp_mv),
      .cmp_nv      (cmp_nv),
      .cmp_slot    (cmp_slot),
      .cmp_first   (cmp_first),
      .cmp_last    (cmp_last),
      .cmp_release (cmp_release),
      .cmp_a_pitch (cmp_a_pitch),
      .cmp_b_pitch (cmp_b_pitch),
      .cmp_b_base  (cmp_b_base),
      .half_free   (half_free),
      .half_free_id(half_free_id),
      .arr_a_code  (arr_a_code),
      .arr_b_code  (arr_b_code),
      .arr_a_fmt   (arr_a_fmt),
      .arr_a_last  (arr_a_last),
      .grp_valid   (grp_valid),
      .grp_job     (grp_job),
      .grp_slot    (grp_slot),
      .grp_first   (grp_first),
      .grp_last    (grp_last),
      .grp_fmt     (grp_fmt),
      .grp_ascale  (grp_ascale),
      .grp_bscale  (grp_bscale),
      .spad_idle   (spad_idle)
  );

  bmx_array #(
      .ROWS(ROWS),
      .COLS(COLS)
  ) u_array (
      .clk       (clk),
      .rst_n     (rst_n),
      .arr_a_code(arr_a_code),
      .arr_b_code(arr_b_code),
      .arr_a_fmt (arr_a_fmt),
      .arr_a_last(arr_a_last),
      .row_valid (row_valid),
      .row_sum   (row_sum),
      .row_nan   (row_nan),
      .row_pinf  (row_pinf),
      .row_ninf  (row_ninf)
  );

  bmx_racc #(
      .ROWS(ROWS)
  ) u_racc (
      .clk       (clk),
      .rst_n     (rst_n),
      .poison    (poison),
      .flush     (flush),
      .row_valid (row_valid),
      .row_sum   (row_sum),
      .row_nan   (row_nan),
      .row_pinf  (row_pinf),
      .row_ninf  (row_ninf),
      .grp_valid (grp_valid),
      .grp_job   (grp_job),
      .grp_slot  (grp_slot),
      .grp_first (grp_first),
      .grp_last  (grp_last),
      .grp_fmt   (grp_fmt),
      .grp_ascale(grp_ascale),
      .grp_bscale(grp_bscale),
      .dr_valid  (dr_valid),
      .dr_ready  (dr_ready),
      .dr_job    (dr_job),
      .dr_slot0  (dr_slot0),
      .dr_bn     (dr_bn),
      .dr_mv     (dr_mv),
      .dr_done   (dr_done),
      .ep_valid  (ep_valid),
      .ep_ready  (ep_ready),
      .ep_job    (ep_job),
      .ep_row    (ep_row),
      .ep_word   (ep_word),
      .ep_fp     (ep_fp),
      .ep_data   (ep_data),
      .ep_last   (ep_last),
      .racc_idle (racc_idle)
  );

  bmx_epi u_epi (
      .clk           (clk),
      .rst_n         (rst_n),
      .ctx_valid     (ctx_valid),
      .ctx_job       (ctx_job),
      .ctx_desc      (ctx_desc),
      .poison        (poison),
      .flush         (flush),
      .ep_valid      (ep_valid),
      .ep_ready      (ep_ready),
      .ep_job        (ep_job),
      .ep_row        (ep_row),
      .ep_word       (ep_word),
      .ep_fp         (ep_fp),
      .ep_data       (ep_data),
      .ep_last       (ep_last),
      .seg_valid     (seg_valid),
      .seg_ready     (seg_ready),
      .seg_job       (seg_job),
      .seg_addr      (seg_addr),
      .seg_bytes     (seg_bytes),
      .seg_row       (seg_row),
      .seg_last      (seg_last),
      .seg_vector    (seg_vector),
      .cin_free_valid(cin_free_valid),
      .cin_free_words(cin_free_words),
      .vec_idle      (vec_idle),
      .rw_valid      (rw_valid),
      .rw_dest       (rw_dest),
      .rw_addr       (rw_addr),
      .rw_data       (rw_data),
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
      .st_done       (st_done),
      .st_done_job   (st_done_job),
      .epi_idle      (epi_idle)
  );

endmodule
