`timescale 1ns / 1ps
`include "bmx_defs.vh"

module bmx_axi_gate_tb;

  localparam CONTROL_W = 15 + `BMX_JOBS;

  wire clk;
  wire rst_n;

  wire m_axi_arvalid;
  wire m_axi_rready;
  wire m_axi_awvalid;
  wire m_axi_wvalid;
  wire m_axi_bready;
  wire rq_ready;
  wire dq_ready;
  wire rw_valid;
  wire rdone_valid;
  wire wq_ready;
  wire wd_ready;
  wire [`BMX_JOBS-1:0] wr_pending;
  wire wdone_valid;
  wire rec_ready;
  wire rec_done_valid;
  wire axi_idle;

  // data inputs stay unknown, handshakes and flags are idle
  bmx_axi dut (
      .clk(clk),
      .rst_n(rst_n),
      .m_axi_arid(),
      .m_axi_araddr(),
      .m_axi_arlen(),
      .m_axi_arsize(),
      .m_axi_arburst(),
      .m_axi_arcache(),
      .m_axi_arprot(),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(1'b1),
      .m_axi_rid({`BMX_ID_W{1'bx}}),
      .m_axi_rdata({`BMX_DATA_W{1'bx}}),
      .m_axi_rresp({`BMX_RESP_W{1'bx}}),
      .m_axi_rlast(1'bx),
      .m_axi_rvalid(1'b0),
      .m_axi_rready(m_axi_rready),
      .m_axi_awid(),
      .m_axi_awaddr(),
      .m_axi_awlen(),
      .m_axi_awsize(),
      .m_axi_awburst(),
      .m_axi_awcache(),
      .m_axi_awprot(),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(1'b1),
      .m_axi_wdata(),
      .m_axi_wstrb(),
      .m_axi_wlast(),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(1'b1),
      .m_axi_bid({`BMX_ID_W{1'bx}}),
      .m_axi_bresp({`BMX_RESP_W{1'bx}}),
      .m_axi_bvalid(1'b0),
      .m_axi_bready(m_axi_bready),
      .rq_valid(1'b0),
      .rq_ready(rq_ready),
      .rq_addr({`BMX_ADDR_W{1'bx}}),
      .rq_bytes({`BMX_BYTES_W{1'bx}}),
      .rq_job({`BMX_JOB_W{1'bx}}),
      .rq_dest({`BMX_DEST_W{1'bx}}),
      .rq_dest_addr({`BMX_DEST_ADDR_W{1'bx}}),
      .rq_pitch({`BMX_PITCH_W{1'bx}}),
      .rq_wrap_bank({`BMX_HALF_BANK_W{1'bx}}),
      .dq_valid(1'b0),
      .dq_ready(dq_ready),
      .dq_addr({`BMX_ADDR_W{1'bx}}),
      .dq_bytes({`BMX_BYTES_W{1'bx}}),
      .dq_dest_addr({`BMX_DEST_ADDR_W{1'bx}}),
      .rw_valid(rw_valid),
      .rw_dest(),
      .rw_addr(),
      .rw_job(),
      .rw_data(),
      .rdone_valid(rdone_valid),
      .rdone_dest(),
      .rdone_addr(),
      .rdone_job(),
      .rdone_resp(),
      .rerr_valid(),
      .rerr_dest(),
      .rerr_job(),
      .rerr_resp(),
      .wq_valid(1'b0),
      .wq_ready(wq_ready),
      .wq_addr({`BMX_ADDR_W{1'bx}}),
      .wq_len({`BMX_BURST_LEN_W{1'bx}}),
      .wq_job({`BMX_JOB_W{1'bx}}),
      .wq_drop(1'bx),
      .wd_valid(1'b0),
      .wd_ready(wd_ready),
      .wd_data({`BMX_DATA_W{1'bx}}),
      .wd_strb({`BMX_STRB_W{1'bx}}),
      .wr_pending(wr_pending),
      .wdone_valid(wdone_valid),
      .wdone_job(),
      .wdone_resp(),
      .rec_valid(1'b0),
      .rec_ready(rec_ready),
      .rec_addr({`BMX_ADDR_W{1'bx}}),
      .rec_data({`BMX_DATA_W{1'bx}}),
      .rec_done_valid(rec_done_valid),
      .rec_done_resp(),
      .poison({`BMX_JOBS{1'b0}}),
      .axi_idle(axi_idle)
  );

  bmx_gate_reset #(
      .WIDTH(CONTROL_W),
      .RESET_LOW_W(5),
      .NAMES("m_axi_arvalid m_axi_rready m_axi_awvalid m_axi_wvalid m_axi_bready rq_ready dq_ready rw_valid rdone_valid wq_ready wd_ready wr_pending wdone_valid rec_ready rec_done_valid axi_idle")
  ) u_reset (
      .clk(clk),
      .rst_n(rst_n),
      .control({
        m_axi_arvalid,
        m_axi_rready,
        m_axi_awvalid,
        m_axi_wvalid,
        m_axi_bready,
        rq_ready,
        dq_ready,
        rw_valid,
        rdone_valid,
        wq_ready,
        wd_ready,
        wr_pending,
        wdone_valid,
        rec_ready,
        rec_done_valid,
        axi_idle
      })
  );

endmodule
