class test_ring_wrap extends test_base;
  function new(env e, string name);
    super.new(e, name);
  endfunction

  function void make_jobs(int count, ref job jobs[$]);
    jobs.delete();
    for (int i = 0; i < count; i++) jobs.push_back(random_int8_job(48, 0));
  endfunction

  // an 8-entry ring, filled past its end and then to capacity
  virtual task body();
    job jobs[$];
    e.setup_ring(3);
    make_jobs(5, jobs);
    e.submit(jobs);
    e.wait_done();
    make_jobs(6, jobs);
    e.submit(jobs);
    e.wait_done();
    make_jobs(7, jobs);
    e.submit(jobs);
    e.wait_done();

    // tail written in two steps while the first jobs run
    make_jobs(3, jobs);
    e.submit(jobs);
    make_jobs(3, jobs);
    e.submit(jobs);
    e.wait_done();
  endtask
endclass
