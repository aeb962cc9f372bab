class test_edges extends test_base;
  function new(env e, string name);
    super.new(e, name);
  endfunction

  // every combination of 1, 31 and 33, in queues of eight
  virtual task body();
    int unsigned sizes[3] = '{1, 31, 33};
    job jobs[$];
    e.setup_ring(4);
    foreach (sizes[mi]) begin
      foreach (sizes[ni]) begin
        foreach (sizes[ki]) begin
          job j;
          j = e.builder.create_placed(sizes[mi], sizes[ni], sizes[ki], IN_INT8,
                                      $urandom_range(3) == 0 ? OUT_INT8 : OUT_INT32);
          jobs.push_back(j);
          if (jobs.size() == 8) begin
            e.submit(jobs);
            e.wait_done();
            jobs.delete();
          end
        end
      end
    end
    e.submit(jobs);
    e.wait_done();
  endtask
endclass
