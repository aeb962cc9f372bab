class test_error_queue_drain extends test_base;
  localparam int unsigned MAX_AHEAD = 8;
  localparam int unsigned HALT_MARGIN = 50;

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

  // cycle of the first write to an address, or -1
  function longint first_write(longint unsigned addr, bit done);
    foreach (e.memory.write_log[i])
      if (e.memory.write_log[i].addr == addr)
        return done ? e.memory.write_log[i].done_cycle : e.memory.write_log[i].accept_cycle;
    return -1;
  endfunction

  // the second job fails on its first A read while the first job computes,
  // and the first job's record response is held 400 cycles. every job
  // offered while the sequencer drains is discarded and runs once after the
  // resume. no descriptor more than eight entries past RING_HEAD may be
  // read, and the halt must follow the first job's record and the error by
  // no more than one read latency and a margin, however long the queue is.
  virtual task body();
    job jobs[$];
    job target;
    longint unsigned addr;
    longint error_cycle;
    longint head_cycle;
    longint halt_cycle;
    longint last;
    int unsigned farthest;
    e.setup_ring(5);
    jobs.push_back(make(32, 32, 64));
    for (int i = 0; i < 27; i++) jobs.push_back(make(32, 32, 32));
    target = jobs[1];
    addr   = target.a_base;
    e.memory.add_error(addr, addr, 0, 2'b10);
    target.expected_code = 8'h11;
    e.memory.add_delay(e.comp_base, e.comp_base + 31, 1, 400);
    e.submit(jobs);
    e.wait_done(2_000_000, 1);
    if (e.errors_seen != 1) tb_error($sformatf("%0d error records, expected 1", e.errors_seen));
    if (e.memory.error_hits == 0) tb_error("the injected error was never hit");

    error_cycle = -1;
    foreach (e.memory.read_log[i])
      if (e.memory.read_log[i].resp != 0 && error_cycle < 0)
        error_cycle = e.memory.read_log[i].done_cycle;
    head_cycle = first_write(e.comp_base, 1);
    halt_cycle = first_write(e.comp_base + 32, 0);
    if (error_cycle < 0 || head_cycle < 0 || halt_cycle < 0)
      tb_error($sformatf("error at %0d, first record response at %0d, error record at %0d",
                         error_cycle, head_cycle, halt_cycle));

    // RING_HEAD is 0 until the first record has its response, then 1
    farthest = 0;
    foreach (e.memory.read_log[i]) begin
      longint unsigned read_addr;
      int unsigned distance;
      read_addr = e.memory.read_log[i].addr;
      if (read_addr < e.ring_base || read_addr >= e.ring_base + 64 * e.ring_entries) continue;
      if (e.memory.read_log[i].accept_cycle > halt_cycle) continue;
      distance = int'((read_addr - e.ring_base) / 64);
      if (e.memory.read_log[i].accept_cycle > head_cycle) distance = distance - 1;
      if (distance > farthest) farthest = distance;
    end
    if (farthest > MAX_AHEAD)
      tb_error($sformatf("descriptor %0d entries past RING_HEAD read before the halt", farthest));

    last = error_cycle > head_cycle ? error_cycle : head_cycle;
    if (halt_cycle - last > e.memory.read_latency + HALT_MARGIN)
      tb_error($sformatf("error record %0d cycles after the error and the first record",
                         halt_cycle - last));
    tb_info($sformatf("farthest descriptor read %0d past RING_HEAD, error record %0d cycles late",
                      farthest, halt_cycle - last));

    e.memory.clear_errors();
    e.write_reg(REG_CTRL, 32'h3);
    e.wait_done();
  endtask
endclass
