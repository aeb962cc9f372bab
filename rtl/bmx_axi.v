`include "bmx_defs.vh"

module bmx_axi #(
    parameter RD_BURSTS_PER_ID = `BMX_RD_BURSTS_PER_ID
) (
    input wire clk,
    input wire rst_n,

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
    /* verilator lint_off UNUSEDSIGNAL */  // every write uses id 0
    input  wire [       `BMX_ID_W-1:0] m_axi_bid,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [     `BMX_RESP_W-1:0] m_axi_bresp,
    input  wire                        m_axi_bvalid,
    output wire                        m_axi_bready,

    // read requests
    input  wire                        rq_valid,
    output wire                        rq_ready,
    input  wire [     `BMX_ADDR_W-1:0] rq_addr,
    input  wire [    `BMX_BYTES_W-1:0] rq_bytes,
    input  wire [      `BMX_JOB_W-1:0] rq_job,
    input  wire [     `BMX_DEST_W-1:0] rq_dest,
    input  wire [`BMX_DEST_ADDR_W-1:0] rq_dest_addr,
    input  wire [    `BMX_PITCH_W-1:0] rq_pitch,
    input  wire [`BMX_HALF_BANK_W-1:0] rq_wrap_bank,
    input  wire                        dq_valid,
    output wire                        dq_ready,
    input  wire [     `BMX_ADDR_W-1:0] dq_addr,
    input  wire [    `BMX_BYTES_W-1:0] dq_bytes,
    input  wire [`BMX_DEST_ADDR_W-1:0] dq_dest_addr,

    // read data
    output wire                        rw_valid,
    output wire [     `BMX_DEST_W-1:0] rw_dest,
    output wire [`BMX_DEST_ADDR_W-1:0] rw_addr,
    output wire [      `BMX_JOB_W-1:0] rw_job,
    output wire [     `BMX_DATA_W-1:0] rw_data,
    output wire                        rdone_valid,
    output wire [     `BMX_DEST_W-1:0] rdone_dest,
    output wire [`BMX_DEST_ADDR_W-1:0] rdone_addr,
    output wire [      `BMX_JOB_W-1:0] rdone_job,
    output wire [     `BMX_RESP_W-1:0] rdone_resp,
    output wire                        rerr_valid,
    output wire [     `BMX_DEST_W-1:0] rerr_dest,
    output wire [      `BMX_JOB_W-1:0] rerr_job,
    output wire [     `BMX_RESP_W-1:0] rerr_resp,

    // writes
    input  wire                        wq_valid,
    output wire                        wq_ready,
    input  wire [     `BMX_ADDR_W-1:0] wq_addr,
    input  wire [`BMX_BURST_LEN_W-1:0] wq_len,
    input  wire [      `BMX_JOB_W-1:0] wq_job,
    input  wire                        wq_drop,
    input  wire                        wd_valid,
    output wire                        wd_ready,
    input  wire [     `BMX_DATA_W-1:0] wd_data,
    input  wire [     `BMX_STRB_W-1:0] wd_strb,
    output wire [       `BMX_JOBS-1:0] wr_pending,
    output wire                        wdone_valid,
    output wire [      `BMX_JOB_W-1:0] wdone_job,
    output wire [     `BMX_RESP_W-1:0] wdone_resp,
    input  wire                        rec_valid,
    output wire                        rec_ready,
    input  wire [     `BMX_ADDR_W-1:0] rec_addr,
    input  wire [     `BMX_DATA_W-1:0] rec_data,
    output wire                        rec_done_valid,
    output wire [     `BMX_RESP_W-1:0] rec_done_resp,

    input  wire [`BMX_JOBS-1:0] poison,
    output wire                 axi_idle
);

  localparam IDS = `BMX_RD_IDS;

  // poison through a register, because it fans out to every read ID and
  // slot. A request that meets it one cycle late is truncated like any other,
  // and a write burst that meets it at the header queue head is dropped.
  reg [`BMX_JOBS-1:0] poison_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      poison_reg <= {`BMX_JOBS{1'b0}};
    end else begin
      poison_reg <= poison;
    end
  end

  wire                            ctx_push;
  wire [           `BMX_ID_W-1:0] ctx_id;
  wire [  `BMX_BEAT_OFFSET_W-1:0] ctx_offset;
  wire [    `BMX_REQ_BEATS_W-1:0] ctx_beats;
  wire                            ctx_tail;
  wire [          `BMX_JOB_W-1:0] ctx_job;
  wire [         `BMX_DEST_W-1:0] ctx_dest;
  wire [    `BMX_DEST_ADDR_W-1:0] ctx_dest_addr;
  wire [        `BMX_PITCH_W-1:0] ctx_pitch;
  wire [    `BMX_HALF_BANK_W-1:0] ctx_wrap_bank;
  wire [                 IDS-1:0] trunc;
  wire [IDS*`BMX_REQ_BEATS_W-1:0] trunc_beats;
  wire [                 IDS-1:0] trunc_busy;
  wire                            burst_done;
  wire [           `BMX_ID_W-1:0] burst_done_id;
  wire                            issue_idle;
  wire                            data_idle;
  wire                            write_idle;

  bmx_axi_rd_issue #(
      .RD_BURSTS_PER_ID(RD_BURSTS_PER_ID)
  ) u_rd_issue (
      .clk          (clk),
      .rst_n        (rst_n),
      .rq_valid     (rq_valid),
      .rq_ready     (rq_ready),
      .rq_addr      (rq_addr),
      .rq_bytes     (rq_bytes),
      .rq_job       (rq_job),
      .rq_dest      (rq_dest),
      .rq_dest_addr (rq_dest_addr),
      .rq_pitch     (rq_pitch),
      .rq_wrap_bank (rq_wrap_bank),
      .dq_valid     (dq_valid),
      .dq_ready     (dq_ready),
      .dq_addr      (dq_addr),
      .dq_bytes     (dq_bytes),
      .dq_dest_addr (dq_dest_addr),
      .poison       (poison_reg),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .ctx_push     (ctx_push),
      .ctx_id       (ctx_id),
      .ctx_offset   (ctx_offset),
      .ctx_beats    (ctx_beats),
      .ctx_tail     (ctx_tail),
      .ctx_job      (ctx_job),
      .ctx_dest     (ctx_dest),
      .ctx_dest_addr(ctx_dest_addr),
      .ctx_pitch    (ctx_pitch),
      .ctx_wrap_bank(ctx_wrap_bank),
      .trunc        (trunc),
      .trunc_beats  (trunc_beats),
      .trunc_busy   (trunc_busy),
      .burst_done   (burst_done),
      .burst_done_id(burst_done_id),
      .issue_idle   (issue_idle)
  );

  bmx_axi_rd_data #(
      .RD_BURSTS_PER_ID(RD_BURSTS_PER_ID)
  ) u_rd_data (
      .clk          (clk),
      .rst_n        (rst_n),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .ctx_push     (ctx_push),
      .ctx_id       (ctx_id),
      .ctx_offset   (ctx_offset),
      .ctx_beats    (ctx_beats),
      .ctx_tail     (ctx_tail),
      .ctx_job      (ctx_job),
      .ctx_dest     (ctx_dest),
      .ctx_dest_addr(ctx_dest_addr),
      .ctx_pitch    (ctx_pitch),
      .ctx_wrap_bank(ctx_wrap_bank),
      .trunc        (trunc),
      .trunc_beats  (trunc_beats),
      .trunc_busy   (trunc_busy),
      .burst_done   (burst_done),
      .burst_done_id(burst_done_id),
      .rw_valid     (rw_valid),
      .rw_dest      (rw_dest),
      .rw_addr      (rw_addr),
      .rw_job       (rw_job),
      .rw_data      (rw_data),
      .rdone_valid  (rdone_valid),
      .rdone_dest   (rdone_dest),
      .rdone_addr   (rdone_addr),
      .rdone_job    (rdone_job),
      .rdone_resp   (rdone_resp),
      .rerr_valid   (rerr_valid),
      .rerr_dest    (rerr_dest),
      .rerr_job     (rerr_job),
      .rerr_resp    (rerr_resp),
      .data_idle    (data_idle)
  );

  bmx_axi_wr u_wr (
      .clk           (clk),
      .rst_n         (rst_n),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (m_axi_awready),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (m_axi_wready),
      .m_axi_bresp   (m_axi_bresp),
      .m_axi_bvalid  (m_axi_bvalid),
      .m_axi_bready  (m_axi_bready),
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
      .poison        (poison_reg),
      .write_idle    (write_idle)
  );

  // fixed burst attributes
  assign m_axi_arsize = `BMX_AXI_SIZE_32B;
  assign m_axi_arburst = `BMX_AXI_BURST_INCR;
  assign m_axi_arcache = `BMX_AXI_CACHE_NORMAL;
  assign m_axi_arprot = `BMX_AXI_PROT_DATA;
  assign m_axi_awid = {`BMX_ID_W{1'b0}};
  assign m_axi_awsize = `BMX_AXI_SIZE_32B;
  assign m_axi_awburst = `BMX_AXI_BURST_INCR;
  assign m_axi_awcache = `BMX_AXI_CACHE_NORMAL;
  assign m_axi_awprot = `BMX_AXI_PROT_DATA;

  assign axi_idle = issue_idle && data_idle && write_idle;

endmodule
