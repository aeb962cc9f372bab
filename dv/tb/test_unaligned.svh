class test_unaligned extends test_base;
  function new(env e, string name);
    super.new(e, name);
  endfunction

  virtual task body();
    job jobs[$];
    e.setup_ring(3);
    e.builder.unaligned = 1;
    for (int i = 0; i < 6; i++) begin
      job j;
      j = e.builder.create(
          32 * $urandom_range(
              1, 3
          ) - $urandom_range(
              1
          ),
          32 * $urandom_range(
              1, 3
          ),
          32 * $urandom_range(
              1, 3
          ) + $urandom_range(
              1
          ),
          IN_INT8,
          i % 2 ? OUT_INT8 : OUT_INT32
      );
      if (i >= 3) begin
        j.a_stride = 32'(j.a_row_bytes() + $urandom_range(1, 31));
        j.b_stride = 32'(j.b_row_bytes() + $urandom_range(1, 31));
        j.c_stride = 32'(j.c_row_bytes() + $urandom_range(1, 31));
      end
      e.builder.place(j);
      jobs.push_back(j);
    end
    e.submit(jobs);
    e.wait_done();
  endtask
endclass
