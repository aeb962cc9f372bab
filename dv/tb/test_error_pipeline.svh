class test_error_pipeline extends test_base;
  bit malformed;

  function new(env e, string name, bit malformed);
    super.new(e, name);
    this.malformed = malformed;
  endfunction

  virtual function void configure();
    e.memory.read_latency  = 40;
    e.memory.write_latency = 30;
  endfunction

  // true when a read of the job was accepted before the given cycle
  function bit read_before(job j, longint cycle);
    foreach (e.memory.read_log[i]) begin
      longint unsigned addr;
      addr = e.memory.read_log[i].addr;
      if (e.memory.read_log[i].accept_cycle >= cycle) continue;
      if ((addr + 32 * e.memory.read_log[i].beats > (j.a_base & ~64'd31) &&
           addr < j.a_base + (j.a_rows() - 1) * j.a_stride + j.a_row_bytes()) ||
          (addr + 32 * e.memory.read_log[i].beats > (j.b_base & ~64'd31) &&
           addr < j.b_base + (j.b_rows() - 1) * j.b_stride + j.b_row_bytes()))
        return 1;
    end
    return 0;
  endfunction

  // the failing job is in its last panel while the jobs behind it load,
  // and the jobs behind it run exactly once after the resume
  virtual task body();
    job jobs[$];
    job target;
    longint unsigned addr;
    e.setup_ring(3);
    jobs.push_back(e.builder.create_placed(64, 64, 256));
    jobs.push_back(e.builder.create_placed(64, 64, 512));
    jobs.push_back(e.builder.create_placed(64, 64, 64));
    jobs.push_back(e.builder.create_placed(32, 96, 64));
    jobs.push_back(e.builder.create_placed(40, 32, 33));
    target = jobs[1];
    if (malformed) begin
      target.m = 0;
      target.expected_code = 8'h01;
    end else begin
      // the failing beat is held back so that it returns while the next
      // job loads
      addr = target.a_base + 50 * target.a_stride + 400;
      e.memory.add_error(addr, addr, 0, 2'b10);
      e.memory.add_delay(addr, addr, 0, 1500);
      target.expected_code = 8'h11;
    end
    e.submit(jobs);
    e.wait_done();
    if (e.errors_seen != 1) tb_error($sformatf("%0d error records, expected 1", e.errors_seen));
    if (!malformed) begin
      longint error_cycle;
      error_cycle = -1;
      foreach (e.memory.read_log[i])
      if (e.memory.read_log[i].resp != 0) error_cycle = e.memory.read_log[i].done_cycle;
      if (read_before(jobs[2], error_cycle))
        tb_info("the next job was loading when the error returned");
      else tb_info("note: the next job had not started loading when the error returned");
    end
    e.memory.clear_errors();

    // a clean queue after the restart
    jobs.delete();
    jobs.push_back(e.builder.create_placed(32, 32, 32));
    e.submit(jobs);
    e.wait_done();
  endtask
endclass
