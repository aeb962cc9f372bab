class test_malformed extends test_base;
  function new(env e, string name);
    super.new(e, name);
  endfunction

  function job good();
    return e.builder.create_placed(32 + $urandom_range(8), 32, 40);
  endfunction

  // a malformed descriptor keeps a valid layout apart from its fault
  function job bad(int variant);
    job j;
    j = good();
    case (variant)
      0: j.m = 0;
      1: j.k = 0;
      2: begin
        j.n = 0;
        j.reserved_bits = 32'h0001_0000;
      end
      3: j.in_format = 3'd5;
      4: j.out_format = 3'd6;
      5: j.reserved_bits = 32'h0000_0008;
      6: j.reserved_bits = 32'h8000_0000;
      7: begin
        j.c_stride = 32'(j.c_row_bytes() - 1);
        j.reserved_bits = 0;
      end
      8: j.a_base = 64'h1_0000_0000_0000 - 16;
      9: j.c_base = 64'h0_FFFF_FFFF_F000;
      10: begin
        j.bias = 1;
        j.bias_base = 64'h0_FFFF_FFFF_FFF0;
      end
      default: begin
        j.c_stride = 0;
        j.k = 0;
      end
    endcase
    return j;
  endfunction

  // each fault behind a running job, then resume and the jobs behind it
  virtual task body();
    e.setup_ring(3);
    for (int variant = 0; variant < 12; variant++) begin
      job jobs[$];
      jobs.push_back(good());
      jobs.push_back(bad(variant));
      jobs.push_back(good());
      jobs.push_back(good());
      e.submit(jobs);
      e.wait_done();
    end

    // a malformed job alone in the ring
    begin
      job jobs[$];
      jobs.push_back(bad(7));
      e.submit(jobs);
      e.wait_done();
      jobs.delete();
      jobs.push_back(good());
      e.submit(jobs);
      e.wait_done();
    end
  endtask
endclass
