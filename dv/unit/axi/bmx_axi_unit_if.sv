`include "bmx_defs.vh"

interface bmx_axi_unit_if (
    input logic clk
);
  logic                        rst_n;

  logic [       `BMX_ID_W-1:0] m_axi_arid;
  logic [     `BMX_ADDR_W-1:0] m_axi_araddr;
  logic [      `BMX_LEN_W-1:0] m_axi_arlen;
  logic [`BMX_AXI_SIZE_W-1:0] m_axi_arsize;
  logic [`BMX_AXI_BURST_W-1:0] m_axi_arburst;
  logic [`BMX_AXI_CACHE_W-1:0] m_axi_arcache;
  logic [`BMX_AXI_PROT_W-1:0] m_axi_arprot;
  logic                        m_axi_arvalid;
  logic                        m_axi_arready;
  logic [       `BMX_ID_W-1:0] m_axi_rid;
  logic [     `BMX_DATA_W-1:0] m_axi_rdata;
  logic [`BMX_RESP_W-1:0] m_axi_rresp;
  logic                        m_axi_rlast;
  logic                        m_axi_rvalid;
  logic                        m_axi_rready;
  logic [       `BMX_ID_W-1:0] m_axi_awid;
  logic [     `BMX_ADDR_W-1:0] m_axi_awaddr;
  logic [      `BMX_LEN_W-1:0] m_axi_awlen;
  logic [`BMX_AXI_SIZE_W-1:0] m_axi_awsize;
  logic [`BMX_AXI_BURST_W-1:0] m_axi_awburst;
  logic [`BMX_AXI_CACHE_W-1:0] m_axi_awcache;
  logic [`BMX_AXI_PROT_W-1:0] m_axi_awprot;
  logic                        m_axi_awvalid;
  logic                        m_axi_awready;
  logic [     `BMX_DATA_W-1:0] m_axi_wdata;
  logic [     `BMX_STRB_W-1:0] m_axi_wstrb;
  logic                        m_axi_wlast;
  logic                        m_axi_wvalid;
  logic                        m_axi_wready;
  logic [       `BMX_ID_W-1:0] m_axi_bid;
  logic [`BMX_RESP_W-1:0] m_axi_bresp;
  logic                        m_axi_bvalid;
  logic                        m_axi_bready;

  logic                        rq_valid;
  logic                        rq_ready;
  logic [     `BMX_ADDR_W-1:0] rq_addr;
  logic [`BMX_BYTES_W-1:0] rq_bytes;
  logic [      `BMX_JOB_W-1:0] rq_job;
  logic [     `BMX_DEST_W-1:0] rq_dest;
  logic [`BMX_DEST_ADDR_W-1:0] rq_dest_addr;
  logic [`BMX_PITCH_W-1:0] rq_pitch;
  logic [`BMX_HALF_BANK_W-1:0] rq_wrap_bank;
  logic                        dq_valid;
  logic                        dq_ready;
  logic [     `BMX_ADDR_W-1:0] dq_addr;
  logic [`BMX_BYTES_W-1:0] dq_bytes;
  logic [`BMX_DEST_ADDR_W-1:0] dq_dest_addr;

  logic                        rw_valid;
  logic [     `BMX_DEST_W-1:0] rw_dest;
  logic [`BMX_DEST_ADDR_W-1:0] rw_addr;
  logic [      `BMX_JOB_W-1:0] rw_job;
  logic [     `BMX_DATA_W-1:0] rw_data;
  logic                        rdone_valid;
  logic [     `BMX_DEST_W-1:0] rdone_dest;
  logic [`BMX_DEST_ADDR_W-1:0] rdone_addr;
  logic [      `BMX_JOB_W-1:0] rdone_job;
  logic [`BMX_RESP_W-1:0] rdone_resp;
  logic                        rerr_valid;
  logic [     `BMX_DEST_W-1:0] rerr_dest;
  logic [      `BMX_JOB_W-1:0] rerr_job;
  logic [`BMX_RESP_W-1:0] rerr_resp;

  logic                        wq_valid;
  logic                        wq_ready;
  logic [     `BMX_ADDR_W-1:0] wq_addr;
  logic [`BMX_BURST_LEN_W-1:0] wq_len;
  logic [      `BMX_JOB_W-1:0] wq_job;
  logic                        wq_drop;
  logic                        wd_valid;
  logic                        wd_ready;
  logic [     `BMX_DATA_W-1:0] wd_data;
  logic [     `BMX_STRB_W-1:0] wd_strb;
  logic [       `BMX_JOBS-1:0] wr_pending;
  logic                        wdone_valid;
  logic [      `BMX_JOB_W-1:0] wdone_job;
  logic [`BMX_RESP_W-1:0] wdone_resp;
  logic                        rec_valid;
  logic                        rec_ready;
  logic [     `BMX_ADDR_W-1:0] rec_addr;
  logic [     `BMX_DATA_W-1:0] rec_data;
  logic                        rec_done_valid;
  logic [`BMX_RESP_W-1:0] rec_done_resp;

  logic [       `BMX_JOBS-1:0] poison;
  logic                        axi_idle;
endinterface
