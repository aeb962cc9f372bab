class test_shapes extends test_base;
  int unsigned m;
  int unsigned n;
  int unsigned k;

  function new(env e, string name, int unsigned m, int unsigned n, int unsigned k);
    super.new(e, name);
    this.m = m;
    this.n = n;
    this.k = k;
  endfunction

  virtual task body();
    job jobs[$];
    e.setup_ring(4);
    jobs.push_back(e.builder.create_placed(m, n, k));
    e.submit(jobs);
    e.wait_done();
  endtask
endclass
