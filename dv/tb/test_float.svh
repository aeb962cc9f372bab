class test_float extends test_base;
  bit [2:0] in_format;

  function new(env e, string name, bit [2:0] in_format);
    super.new(e, name);
    this.in_format = in_format;
  endfunction

  function job make(int unsigned m, int unsigned n, int unsigned k, bit transpose_b = 0);
    job j;
    j = e.builder.create(m, n, k, in_format, OUT_FP32);
    j.transpose_b = transpose_b;
    e.builder.place(j);
    return j;
  endfunction

  virtual task body();
    job jobs[$];
    job j;
    e.setup_ring(3);
    jobs.push_back(make(64, 64, 64));
    jobs.push_back(make(33, 31, 33));
    jobs.push_back(make(32, 64, 100, 1));
    case (in_format)
      IN_E4M3: begin
        // NaN operands spoil one row and one column
        j = make(32, 32, 64);
        e.builder.set_a(j, 3, 5, 8'h7F);
        e.builder.set_b(j, 40, 9, 8'hFF);
        jobs.push_back(j);
      end
      IN_E5M2: begin
        // infinity times zero, infinities of both signs in one group and
        // in different groups, and a lone infinity
        j = make(32, 32, 96);
        e.builder.set_a(j, 0, 3, 8'h7C);
        e.builder.set_b(j, 3, 0, 8'h00);
        e.builder.set_a(j, 1, 2, 8'h7C);
        e.builder.set_a(j, 1, 7, 8'hFC);
        e.builder.set_a(j, 2, 4, 8'h7C);
        e.builder.set_a(j, 2, 40, 8'hFC);
        e.builder.set_a(j, 4, 70, 8'hFC);
        e.builder.set_b(j, 50, 6, 8'h7D);
        for (int n = 0; n < 32; n++) begin
          if (n == 0) continue;
          e.builder.set_b(j, 3, n, 8'h3C);
          e.builder.set_b(j, 2, n, 8'h3C);
          e.builder.set_b(j, 7, n, 8'h3C);
          e.builder.set_b(j, 4, n, 8'h3C);
          e.builder.set_b(j, 40, n, 8'h3C);
          e.builder.set_b(j, 70, n, 8'hBC);
        end
        jobs.push_back(j);
        // tiny products are truncated toward minus infinity
        j = make(32, 32, 32);
        for (int m = 0; m < 32; m++)
        for (int k = 0; k < 32; k++)
        e.builder.set_a(j, m, k, {1'($urandom), 7'($urandom_range(1, 12))});
        jobs.push_back(j);
      end
      default: begin
        // a NaN scale, the smallest and largest scales, and a partial group
        j = make(64, 64, 80);
        e.image.set(j.a_scale_base + 1 * j.m + 2, 8'hFF);
        e.image.set(j.b_scale_base + 0 * j.n + 7, 8'hFF);
        e.image.set(j.a_scale_base + 2 * j.m + 5, 8'h00);
        e.image.set(j.a_scale_base + 0 * j.m + 9, 8'hFE);
        e.image.set(j.b_scale_base + 0 * j.n + 9, 8'hFE);
        jobs.push_back(j);
        jobs.push_back(make(31, 33, 65, 1));
      end
    endcase
    e.submit(jobs);
    e.wait_done();
  endtask
endclass
