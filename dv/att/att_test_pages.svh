// sequences of one pool with pages at random, a prefix shared between
// sequences, heads interleaved in every page, and a pool of far pages
class att_test_pages extends att_test_base;
  function new(att_env e, string name);
    super.new(e, name);
  endfunction

  virtual task body();
    att_kv_cache caches[2];
    att_sequence sequences[$];
    att_job jobs[$];
    e.setup_ring(4);
    caches[0] = e.builder.allocator.new_cache(kv_format_e'($urandom_range(2)), 1, 0, 3, 1, 2, 64);
    caches[1] = e.builder.allocator.new_cache(kv_format_e'($urandom_range(2)), 0, 1, 2, 0, 1, 16, 1);

    // a sequence, one sharing its first pages, and other heads of the pool
    sequences.push_back(e.builder.allocator.new_sequence(caches[0], 0, 200));
    sequences.push_back(e.builder.allocator.new_sequence(caches[0], 0, 180, sequences[0], 6));
    sequences.push_back(e.builder.allocator.new_sequence(caches[0], 1, 160, sequences[0], 0));
    sequences.push_back(e.builder.allocator.new_sequence(caches[0], 2, 100));
    sequences.push_back(e.builder.allocator.new_sequence(caches[1], 0, 150));
    sequences.push_back(e.builder.allocator.new_sequence(caches[1], 1, 150, sequences[4], 0));
    for (int round = 0; round < 2; round++) begin
      foreach (sequences[i]) jobs.push_back(random_job(150, 0, sequences[i]));
      e.submit(jobs);
      e.wait_done();
      jobs.delete();
    end
  endtask
endclass
