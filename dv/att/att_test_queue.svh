// jobs queued in batches through an 8-entry ring, some handed over while
// earlier ones run, so that prefetch sees a full queue and the ring wraps
class att_test_queue extends att_test_base;
  int rounds = 4;

  function new(att_env e, string name);
    super.new(e, name);
  endfunction

  virtual task body();
    e.setup_ring(3);
    for (int round = 0; round < rounds; round++) begin
      att_job jobs[$];
      for (int i = 0; i < 5; i++) jobs.push_back(random_job(60, 0));
      e.submit(jobs);
      repeat ($urandom_range(400, 20)) @(posedge e.sys.clk);
      jobs.delete();
      for (int i = 0; i < 2; i++) jobs.push_back(random_job(40, 0));
      e.submit(jobs);
      e.wait_done();
    end
  endtask
endclass
