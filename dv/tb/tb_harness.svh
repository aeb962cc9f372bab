  logic clk = 0;
  always #1.111 clk = ~clk;

  bmx_axil_if host_if (.clk(clk));
  bmx_axi_if mem_if (.clk(clk));

  // cycle count and watchdog
  initial host_if.cycle = 0;
  always @(posedge clk) begin
    host_if.cycle <= host_if.cycle + 1;
    if (host_if.cycle > watchdog_limit) begin
      $display("ERROR: watchdog expired after %0d cycles", host_if.cycle);
      $fatal(1, "TEST FAILED");
    end
  end

  // idle watchdog, off unless +IDLE_CYCLES is given: no handshake on either
  // port for that many cycles while the test runs is taken as a hang
  longint idle_limit = 0;
  longint last_transfer = 0;
  initial void'($value$plusargs("IDLE_CYCLES=%d", idle_limit));
  always @(posedge clk) begin
    if ((mem_if.arvalid && mem_if.arready) || (mem_if.rvalid && mem_if.rready) ||
        (mem_if.awvalid && mem_if.awready) || (mem_if.wvalid && mem_if.wready) ||
        (mem_if.bvalid && mem_if.bready) || (host_if.awvalid && host_if.awready) ||
        (host_if.arvalid && host_if.arready)) begin
      last_transfer <= host_if.cycle;
    end
    if ((idle_limit != 0) && (host_if.cycle - last_transfer > idle_limit)) begin
      $display("ERROR: no transfer on either port for %0d cycles", idle_limit);
      $fatal(1, "TEST FAILED");
    end
  end

  // the including top names its engine in BMX_TB_DUT, or leaves it undefined
  // for a build of the reference model alone
`ifdef BMX_TB_DUT
  `BMX_TB_DUT dut (
      .clk           (clk),
      .rst_n         (host_if.rst_n),
      .s_axil_awaddr (host_if.awaddr),
      .s_axil_awvalid(host_if.awvalid),
      .s_axil_awready(host_if.awready),
      .s_axil_wdata  (host_if.wdata),
      .s_axil_wstrb  (host_if.wstrb),
      .s_axil_wvalid (host_if.wvalid),
      .s_axil_wready (host_if.wready),
      .s_axil_bresp  (host_if.bresp),
      .s_axil_bvalid (host_if.bvalid),
      .s_axil_bready (host_if.bready),
      .s_axil_araddr (host_if.araddr),
      .s_axil_arvalid(host_if.arvalid),
      .s_axil_arready(host_if.arready),
      .s_axil_rdata  (host_if.rdata),
      .s_axil_rresp  (host_if.rresp),
      .s_axil_rvalid (host_if.rvalid),
      .s_axil_rready (host_if.rready),
      .m_axi_arid    (mem_if.arid),
      .m_axi_araddr  (mem_if.araddr),
      .m_axi_arlen   (mem_if.arlen),
      .m_axi_arsize  (mem_if.arsize),
      .m_axi_arburst (mem_if.arburst),
      .m_axi_arcache (mem_if.arcache),
      .m_axi_arprot  (mem_if.arprot),
      .m_axi_arvalid (mem_if.arvalid),
      .m_axi_arready (mem_if.arready),
      .m_axi_rid     (mem_if.rid),
      .m_axi_rdata   (mem_if.rdata),
      .m_axi_rresp   (mem_if.rresp),
      .m_axi_rlast   (mem_if.rlast),
      .m_axi_rvalid  (mem_if.rvalid),
      .m_axi_rready  (mem_if.rready),
      .m_axi_awid    (mem_if.awid),
      .m_axi_awaddr  (mem_if.awaddr),
      .m_axi_awlen   (mem_if.awlen),
      .m_axi_awsize  (mem_if.awsize),
      .m_axi_awburst (mem_if.awburst),
      .m_axi_awcache (mem_if.awcache),
      .m_axi_awprot  (mem_if.awprot),
      .m_axi_awvalid (mem_if.awvalid),
      .m_axi_awready (mem_if.awready),
      .m_axi_wdata   (mem_if.wdata),
      .m_axi_wstrb   (mem_if.wstrb),
      .m_axi_wlast   (mem_if.wlast),
      .m_axi_wvalid  (mem_if.wvalid),
      .m_axi_wready  (mem_if.wready),
      .m_axi_bid     (mem_if.bid),
      .m_axi_bresp   (mem_if.bresp),
      .m_axi_bvalid  (mem_if.bvalid),
      .m_axi_bready  (mem_if.bready),
      .irq           (host_if.irq)
  );

  // outputs are low once a reset edge has passed and rst_n is still low
  logic reset_seen;
  always @(posedge clk) begin
    if (reset_seen === 1'b0 && host_if.rst_n === 1'b0) begin
      if (mem_if.arvalid || mem_if.awvalid || mem_if.wvalid || mem_if.rready || mem_if.bready)
        tb_error($sformatf(
                 "AXI output high during reset at cycle %0d: arvalid %b awvalid %b wvalid %b rready %b bready %b",
                 host_if.cycle,
                 mem_if.arvalid,
                 mem_if.awvalid,
                 mem_if.wvalid,
                 mem_if.rready,
                 mem_if.bready
                 ));
      if (host_if.awready || host_if.wready || host_if.bvalid || host_if.arready || host_if.rvalid)
        tb_error($sformatf(
                 "register port output high during reset at cycle %0d: awready %b wready %b bvalid %b arready %b rvalid %b",
                 host_if.cycle,
                 host_if.awready,
                 host_if.wready,
                 host_if.bvalid,
                 host_if.arready,
                 host_if.rvalid
                 ));
      if (host_if.irq) tb_error("irq high during reset");
    end
    reset_seen <= host_if.rst_n;
  end
`undef BMX_TB_DUT
`endif
