class test_error_queue_drain extends test_base;
  function new(env e, string name);
    super.new(e, name);
  endfunction

  virtual function void configure();
    e.memory.read_latency  = 200;
    e.memory.read_jitter   = 0;
    e.memory.write_latency = 50;
    e.memory.reorder       = 0;
  endfunction

  function job make(int unsigned m, int unsigned n, int unsigned k);
    job j;
    j = e.builder.create(m, n, k, IN_INT8, OUT_INT32);
    e.builder.place(j);
    return j;
  endfunction

  // the second job fails on its first A read while the first job computes,
  // and the first job's record response is held 400 cycles. the host goes
  // on fetching the queue while the sequencer drains, and every job it
  // offers meanwhile is discarded and runs once after the resume.
  virtual task body();
    job jobs[$];
    job target;
    longint unsigned addr;
    e.setup_ring(5);
    jobs.push_back(make(32, 32, 64));
    for (int i = 0; i < 27; i++) jobs.push_back(make(32, 32, 32));
    target = jobs[1];
    addr   = target.a_base;
    e.memory.add_error(addr, addr, 0, 2'b10);
    target.expected_code = 8'h11;
    e.memory.add_delay(e.comp_base, e.comp_base + 31, 1, 400);
    e.submit(jobs);
    e.wait_done();
    if (e.errors_seen != 1) tb_error($sformatf("%0d error records, expected 1", e.errors_seen));
    if (e.memory.error_hits == 0) tb_error("the injected error was never hit");
    e.memory.clear_errors();
  endtask
endclass
