class test_record_path extends test_base;
  bit delayed_record;

  function new(env e, string name, bit delayed_record);
    super.new(e, name);
    this.delayed_record = delayed_record;
  endfunction

  virtual function void configure();
    e.memory.read_latency = 40;
    e.memory.write_latency = 50;
    e.memory.write_jitter = 250;
    watchdog_limit = 400_000;
  endfunction

  // the next job's C bursts are held behind a record whose response is slow
  virtual task body();
    job jobs[$];
    e.setup_ring(3);
    for (int round = 0; round < 2; round++) begin
      jobs.delete();
      if (delayed_record) begin
        jobs.push_back(e.builder.create_placed(32, 32, 32));
        jobs.push_back(e.builder.create_placed(32, 32, 32));
        e.memory.add_delay(e.comp_base + 32 * longint'(e.tail),
                           e.comp_base + 32 * longint'(e.tail) + 31, 1, 150);
      end else begin
        jobs.push_back(e.builder.create_placed(128, 128, 256));
        jobs.push_back(e.builder.create_placed(32, 32, 32));
      end
      jobs.push_back(e.builder.create_placed(32, 64, 32));
      e.submit(jobs);
      e.wait_done(200_000);
    end
  endtask
endclass
