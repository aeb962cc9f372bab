class test_utilization extends test_base;
  bit [2:0] in_format;
  bit [2:0] out_format;
  bit transpose_b;
  int stall_percent;
  int target;
  bit vectors;
  int write_latency;
  int unsigned m;
  int unsigned n;
  int unsigned k;
  int unsigned count;

  function new(env e, string name, bit [2:0] in_format, bit [2:0] out_format, bit transpose_b,
               int stall_percent, int target, bit vectors = 0, int write_latency = 50,
               int unsigned m = 512, int unsigned n = 512, int unsigned k = 1024,
               int unsigned count = 1);
    super.new(e, name);
    this.in_format = in_format;
    this.out_format = out_format;
    this.transpose_b = transpose_b;
    this.stall_percent = stall_percent;
    this.target = target;
    this.vectors = vectors;
    this.write_latency = write_latency;
    this.m = m;
    this.n = n;
    this.k = k;
    this.count = count;
  endfunction

  virtual function void configure();
    e.memory.read_latency  = 200;
    e.memory.read_jitter   = 0;
    e.memory.write_latency = write_latency;
    e.memory.count_reads   = 0;
    e.memory.set_ready_stall(stall_percent);
    watchdog_limit = 4_000_000;
  endfunction

  // count jobs of one shape queued at once, from the RING_TAIL write to the
  // last completion, optionally with column scale and bias
  virtual task body();
    job jobs[$];
    job j;
    longint cycles;
    real utilization;
    e.setup_ring(count < 4 ? 2 : $clog2(count + 1));
    for (int i = 0; i < count; i++) begin
      j = e.builder.create(m, n, k, in_format, out_format);
      j.transpose_b = transpose_b;
      j.column_scale = vectors;
      j.bias = vectors;
      e.builder.place(j);
      jobs.push_back(j);
    end
    e.submit(jobs);
    e.wait_done(4_000_000);
    cycles = e.irq_cycle - e.doorbell_cycle;
    utilization = 100.0 * count * real'(m) * real'(n) * real'(k) / (1024.0 * cycles);
    $display("CYCLES %0d", cycles);
    $display("UTILIZATION %0.1f", utilization);
    if (utilization < target)
      tb_error($sformatf("utilization %0.1f%%, target %0d%%", utilization, target));
  endtask
endclass
