class test_latency extends test_base;
  function new(env e, string name);
    super.new(e, name);
  endfunction

  virtual function void configure();
    e.memory.read_latency = 200;
    e.memory.read_jitter = 0;
    e.memory.write_latency = 50;
    e.memory.reorder = 0;
  endfunction

  // dense 32x32x32, timed from the RING_TAIL write to irq, once at 32-byte
  // aligned bases and once at odd offsets
  virtual task body();
    longint aligned;
    longint unaligned;
    e.setup_ring(2);
    timed_job(0, 0, 0, aligned);
    timed_job(64'h1000_0033, 64'h1100_0032, 64'h1200_000F, unaligned);
    $display("LATENCY aligned %0d unaligned %0d", aligned, unaligned);
    if (unaligned > 900)
      tb_error($sformatf("unaligned latency %0d cycles, target 900", unaligned));
    if (aligned > 900) tb_error($sformatf("aligned latency %0d cycles, target 900", aligned));
  endtask

  // a zero base is left to the builder, which aligns it to 32 bytes
  task timed_job(longint unsigned a_base, longint unsigned b_base, longint unsigned c_base,
                 output longint cycles);
    job jobs[$];
    job j;
    j = e.builder.create(32, 32, 32, IN_INT8, OUT_INT32);
    j.a_base = a_base;
    j.b_base = b_base;
    j.c_base = c_base;
    e.builder.place(j);
    jobs.push_back(j);
    e.submit(jobs);
    e.wait_done();
    cycles = e.irq_cycle - e.doorbell_cycle;
  endtask
endclass
