// a register write and a read offered from inside reset into its first
// cycle, with traffic in flight before each reset, and a job handed over
// at once afterwards
class att_test_reset_first_cycle extends att_test_base;
  localparam bit [11:0] Unmapped = 12'h0F0;

  function new(att_env e, string name);
    super.new(e, name);
  endfunction

  virtual function void configure();
    super.configure();
    e.memory.ready_in_reset = 1;
    e.memory.arready_stall_percent = 0;
  endfunction

  function void check_quiet();
    if ((e.sys.awvalid && e.sys.awready) || (e.sys.wvalid && e.sys.wready) ||
        (e.sys.arvalid && e.sys.arready) || e.sys.bvalid || e.sys.rvalid)
      tb_error($sformatf("register port transfer during reset at cycle %0d", e.sys.cycle));
    if ((e.axi.arvalid && e.axi.arready) || (e.axi.awvalid && e.axi.awready) ||
        (e.axi.wvalid && e.axi.wready) || (e.axi.rvalid && e.axi.rready) ||
        (e.axi.bvalid && e.axi.bready))
      tb_error($sformatf("memory port transfer during reset at cycle %0d", e.sys.cycle));
  endfunction

  task reset_with_requests(bit [11:0] offset, bit [31:0] data, int cycles);
    longint first_cycle;
    longint write_cycle;
    longint read_cycle;
    bit [31:0] read_data;
    bit [1:0] bresp;
    bit [1:0] rresp;
    bit address_done;
    bit data_done;
    bit write_done;
    bit read_done;
    int waited;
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
      check_quiet();
    end
    e.sys.rst_n <= 1;
    e.descriptors_discarded = 1;
    e.head = 0;
    e.tail = 0;
    e.job_count = 0;
    e.board.last_record_done = -1;
    e.board.last_append_done = -1;

    @(posedge e.sys.clk);
    first_cycle = e.sys.cycle;
    if (e.axi.arvalid || e.axi.awvalid || e.axi.wvalid)
      tb_error("memory request offered in the first cycle after reset");
    if (!e.axi.arready || !e.axi.awready || !e.axi.wready)
      tb_error("memory model readies not held high through reset");
    address_done = 0;
    data_done = 0;
    write_done = 0;
    read_done = 0;
    write_cycle = -1;
    read_cycle = -1;
    waited = 0;
    forever begin
      if (e.sys.awvalid && e.sys.awready && !address_done) begin
        address_done = 1;
        e.sys.awvalid <= 0;
        if (e.sys.cycle > write_cycle) write_cycle = e.sys.cycle;
      end
      if (e.sys.wvalid && e.sys.wready && !data_done) begin
        data_done = 1;
        e.sys.wvalid <= 0;
        if (e.sys.cycle > write_cycle) write_cycle = e.sys.cycle;
      end
      if (e.sys.arvalid && e.sys.arready && read_cycle < 0) begin
        read_cycle = e.sys.cycle;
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
            "after reset: write taken at edge %0d, read at edge %0d",
            write_cycle - first_cycle,
            read_cycle - first_cycle
            ));
    if (bresp != 0 || rresp != 0)
      tb_error($sformatf("first-cycle accesses answered %0d and %0d", bresp, rresp));
    if (offset == Unmapped || read_cycle <= write_cycle) begin
      if (read_data != 0)
        tb_error($sformatf("read of %h at reset release gave %h, expected 0", offset, read_data));
    end else if (read_data != data)
      tb_error($sformatf("read of %h after the write gave %h, expected %h", offset, read_data, data
               ));
    e.expect_reg(offset, offset == Unmapped ? 0 : data);
  endtask

  virtual task body();
    att_job jobs[$];
    bit [11:0] offsets[3] = '{REG_IRQ_ENABLE, Unmapped, REG_RING_SIZE};
    bit [31:0] values[3] = '{32'h3, 32'h1234_5678, 32'h4};
    foreach (offsets[round]) begin
      longint first_read;
      e.setup_ring(3);
      jobs.delete();
      for (int i = 0; i < 3; i++) jobs.push_back(random_job(100, 0));
      e.submit(jobs);
      repeat (100 + $urandom_range(1500)) @(posedge e.sys.clk);
      foreach (jobs[i]) e.board.expect_job(jobs[i], 0);
      e.board.allow_bytes(e.comp_base, 32 * e.ring_entries);
      reset_with_requests(offsets[round], values[round], $urandom_range(1, 4));
      e.pending.delete();
      e.write_reg(REG_IRQ_ENABLE, 0);
      e.write_reg(REG_RING_SIZE, 0);
      repeat (100) @(posedge e.sys.clk);
      if (e.memory.outstanding() != 0) tb_error("AXI traffic after reset with the engine disabled");
    end

    e.setup_ring(3);
    jobs.delete();
    for (int i = 0; i < 3; i++) jobs.push_back(random_job(60, 0));
    e.submit(jobs);
    e.wait_done();
  endtask
endclass
