class test_utilization extends test_base;
  bit [2:0] in_format;
  bit [2:0] out_format;
  bit transpose_b;
  int stall_percent;
  int target;
  bit vectors;
  int write_latency;

  function new(env e, string name, bit [2:0] in_format, bit [2:0] out_format, bit transpose_b,
               int stall_percent, int target, bit vectors = 0, int write_latency = 50);
    super.new(e, name);
    this.in_format = in_format;
    this.out_format = out_format;
    this.transpose_b = transpose_b;
    this.stall_percent = stall_percent;
    this.target = target;
    this.vectors = vectors;
    this.write_latency = write_latency;
  endfunction

  virtual function void configure();
    e.memory.read_latency  = 200;
    e.memory.read_jitter   = 0;
    e.memory.write_latency = write_latency;
    e.memory.count_reads   = 0;
    e.memory.set_ready_stall(stall_percent);
    watchdog_limit = 4_000_000;
  endfunction

  // M = N = 512, K = 1024, from the RING_TAIL write to the last completion,
  // optionally with column scale and bias
  virtual task body();
    job jobs[$];
    job j;
    longint cycles;
    real utilization;
    e.setup_ring(2);
    j = e.builder.create(512, 512, 1024, in_format, out_format);
    j.transpose_b = transpose_b;
    j.column_scale = vectors;
    j.bias = vectors;
    e.builder.place(j);
    jobs.push_back(j);
    e.submit(jobs);
    e.wait_done(4_000_000);
    cycles = e.irq_cycle - e.doorbell_cycle;
    utilization = 100.0 * 512.0 * 512.0 * 1024.0 / (1024.0 * cycles);
    $display("CYCLES %0d", cycles);
    $display("UTILIZATION %0.1f", utilization);
    if (utilization < target)
      tb_error($sformatf("utilization %0.1f%%, target %0d%%", utilization, target));
  endtask
endclass
