class test_odd_strides extends test_base;
  function new(env e, string name);
    super.new(e, name);
  endfunction

  function job make(int unsigned m, int unsigned n, int unsigned k, int unsigned a_stride,
                    int unsigned b_stride, int unsigned c_stride);
    job j;
    j = e.builder.create(m, n, k, IN_INT8, OUT_INT32);
    j.a_stride = a_stride;
    j.b_stride = b_stride;
    j.c_stride = c_stride;
    e.builder.place(j);
    return j;
  endfunction

  // K = 33 and N = 33 at strides of 33 and 35 complete two words of one
  // short row in a single beat
  virtual task body();
    job jobs[$];
    e.setup_ring(3);
    jobs.push_back(make(64, 32, 33, 33, 0, 0));
    jobs.push_back(make(64, 33, 33, 35, 33, 0));
    jobs.push_back(make(32, 33, 64, 0, 35, 33 * 4 + 3));
    jobs.push_back(make(96, 33, 33, 33, 33, 33 * 4 + 1));
    jobs.push_back(make(33, 64, 33, 35, 67, 64 * 4 + 12));
    e.submit(jobs);
    e.wait_done();
  endtask
endclass
