class test_transposed extends test_base;
  function new(env e, string name);
    super.new(e, name);
  endfunction

  function job make(int unsigned m, int unsigned n, int unsigned k, bit transpose_a,
                    bit transpose_b);
    job j;
    j = e.builder.create(m, n, k, IN_INT8, OUT_INT32);
    j.transpose_a = transpose_a;
    j.transpose_b = transpose_b;
    e.builder.place(j);
    return j;
  endfunction

  // a transposed A with 256-byte rows puts every row in one bank unless
  // the placement is skewed
  virtual task body();
    job jobs[$];
    e.setup_ring(3);
    jobs.push_back(make(256, 32, 64, 1, 0));
    jobs.push_back(make(32, 256, 64, 0, 1));
    jobs.push_back(make(64, 64, 256, 1, 1));
    jobs.push_back(make(33, 31, 33, 1, 0));
    jobs.push_back(make(31, 33, 33, 0, 1));
    e.submit(jobs);
    e.wait_done();
  endtask
endclass
