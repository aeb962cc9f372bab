`include "bmx_defs.vh"

module bmx_host (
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

    output wire irq,

    // descriptor reads
    output wire                        dq_valid,
    input  wire                        dq_ready,
    output wire [     `BMX_ADDR_W-1:0] dq_addr,
    output wire [    `BMX_BYTES_W-1:0] dq_bytes,
    output wire [`BMX_DEST_ADDR_W-1:0] dq_dest_addr,

    // read data
    input wire                        rw_valid,
    input wire [     `BMX_DEST_W-1:0] rw_dest,
    input wire [`BMX_DEST_ADDR_W-1:0] rw_addr,
    input wire [     `BMX_DATA_W-1:0] rw_data,
    input wire                        rdone_valid,
    input wire [     `BMX_DEST_W-1:0] rdone_dest,
    input wire [`BMX_DEST_ADDR_W-1:0] rdone_addr,
    input wire [     `BMX_RESP_W-1:0] rdone_resp,
    input wire                        rerr_valid,
    input wire [     `BMX_DEST_W-1:0] rerr_dest,

    // completion records
    output wire                   rec_valid,
    input  wire                   rec_ready,
    output wire [`BMX_ADDR_W-1:0] rec_addr,
    output wire [`BMX_DATA_W-1:0] rec_data,
    input  wire                   rec_done_valid,
    input  wire [`BMX_RESP_W-1:0] rec_done_resp,

    // sequencer
    output wire                    job_valid,
    input  wire                    job_ready,
    output wire [ `BMX_DESC_W-1:0] job_desc,
    output wire [`BMX_INDEX_W-1:0] job_index,
    input  wire                    done_valid,
    output wire                    done_ready,
    input  wire [  `BMX_ERR_W-1:0] done_code,
    input  wire [ `BMX_RESP_W-1:0] done_resp,
    output wire                    rec_ok,
    output wire                    job_abort,
    input  wire                    seq_idle,
    input  wire                    seq_error,
    input  wire                    axi_idle
);

  // validation
  wire                   clear;
  wire                   check_start;
  wire [`BMX_DESC_W-1:0] check_desc;
  wire                   check_read_error;
  wire                   check_idle;
  wire                   check_done;
  wire [ `BMX_ERR_W-1:0] check_code;

  bmx_host_core u_core (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_axil_awaddr   (s_axil_awaddr),
      .s_axil_awvalid  (s_axil_awvalid),
      .s_axil_awready  (s_axil_awready),
      .s_axil_wdata    (s_axil_wdata),
      .s_axil_wstrb    (s_axil_wstrb),
      .s_axil_wvalid   (s_axil_wvalid),
      .s_axil_wready   (s_axil_wready),
      .s_axil_bresp    (s_axil_bresp),
      .s_axil_bvalid   (s_axil_bvalid),
      .s_axil_bready   (s_axil_bready),
      .s_axil_araddr   (s_axil_araddr),
      .s_axil_arvalid  (s_axil_arvalid),
      .s_axil_arready  (s_axil_arready),
      .s_axil_rdata    (s_axil_rdata),
      .s_axil_rresp    (s_axil_rresp),
      .s_axil_rvalid   (s_axil_rvalid),
      .s_axil_rready   (s_axil_rready),
      .irq             (irq),
      .dq_valid        (dq_valid),
      .dq_ready        (dq_ready),
      .dq_addr         (dq_addr),
      .dq_bytes        (dq_bytes),
      .dq_dest_addr    (dq_dest_addr),
      .rw_valid        (rw_valid),
      .rw_dest         (rw_dest),
      .rw_addr         (rw_addr),
      .rw_data         (rw_data),
      .rdone_valid     (rdone_valid),
      .rdone_dest      (rdone_dest),
      .rdone_addr      (rdone_addr),
      .rdone_resp      (rdone_resp),
      .rerr_valid      (rerr_valid),
      .rerr_dest       (rerr_dest),
      .rec_valid       (rec_valid),
      .rec_ready       (rec_ready),
      .rec_addr        (rec_addr),
      .rec_data        (rec_data),
      .rec_done_valid  (rec_done_valid),
      .rec_done_resp   (rec_done_resp),
      .job_valid       (job_valid),
      .job_ready       (job_ready),
      .job_desc        (job_desc),
      .job_index       (job_index),
      .done_valid      (done_valid),
      .done_ready      (done_ready),
      .done_code       (done_code),
      .done_resp       (done_resp),
      .rec_ok          (rec_ok),
      .job_abort       (job_abort),
      .seq_idle        (seq_idle),
      .seq_error       (seq_error),
      .axi_idle        (axi_idle),
      .clear           (clear),
      .check_start     (check_start),
      .check_desc      (check_desc),
      .check_read_error(check_read_error),
      .check_idle      (check_idle),
      .check_done      (check_done),
      .check_code      (check_code)
  );

  bmx_host_check u_check (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .start     (check_start),
      .desc      (check_desc),
      .read_error(check_read_error),
      .idle      (check_idle),
      .done      (check_done),
      .code      (check_code)
  );

endmodule
