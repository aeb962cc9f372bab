// the read port's busy share and the cycle count from the RING_TAIL write to
// the last interrupt, with 200-cycle reads and 50-cycle write responses; a
// read beat is a cycle with rvalid and rready high, and the last interrupt is
// the first cycle with irq high from the last record's write response on,
// because the software's W1C may have absorbed its rising edge
class att_test_perf extends att_test_base;
  kv_format_e kv_format;
  bit out_bf16;
  int unsigned heads;
  int unsigned tokens;
  bit causal;
  int unsigned length;
  int unsigned count;
  int stall_percent;
  int target;
  int latency_target;
  bit [1:0] d_code;
  int unsigned heads_in_page;

  function new(att_env e, string name, kv_format_e kv_format, bit out_bf16, int unsigned heads,
               int unsigned tokens, bit causal, int unsigned length, int unsigned count = 1,
               int stall_percent = 0, int target = 0, int latency_target = 0,
               bit [1:0] d_code = 1, int unsigned heads_in_page = 1);
    super.new(e, name);
    this.kv_format = kv_format;
    this.out_bf16 = out_bf16;
    this.heads = heads;
    this.tokens = tokens;
    this.causal = causal;
    this.length = length;
    this.count = count;
    this.stall_percent = stall_percent;
    this.target = target;
    this.latency_target = latency_target;
    this.d_code = d_code;
    this.heads_in_page = heads_in_page;
  endfunction

  virtual function void configure();
    e.memory.read_latency = 200;
    e.memory.read_jitter = 0;
    e.memory.write_latency = 50;
    e.memory.write_jitter = 0;
    e.memory.count_reads = 0;
    e.memory.set_ready_stall(stall_percent);
    watchdog_limit = 8_000_000;
  endfunction

  virtual task body();
    att_job jobs[$];
    att_kv_cache cache;
    longint cycles;
    longint last_irq;
    int unsigned beats;
    real busy;
    e.setup_ring(count < 4 ? 2 : $clog2(count + 1));
    cache = e.builder.allocator.new_cache(kv_format, d_code, 0, heads_in_page, 0, 0,
                                          count * (length / 16 + 1));
    for (int unsigned i = 0; i < count; i++) begin
      att_job j;
      att_sequence kv_sequence;
      kv_sequence = e.builder.allocator.new_sequence(cache, 0, length);
      j = e.builder.create(kv_format, out_bf16, heads, tokens, length, 0, length, d_code);
      j.causal = causal;
      e.builder.place(j, kv_sequence);
      jobs.push_back(j);
    end
    tb_info(jobs[0].describe());
    e.count_read_beats = 1;
    e.submit(jobs);
    e.wait_done(8_000_000);
    last_irq = e.interrupt_from(e.record_done(jobs[count-1]));
    if (last_irq < 0) tb_error("no interrupt after the last record");
    cycles = last_irq - e.doorbell_cycle;
    beats = e.read_beats_between(e.doorbell_cycle, last_irq);
    busy = 100.0 * beats / cycles;
    $display("CYCLES %0d", cycles);
    $display("READ_BEATS %0d", beats);
    $display("UTILIZATION read port busy %0.1f", busy);
    if (latency_target > 0) $display("LATENCY %0d", cycles);
    if (target > 0 && busy < target)
      tb_error($sformatf("read port busy %0.1f%%, target %0d%%", busy, target));
    if (latency_target > 0 && cycles > latency_target)
      tb_error($sformatf("%0d cycles to the interrupt, target %0d", cycles, latency_target));
  endtask
endclass
