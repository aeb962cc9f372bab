class test_random extends test_base;
  int stall_percent;
  bit allow_transpose;

  function new(env e, string name, int stall_percent, bit allow_transpose);
    super.new(e, name);
    this.stall_percent   = stall_percent;
    this.allow_transpose = allow_transpose;
  endfunction

  virtual function void configure();
    e.memory.set_ready_stall(stall_percent);
    e.memory.read_latency = $urandom_range(10, 120);
    e.memory.read_jitter = $urandom_range(0, 40);
    e.memory.write_latency = $urandom_range(2, 60);
    e.builder.unaligned = $urandom_range(1);
  endfunction

  virtual task body();
    e.setup_ring($urandom_range(2, 4));
    for (int round = 0; round < 3; round++) begin
      job jobs  [$];
      int count;
      count = $urandom_range(1, e.ring_entries - 1);
      for (int i = 0; i < count; i++) jobs.push_back(random_int8_job(80, allow_transpose));
      e.submit(jobs);
      e.wait_done();
    end
  endtask
endclass
