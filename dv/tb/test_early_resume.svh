class test_early_resume extends test_base;
  function new(env e, string name);
    super.new(e, name);
  endfunction

  virtual function void configure();
    e.memory.read_latency = 250;
    e.memory.read_jitter = 100;
    e.memory.write_latency = 120;
    e.auto_resume = 0;
    e.check_halted = 0;
  endfunction

  // software sees the error record in memory and resumes at once, before
  // the record's response and before the interrupt
  virtual task body();
    job jobs[$];
    job target;
    longint unsigned addr;
    longint unsigned record;
    longint start;
    bit [31:0] status;
    e.setup_ring(3);
    jobs.push_back(e.builder.create_placed(64, 64, 128));
    jobs.push_back(e.builder.create_placed(64, 64, 512));
    jobs.push_back(e.builder.create_placed(96, 64, 256));
    jobs.push_back(e.builder.create_placed(32, 32, 32));
    target = jobs[1];
    addr   = target.b_base + 300 * target.b_stride + 10;
    e.memory.add_error(addr, addr, 0, 2'b11);
    target.expected_code = 8'h11;
    record = e.comp_base + 32 * longint'(e.tail + 1);
    e.submit(jobs);
    start = e.sys.cycle;
    while (e.image.get(
        record + 3
    ) != 8'h80) begin
      @(posedge e.sys.clk);
      if (e.sys.cycle - start > 500_000) begin
        tb_error("error record never written");
        return;
      end
    end
    tb_info($sformatf(
            "record seen at cycle %0d, irq %b, %0d reads and %0d writes outstanding",
            e.sys.cycle,
            e.sys.irq,
            e.memory.reads_outstanding,
            e.memory.writes_outstanding
            ));
    e.write_reg(REG_CTRL, 32'h3);
    e.wait_done();
    if (e.errors_seen != 1) tb_error($sformatf("%0d error records, expected 1", e.errors_seen));
    e.read_reg(REG_STATUS, status);
    if (status[1]) tb_error($sformatf("STATUS %h, still halted after the early resume", status));
  endtask
endclass
