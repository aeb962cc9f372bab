class test_error_record_owed extends test_base;
  bit quiet_seen;
  longint quiet_cycle;
  longint record_done;

  function new(env e, string name);
    super.new(e, name);
  endfunction

  virtual function void configure();
    e.memory.read_latency  = 40;
    e.memory.write_latency = 20;
  endfunction

  // the second job fails while the first job's record waits for a slow
  // response, and the two jobs fetched again after the resume take the C
  // gate (C input) and the fence
  virtual task body();
    job jobs[$];
    job target;
    job fenced;
    longint unsigned addr;
    longint unsigned record;
    e.setup_ring(3);
    jobs.push_back(e.builder.create_placed(32, 32, 32));
    jobs.push_back(e.builder.create_placed(64, 64, 512));
    jobs.push_back(e.builder.create_placed(64, 32, 96, IN_INT8, OUT_INT32, 4'b0010));
    fenced = e.builder.create(32, 64, 64, IN_INT8, OUT_INT32);
    fenced.fence = 1;
    e.builder.place(fenced);
    jobs.push_back(fenced);
    target = jobs[1];
    addr   = target.a_base + 2 * target.a_stride + 7;
    e.memory.add_error(addr, addr, 0, 2'b10);
    target.expected_code = 8'h11;
    record = e.comp_base + 32 * longint'(e.tail);
    e.memory.add_delay(record, record + 31, 1, 800);
    e.submit(jobs);
    fork
      watch_record(record);
    join_none
    e.wait_done();

    if (e.errors_seen != 1) tb_error($sformatf("%0d error records, expected 1", e.errors_seen));
    if (e.memory.error_hits == 0) tb_error("the injected error was never hit");
    // the failure must be drained while the first record is still owed
    if (!quiet_seen)
      tb_error($sformatf(
               "no cycle without reads after the error before the first record's response at %0d",
               record_done
               ));
    else
      tb_info($sformatf(
              "reads drained after the error at cycle %0d, first record's response at %0d",
              quiet_cycle,
              record_done
              ));
  endtask

  // from the record's AW to its response, look for the cycle in which every
  // read has returned after the injected error
  task watch_record(longint unsigned record);
    int entry;
    int scanned;
    entry = -1;
    scanned = 0;
    record_done = -1;
    while (entry < 0) begin
      @(posedge e.sys.clk);
      while (scanned < e.memory.write_log.size()) begin
        if (e.memory.write_log[scanned].addr == record) entry = scanned;
        scanned++;
      end
    end
    while (e.memory.write_log[entry].done_cycle < 0) begin
      if (!quiet_seen && e.memory.error_hits > 0 && e.memory.reads_outstanding == 0) begin
        quiet_seen  = 1;
        quiet_cycle = e.sys.cycle;
      end
      @(posedge e.sys.clk);
    end
    record_done = e.memory.write_log[entry].done_cycle;
  endtask
endclass
