class test_reset_first_cycle extends test_base;
  localparam bit [11:0] Unmapped = 12'h0F0;

  function new(env e, string name);
    super.new(e, name);
  endfunction

  virtual function void configure();
    e.memory.read_latency   = 30;
    e.memory.write_latency  = 30;
    e.memory.ready_in_reset = 1;
  endfunction

  // any handshake on either port while rst_n is low
  function void check_quiet(string when);
    if ((e.sys.awvalid && e.sys.awready) || (e.sys.wvalid && e.sys.wready) ||
        (e.sys.arvalid && e.sys.arready) || e.sys.bvalid || e.sys.rvalid)
      tb_error($sformatf("register port transfer %s at cycle %0d", when, e.sys.cycle));
    if ((e.axi.arvalid && e.axi.arready) || (e.axi.awvalid && e.axi.awready) ||
        (e.axi.wvalid && e.axi.wready) || (e.axi.rvalid && e.axi.rready) ||
        (e.axi.bvalid && e.axi.bready))
      tb_error($sformatf("memory port transfer %s at cycle %0d", when, e.sys.cycle));
  endfunction

  // a register write and a read of one offset are offered through the
  // last reset cycles and stay offered into the first cycle after reset
  task reset_with_requests(bit [11:0] offset, bit [31:0] data, int cycles);
    longint first_cycle;
    longint aw_cycle;
    longint w_cycle;
    longint ar_cycle;
    longint write_cycle;
    bit [31:0] read_data;
    bit [31:0] reset_value;
    bit [1:0] bresp;
    bit [1:0] rresp;
    bit write_done;
    bit read_done;
    int waited;
    bit rready_first;

    e.sys.rst_n <= 0;
    e.host.idle();
    @(posedge e.sys.clk);
    e.sys.awaddr  <= offset;
    e.sys.awvalid <= 1;
    e.sys.wdata   <= data;
    e.sys.wstrb   <= 4'hF;
    e.sys.wvalid  <= 1;
    e.sys.bready  <= 1;
    e.sys.araddr  <= offset;
    e.sys.arvalid <= 1;
    e.sys.rready  <= 1;
    repeat (cycles) begin
      @(posedge e.sys.clk);
      check_quiet("during reset");
    end
    e.sys.rst_n <= 1;
    if (e.ring_regions.size() > 0) e.descriptors_discarded = 1;
    e.head = 0;
    e.tail = 0;
    e.job_count = 0;
    e.board.last_record_done = -1;

    // the first edge with rst_n high
    @(posedge e.sys.clk);
    first_cycle  = e.sys.cycle;
    rready_first = e.axi.rready;
    if (e.axi.arvalid || e.axi.awvalid || e.axi.wvalid)
      tb_error("memory request offered in the first cycle after reset");
    if (!e.axi.arready || !e.axi.awready || !e.axi.wready)
      tb_error("memory model readies not held high through reset");
    aw_cycle = -1;
    w_cycle = -1;
    ar_cycle = -1;
    write_done = 0;
    read_done = 0;
    waited = 0;
    forever begin
      if (e.sys.awvalid && e.sys.awready && aw_cycle < 0) begin
        aw_cycle = e.sys.cycle;
        e.sys.awvalid <= 0;
      end
      if (e.sys.wvalid && e.sys.wready && w_cycle < 0) begin
        w_cycle = e.sys.cycle;
        e.sys.wvalid <= 0;
      end
      if (e.sys.arvalid && e.sys.arready && ar_cycle < 0) begin
        ar_cycle = e.sys.cycle;
        e.sys.arvalid <= 0;
      end
      if (e.sys.bvalid && e.sys.bready && !write_done) begin
        write_done = 1;
        bresp = e.sys.bresp;
        e.sys.bready <= 0;
      end
      if (e.sys.rvalid && e.sys.rready && !read_done) begin
        read_done = 1;
        read_data = e.sys.rdata;
        rresp = e.sys.rresp;
        e.sys.rready <= 0;
      end
      // rready may still hold its reset value at the first edge
      if (waited == 1 && e.axi.rready !== 1'b1)
        tb_error("rready low in the first cycle after the edge that ends reset");
      if (write_done && read_done && waited >= 1) break;
      if (++waited > 100) begin
        tb_error("register write or read offered at reset release never completed");
        e.host.idle();
        return;
      end
      @(posedge e.sys.clk);
    end
    tb_info($sformatf(
            "after reset: AW taken at edge %0d, W at %0d, AR at %0d, rready %b at edge 0",
            aw_cycle - first_cycle,
            w_cycle - first_cycle,
            ar_cycle - first_cycle,
            rready_first
            ));
    if (bresp != 0 || rresp != 0)
      tb_error($sformatf("first-cycle accesses answered %0d and %0d", bresp, rresp));

    // the read sees the reset value unless it was taken after the write
    write_cycle = aw_cycle > w_cycle ? aw_cycle : w_cycle;
    reset_value = 0;
    if (offset == Unmapped || ar_cycle <= write_cycle) begin
      if (read_data != reset_value)
        tb_error($sformatf(
                 "read of %h at reset release gave %h, expected %h", offset, read_data, reset_value
                 ));
    end else if (read_data != data)
      tb_error($sformatf("read of %h after the write gave %h, expected %h", offset, read_data, data
               ));
    e.expect_reg(offset, offset == Unmapped ? 0 : data);
  endtask

  // a register write and read are offered from inside reset into its
  // first cycle, three times, with traffic in flight before each reset
  virtual task body();
    job jobs[$];
    bit [11:0] offsets[3] = '{REG_IRQ_ENABLE, Unmapped, REG_RING_SIZE};
    bit [31:0] values[3] = '{32'h3, 32'h1234_5678, 32'h4};
    foreach (offsets[round]) begin
      e.setup_ring(3);
      jobs.delete();
      for (int i = 0; i < 3; i++) jobs.push_back(e.builder.create_placed(64, 64, 64));
      e.submit(jobs);
      repeat (100 + $urandom_range(1500)) @(posedge e.sys.clk);
      foreach (jobs[i]) e.board.expect_c(jobs[i], 0);
      e.board.allow_bytes(e.comp_base, 32 * e.ring_entries);
      reset_with_requests(offsets[round], values[round], $urandom_range(1, 4));
      e.pending.delete();
      e.write_reg(REG_IRQ_ENABLE, 0);
      e.write_reg(REG_RING_SIZE, 0);
      repeat (100) @(posedge e.sys.clk);
      if (e.memory.outstanding() != 0) tb_error("AXI traffic after reset with the engine disabled");
    end

    // the engine works normally afterwards
    e.setup_ring(3);
    jobs.delete();
    for (int i = 0; i < 3; i++) jobs.push_back(e.builder.create_placed(40, 48, 72));
    e.submit(jobs);
    e.wait_done();
  endtask
endclass
