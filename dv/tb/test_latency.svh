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

  // dense 32x32x32, timed from the RING_TAIL write to irq
  virtual task body();
    job jobs[$];
    job j;
    longint cycles;
    e.setup_ring(2);
    j = e.builder.create_placed(32, 32, 32);
    jobs.push_back(j);
    e.submit(jobs);
    e.wait_done();
    cycles = e.irq_cycle - e.doorbell_cycle;
    $display("LATENCY %0d", cycles);
    if (cycles > 900) tb_error($sformatf("latency %0d cycles, target 900", cycles));
  endtask
endclass
