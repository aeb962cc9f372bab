// one job at a time through the ring, on the main decode path
class att_test_single extends att_test_base;
  bit out_bf16;
  int unsigned heads;
  int unsigned tokens;
  int unsigned lengths[$];

  function new(att_env e, string name, bit out_bf16, int unsigned heads, int unsigned tokens,
               int unsigned lengths[$]);
    super.new(e, name);
    this.out_bf16 = out_bf16;
    this.heads = heads;
    this.tokens = tokens;
    this.lengths = lengths;
  endfunction

  virtual function void configure();
    super.configure();
    watchdog_limit = 4_000_000;
  endfunction

  virtual task body();
    e.setup_ring(2);
    foreach (lengths[i]) begin
      att_job jobs[$];
      att_job j;
      j = e.builder.create(KV_BF16, out_bf16, heads, tokens, lengths[i], 0, lengths[i]);
      e.builder.place(j);
      tb_info(j.describe());
      jobs.push_back(j);
      e.submit(jobs);
      e.wait_done();
    end
  endtask
endclass
