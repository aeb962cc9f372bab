class test_epilogue extends test_base;
  function new(env e, string name);
    super.new(e, name);
  endfunction

  function job make(bit [2:0] in_format, bit [2:0] out_format, bit [3:0] options);
    return e.builder.create_placed(32 + $urandom_range(8), 32 + $urandom_range(8), 64, in_format,
                                   out_format, options);
  endfunction

  // every output format with each step of the epilogue
  virtual task body();
    bit [2:0] in_formats[3] = '{IN_INT8, IN_E4M3, IN_MXFP4};
    e.setup_ring(4);
    foreach (in_formats[i]) begin
      for (int out_format = 0; out_format <= 4; out_format++) begin
        job jobs[$];
        jobs.push_back(make(in_formats[i], 3'(out_format), 4'b0000));
        jobs.push_back(make(in_formats[i], 3'(out_format), 4'b0001));
        jobs.push_back(make(in_formats[i], 3'(out_format), 4'b0010));
        jobs.push_back(make(in_formats[i], 3'(out_format), 4'b1100));
        jobs.push_back(make(in_formats[i], 3'(out_format), 4'b1111));
        e.submit(jobs);
        e.wait_done();
      end
    end

    // INT32 C input that saturates the integer addition
    begin
      job jobs[$];
      job j;
      j = make(IN_INT8, OUT_INT32, 4'b0010);
      for (int m = 0; m < j.m; m++)
      for (int n = 0; n < j.n; n += 2)
      e.image.set32(j.c_address(m, n), (m % 2) ? 32'h7FFF_FF00 : 32'h8000_0100);
      jobs.push_back(j);
      e.submit(jobs);
      e.wait_done();
    end
  endtask
endclass
