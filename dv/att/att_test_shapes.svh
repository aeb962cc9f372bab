// directed job shapes: shared prefixes, jobs of different settings back to
// back, a sweep of D, P and the G x T splits, and causal slices
class att_test_shapes extends att_test_base;
  string kind;

  function new(att_env e, string name, string kind);
    super.new(e, name);
    this.kind = kind;
  endfunction

  virtual function void configure();
    super.configure();
    watchdog_limit = 6_000_000;
  endfunction

  function att_job make(kv_format_e format, bit out_bf16, bit partial, bit causal,
                        bit [1:0] d_code, bit [2:0] p_code, int unsigned heads,
                        int unsigned tokens, int unsigned lseq, int unsigned start,
                        int unsigned length, att_sequence kv_sequence = null);
    att_job j;
    j = e.builder.create(format, out_bf16, heads, tokens, lseq, start, length, d_code, p_code);
    j.partial = partial;
    j.causal  = causal;
    j.q_head_major = $urandom_range(1);
    j.o_head_major = $urandom_range(1);
    j.q_pad = $urandom_range(2);
    j.o_pad = $urandom_range(2);
    e.builder.place(j, kv_sequence);
    j.v_scale = e.builder.random_v_scale(format);
    tb_info(j.describe());
    return j;
  endfunction

  virtual task body();
    e.setup_ring(6);
    case (kind)
      "share": share();
      "mixed": mixed();
      "sweep": sweep();
      "causal": causal_slices();
      default: tb_error($sformatf("unknown shape case %s", kind));
    endcase
  endtask

  task run_jobs(att_job jobs[$]);
    e.submit(jobs);
    e.wait_done();
  endtask

  // two sequences with a common prefix of pages, read by jobs that run
  // at the same time, and a third job on the prefix alone
  task share();
    for (int format = 0; format < 3; format++) begin
      att_kv_cache cache;
      att_sequence first;
      att_sequence second;
      att_job jobs[$];
      bit [2:0] p_code;
      int unsigned page;
      p_code = format == 1 ? 1 : 0;
      page = 16 << p_code;
      cache = e.builder.allocator.new_cache(kv_format_e'(format), 1, p_code, format == 2 ? 2 : 1,
                                            0, 0, 32);
      first = e.builder.allocator.new_sequence(cache, 0, 200);
      second = e.builder.allocator.new_sequence(cache, 0, 170, first, 128 / page);
      jobs.push_back(make(kv_format_e'(format), 0, 0, 0, 1, p_code, 4, 1, 200, 0, 200, first));
      jobs.push_back(make(kv_format_e'(format), 1, 0, 1, 1, p_code, 2, 2, 170, 0, 170, second));
      jobs.push_back(make(kv_format_e'(format), 0, 1, 0, 1, p_code, 8, 1, 170, 64, 64, second));
      jobs.push_back(make(kv_format_e'(format), 0, 0, 0, 1, p_code, 1, 1, 200, 112, 88, first));
      run_jobs(jobs);
    end
  endtask

  // every change of D, KV format, output format and mode between
  // neighbouring jobs, queued at once
  task mixed();
    att_job jobs[$];
    jobs.push_back(make(KV_BF16, 0, 0, 0, 0, 0, 4, 1, 40, 0, 40));
    jobs.push_back(make(KV_E4M3, 1, 0, 0, 2, 1, 2, 3, 50, 16, 34));
    jobs.push_back(make(KV_E5M2, 0, 1, 0, 1, 2, 8, 1, 33, 0, 33));
    jobs.push_back(make(KV_BF16, 0, 1, 1, 2, 0, 1, 4, 20, 0, 20));
    jobs.push_back(make(KV_E4M3, 0, 1, 0, 0, 3, 16, 1, 70, 32, 38));
    jobs.push_back(make(KV_E5M2, 1, 0, 1, 0, 0, 4, 4, 48, 0, 48));
    jobs.push_back(make(KV_BF16, 1, 0, 0, 1, 4, 3, 5, 17, 0, 17));
    jobs.push_back(make(KV_E4M3, 0, 0, 0, 1, 0, 8, 2, 64, 0, 64));
    jobs.push_back(make(KV_BF16, 0, 0, 0, 2, 1, 16, 1, 16, 0, 16));
    jobs.push_back(make(KV_E5M2, 0, 1, 1, 2, 0, 5, 3, 25, 16, 9));
    jobs.push_back(make(KV_E4M3, 1, 0, 0, 0, 0, 1, 1, 1, 0, 1));
    jobs.push_back(make(KV_BF16, 0, 1, 0, 1, 0, 7, 2, 30, 0, 30));
    run_jobs(jobs);
  endtask

  // every G x T split with R up to 16, each on one D and P in turn, so that
  // all fifteen pairs of D and P are met; the slice crosses a page boundary
  task sweep();
    att_job jobs[$];
    int index;
    index = 0;
    for (int unsigned heads = 1; heads <= 16; heads++) begin
      for (int unsigned tokens = 1; heads * tokens <= 16; tokens++) begin
        bit [1:0] d_code;
        bit [2:0] p_code;
        int unsigned page;
        d_code = index % 3;
        p_code = index % 5;
        page = 16 << p_code;
        jobs.push_back(make(kv_format_e'(index % 3), index % 4 == 1, index % 4 == 2, 0, d_code,
                            p_code, heads, tokens, page + 17, page - 16, 33));
        index++;
        if (jobs.size() == 12) begin
          run_jobs(jobs);
          jobs.delete();
        end
      end
    end
    if (jobs.size() > 0) run_jobs(jobs);
  endtask

  // causal jobs with several tokens per head, over slices that start past
  // zero and end at Lseq or before it; in the last one the first two tokens
  // see no position
  task causal_slices();
    att_job jobs[$];
    jobs.push_back(make(KV_BF16, 0, 0, 1, 1, 0, 2, 8, 40, 0, 40));
    jobs.push_back(make(KV_E4M3, 0, 0, 1, 0, 1, 1, 16, 100, 32, 68));
    jobs.push_back(make(KV_E5M2, 1, 0, 1, 1, 0, 4, 4, 83, 64, 19));
    jobs.push_back(make(KV_BF16, 0, 1, 1, 2, 2, 3, 5, 150, 96, 40));
    jobs.push_back(make(KV_E4M3, 0, 1, 1, 1, 0, 2, 6, 61, 48, 13));
    jobs.push_back(make(KV_BF16, 0, 0, 0, 1, 0, 4, 2, 300, 144, 77));
    jobs.push_back(make(KV_E5M2, 0, 0, 1, 0, 3, 8, 2, 200, 16, 184));
    jobs.push_back(make(KV_E4M3, 1, 0, 1, 1, 4, 1, 3, 520, 496, 24));
    jobs.push_back(make(KV_BF16, 0, 1, 1, 0, 0, 2, 8, 70, 64, 6));
    run_jobs(jobs);
  endtask
endclass
