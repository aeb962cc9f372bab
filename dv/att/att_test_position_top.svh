// jobs whose last block reaches the top of the position space on every KV
// format, either the short appending job or slices that end at 2^20 - 1
class att_test_position_top extends att_test_base;
  localparam int unsigned Top = 1 << 20;

  bit slices;

  function new(att_env e, string name, bit slices);
    super.new(e, name);
    this.slices = slices;
  endfunction

  function att_job top_job(kv_format_e format, int unsigned heads, int unsigned tokens,
                           int unsigned lseq, int unsigned start, int unsigned length,
                           bit [2:0] p_code, bit append, bit causal, bit partial);
    att_job j;
    j = e.builder.create(format, 0, heads, tokens, lseq, start, length, 2'($urandom_range(2)),
                         p_code);
    j.append = append;
    j.causal = causal;
    j.partial = partial;
    j.out_bf16 = !partial && $urandom_range(1);
    e.builder.place(j);
    tb_info(j.describe());
    return j;
  endfunction

  virtual task body();
    att_job jobs[$];
    e.setup_ring(4);
    for (int f = 0; f < 3; f++) begin
      kv_format_e format;
      int unsigned heads;
      bit [2:0] p_code;
      format = kv_format_e'(f);
      if (!slices) begin
        // one block over positions 2^20 - 16 and 2^20 - 15, appends after it
        jobs.push_back(top_job(format, 1, 2, Top - 5, Top - 16, 2, 0, 1, 0, 0));
        continue;
      end

      // two blocks, the second one short, in a sequence of 2^20 - 1
      heads  = $urandom_range(1, 4);
      p_code = 3'($urandom_range(4));
      jobs.push_back(top_job(format, heads, 1, Top - 1, Top - 32, 27, p_code, 0, 0, f == 2));

      // causal rows whose last positions are the top ones
      p_code = 3'($urandom_range(4));
      jobs.push_back(top_job(format, 1, 16, Top - 1, Top - 48, 47, p_code, f == 1, 1, f == 2));
    end
    e.submit(jobs);
    e.wait_done(2_000_000);
  endtask
endclass
