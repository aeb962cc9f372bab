class test_blocks extends test_base;
  function new(env e, string name);
    super.new(e, name);
  endfunction

  function job make(int unsigned m, int unsigned n, int unsigned k, bit [2:0] out_format,
                    bit transpose_a, bit transpose_b);
    job j;
    j = e.builder.create(m, n, k, IN_INT8, out_format);
    j.transpose_a = transpose_a;
    j.transpose_b = transpose_b;
    e.builder.place(j);
    return j;
  endfunction

  // most products at full scale, so every sum is past 2^24 and rounds on its
  // way to fp32; the last steps stay random to set the low bits
  function void large_sums(job j, int unsigned steps);
    for (int unsigned step = 0; step < steps; step++) begin
      for (int unsigned row = 0; row < j.m; row++) begin
        e.builder.set_a(j, row, step, row[0] ? 8'h7F : 8'h80);
      end
      for (int unsigned column = 0; column < j.n; column++) begin
        e.builder.set_b(j, step, column, 8'h80);
      end
    end
  endfunction

  virtual task body();
    job jobs[$];
    e.setup_ring(3);
    if (name == "int8_large_sums") begin
      job j;
      j = make(40, 36, 1100, OUT_FP32, 0, 0);
      large_sums(j, 1060);
      jobs.push_back(j);
      j = e.builder.create(36, 40, 1090, IN_INT8, OUT_BF16);
      j.column_scale = 1;
      j.transpose_a = 1;
      e.builder.place(j);
      large_sums(j, 1040);
      jobs.push_back(j);
      j = make(33, 33, 1030, OUT_FP32, 0, 1);
      j.relu = 1;
      large_sums(j, 1025);
      jobs.push_back(j);
    end else begin
      // several blocks and K panels per job, in both layouts of A
      jobs.push_back(make(200, 168, 600, OUT_INT32, 0, 0));
      jobs.push_back(make(168, 200, 520, OUT_INT32, 1, 0));
      jobs.push_back(make(288, 40, 300, OUT_INT8, 0, 1));
    end
    e.submit(jobs);
    e.wait_done();
  endtask
endclass
