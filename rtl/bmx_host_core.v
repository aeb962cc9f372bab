`include "bmx_defs.vh"

module bmx_host_core #(
    parameter DESC_W = `BMX_DESC_W,
    parameter DESC_BYTES = `BMX_DESC_BYTES,
    parameter RING_LO = 6,
    parameter [`BMX_REG_DATA_W-1:0] ID_VALUE = `BMX_ID_VALUE
) (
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
    output wire [      DESC_W-1:0] job_desc,
    output wire [`BMX_INDEX_W-1:0] job_index,
    input  wire                    done_valid,
    output wire                    done_ready,
    input  wire [  `BMX_ERR_W-1:0] done_code,
    input  wire [ `BMX_RESP_W-1:0] done_resp,
    output wire                    rec_ok,
    output wire                    job_abort,
    input  wire                    seq_idle,
    input  wire                    seq_error,
    input  wire                    axi_idle,

    // validation
    output wire                  clear,
    output wire                  check_start,
    output wire [    DESC_W-1:0] check_desc,
    output wire                  check_read_error,
    input  wire                  check_idle,
    input  wire                  check_done,
    input  wire [`BMX_ERR_W-1:0] check_code
);

  // configuration and status
  wire                         enable;
  wire                         resume;
  wire                         ring_reset;
  wire [`BMX_ADDR_W-1:RING_LO] ring_base;
  wire [     `BMX_INDEX_W-1:0] ring_mask;
  wire [     `BMX_INDEX_W-1:0] ring_tail;
  wire [      `BMX_ADDR_W-1:5] comp_base;
  wire                         busy;
  wire                         halted;
  wire [       `BMX_ERR_W-1:0] halt_code;
  wire [     `BMX_INDEX_W-1:0] ring_head;
  wire [     `BMX_INDEX_W-1:0] error_index;
  wire [      `BMX_RESP_W-1:0] error_resp;
  wire [  `BMX_REG_DATA_W-1:0] job_count;
  wire                         irq_done_set;
  wire                         irq_error_set;

  // fetch control
  wire                         fetch_enable;
  wire                         hand_enable;
  wire [     `BMX_INDEX_W-1:0] clear_index;
  wire                         fetch_idle;
  wire                         reads_pending;
  wire                         hand_error;
  wire [       `BMX_ERR_W-1:0] hand_code;
  wire [      `BMX_RESP_W-1:0] hand_resp;
  wire [     `BMX_INDEX_W-1:0] hand_index;

  bmx_host_regs #(
      .RING_LO (RING_LO),
      .ID_VALUE(ID_VALUE)
  ) u_regs (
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
      .enable        (enable),
      .resume        (resume),
      .ring_reset    (ring_reset),
      .ring_base     (ring_base),
      .ring_mask     (ring_mask),
      .ring_tail     (ring_tail),
      .comp_base     (comp_base),
      .busy          (busy),
      .halted        (halted),
      .halt_code     (halt_code),
      .ring_head     (ring_head),
      .error_index   (error_index),
      .error_resp    (error_resp),
      .job_count     (job_count),
      .irq_done_set  (irq_done_set),
      .irq_error_set (irq_error_set)
  );

  bmx_host_fetch #(
      .DESC_W    (DESC_W),
      .DESC_BYTES(DESC_BYTES),
      .RING_LO   (RING_LO)
  ) u_fetch (
      .clk             (clk),
      .rst_n           (rst_n),
      .fetch_enable    (fetch_enable),
      .seq_error       (seq_error),
      .hand_enable     (hand_enable),
      .clear           (clear),
      .clear_index     (clear_index),
      .ring_reset      (ring_reset),
      .ring_base       (ring_base),
      .ring_mask       (ring_mask),
      .ring_tail       (ring_tail),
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
      .check_start     (check_start),
      .check_desc      (check_desc),
      .check_read_error(check_read_error),
      .check_idle      (check_idle),
      .check_done      (check_done),
      .check_code      (check_code),
      .job_valid       (job_valid),
      .job_ready       (job_ready),
      .job_desc        (job_desc),
      .job_index       (job_index),
      .hand_error      (hand_error),
      .hand_code       (hand_code),
      .hand_resp       (hand_resp),
      .hand_index      (hand_index),
      .reads_pending   (reads_pending),
      .fetch_idle      (fetch_idle)
  );

  bmx_host_comp u_comp (
      .clk           (clk),
      .rst_n         (rst_n),
      .enable        (enable),
      .resume        (resume),
      .ring_reset    (ring_reset),
      .ring_mask     (ring_mask),
      .comp_base     (comp_base),
      .busy          (busy),
      .halted        (halted),
      .halt_code     (halt_code),
      .ring_head     (ring_head),
      .error_index   (error_index),
      .error_resp    (error_resp),
      .job_count     (job_count),
      .irq_done_set  (irq_done_set),
      .irq_error_set (irq_error_set),
      .fetch_enable  (fetch_enable),
      .hand_enable   (hand_enable),
      .clear         (clear),
      .clear_index   (clear_index),
      .fetch_idle    (fetch_idle),
      .reads_pending (reads_pending),
      .hand_error    (hand_error),
      .hand_code     (hand_code),
      .hand_resp     (hand_resp),
      .hand_index    (hand_index),
      .job_valid     (job_valid),
      .job_ready     (job_ready),
      .done_valid    (done_valid),
      .done_ready    (done_ready),
      .done_code     (done_code),
      .done_resp     (done_resp),
      .rec_ok        (rec_ok),
      .job_abort     (job_abort),
      .seq_idle      (seq_idle),
      .axi_idle      (axi_idle),
      .rec_valid     (rec_valid),
      .rec_ready     (rec_ready),
      .rec_addr      (rec_addr),
      .rec_data      (rec_data),
      .rec_done_valid(rec_done_valid),
      .rec_done_resp (rec_done_resp)
  );

endmodule
