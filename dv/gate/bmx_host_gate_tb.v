`timescale 1ns / 1ps
`include "bmx_defs.vh"

module bmx_host_gate_tb;

  localparam CONTROL_W = 12;

  wire clk;
  wire rst_n;

  wire s_axil_awready;
  wire s_axil_wready;
  wire s_axil_bvalid;
  wire s_axil_arready;
  wire s_axil_rvalid;
  wire irq;
  wire dq_valid;
  wire rec_valid;
  wire job_valid;
  wire done_ready;
  wire rec_ok;
  wire job_abort;

  // data inputs stay unknown, handshakes and flags are idle
  bmx_host dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_axil_awaddr({`BMX_REG_ADDR_W{1'bx}}),
      .s_axil_awvalid(1'b0),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata({`BMX_REG_DATA_W{1'bx}}),
      .s_axil_wstrb({`BMX_REG_STRB_W{1'bx}}),
      .s_axil_wvalid(1'b0),
      .s_axil_wready(s_axil_wready),
      .s_axil_bresp(),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(1'b1),
      .s_axil_araddr({`BMX_REG_ADDR_W{1'bx}}),
      .s_axil_arvalid(1'b0),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata(),
      .s_axil_rresp(),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(1'b1),
      .irq(irq),
      .dq_valid(dq_valid),
      .dq_ready(1'b1),
      .dq_addr(),
      .dq_bytes(),
      .dq_dest_addr(),
      .rw_valid(1'b0),
      .rw_dest({`BMX_DEST_W{1'bx}}),
      .rw_addr({`BMX_DEST_ADDR_W{1'bx}}),
      .rw_data({`BMX_DATA_W{1'bx}}),
      .rdone_valid(1'b0),
      .rdone_dest({`BMX_DEST_W{1'bx}}),
      .rdone_addr({`BMX_DEST_ADDR_W{1'bx}}),
      .rdone_resp({`BMX_RESP_W{1'bx}}),
      .rec_valid(rec_valid),
      .rec_ready(1'b1),
      .rec_addr(),
      .rec_data(),
      .rec_done_valid(1'b0),
      .rec_done_resp({`BMX_RESP_W{1'bx}}),
      .job_valid(job_valid),
      .job_ready(1'b1),
      .job_desc(),
      .job_index(),
      .done_valid(1'b0),
      .done_ready(done_ready),
      .done_code({`BMX_ERR_W{1'bx}}),
      .done_resp({`BMX_RESP_W{1'bx}}),
      .rec_ok(rec_ok),
      .job_abort(job_abort),
      .seq_idle(1'b1),
      .seq_error(1'b0),
      .axi_idle(1'b1)
  );

  bmx_gate_reset #(
      .WIDTH(CONTROL_W),
      .RESET_LOW_W(6),
      .NAMES("s_axil_awready s_axil_wready s_axil_bvalid s_axil_arready s_axil_rvalid irq dq_valid rec_valid job_valid done_ready rec_ok job_abort")
  ) u_reset (
      .clk(clk),
      .rst_n(rst_n),
      .control({
        s_axil_awready,
        s_axil_wready,
        s_axil_bvalid,
        s_axil_arready,
        s_axil_rvalid,
        irq,
        dq_valid,
        rec_valid,
        job_valid,
        done_ready,
        rec_ok,
        job_abort
      })
  );

endmodule
