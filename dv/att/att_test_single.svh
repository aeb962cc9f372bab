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

// the new tokens' rows copied into the cache and read back by the same job,
// at slots past the first 4 KiB of a page and across page boundaries
class att_test_append extends att_test_base;
  function new(att_env e, string name);
    super.new(e, name);
  endfunction

  function att_job make(kv_format_e format, bit [1:0] d_code, bit [2:0] p_code, int unsigned heads,
                        int unsigned tokens, int unsigned lseq, int unsigned start,
                        int unsigned length, bit causal);
    att_job j;
    j = e.builder.create(format, 0, heads, tokens, lseq, start, length, d_code, p_code);
    j.append = 1;
    j.causal = causal;
    e.builder.place(j);
    tb_info(j.describe());
    return j;
  endfunction

  // groups run from a reset each, so that a hang in one leaves the others
  // to be checked
  virtual task body();
    att_job groups[$][$];
    groups.push_back('{make(KV_BF16, 1, 0, 4, 2, 34, 0, 34, 0)});
    groups.push_back('{make(KV_BF16, 1, 0, 4, 2, 34, 0, 34, 0), make(KV_E5M2, 0, 3, 8, 1, 40, 0, 40, 1)});
    groups.push_back('{make(KV_E5M2, 0, 3, 8, 1, 87, 64, 23, 1)});
    groups.push_back('{make(KV_E4M3, 1, 2, 2, 4, 100, 32, 68, 1)});
    groups.push_back('{make(KV_BF16, 0, 4, 1, 3, 250, 192, 58, 0)});
    groups.push_back('{make(KV_E4M3, 1, 0, 1, 8, 20, 16, 4, 0)});
    foreach (groups[g]) begin
      tb_info($sformatf("group %0d", g));
      if (g > 0) e.reset_dut();
      e.setup_ring(3);
      foreach (groups[g][i]) begin
        att_job one[$];
        one.push_back(groups[g][i]);
        e.submit(one);
        e.wait_done(200_000);
        if (e.head != e.tail) break;
      end
      if (e.head != e.tail) begin
        foreach (groups[g][i]) e.board.expect_job(groups[g][i], 0);
        e.board.allow_bytes(e.comp_base, 32 * e.ring_entries);
        e.pending.delete();
      end
    end
  endtask
endclass
