// slices of one sequence as partial jobs beside one normalized job over the
// whole of it; the float64 script merges the slices with their (m, l)
class att_test_merge extends att_test_base;
  function new(att_env e, string name);
    super.new(e, name);
  endfunction

  function att_job make(kv_format_e format, bit [1:0] d_code, bit [2:0] p_code, int unsigned heads,
                        int unsigned tokens, int unsigned lseq, int unsigned start,
                        int unsigned length, bit causal, bit partial, att_job first);
    att_job j;
    j = e.builder.create(format, 0, heads, tokens, lseq, start, length, d_code, p_code);
    j.causal  = causal;
    j.partial = partial;
    if (first == null) begin
      e.builder.place(j);
      j.v_scale = e.builder.random_v_scale(format);
      return j;
    end

    // the same sequence, query rows and scales as the first job
    e.builder.place(j, e.builder.sequence_of[first.number]);
    j.scale = first.scale;
    j.v_scale = first.v_scale;
    j.q_base = first.q_base;
    j.q_head_stride = first.q_head_stride;
    j.q_token_stride = first.q_token_stride;
    return j;
  endfunction

  function void group(ref att_job jobs[$], input kv_format_e format, bit [1:0] d_code,
                      bit [2:0] p_code, int unsigned heads, int unsigned tokens, int unsigned lseq,
                      int unsigned bounds[$], bit causal);
    att_job whole;
    att_job slice;
    int file;
    whole = make(format, d_code, p_code, heads, tokens, lseq, 0, lseq, causal, 0, null);
    tb_info(whole.describe());
    jobs.push_back(whole);
    if (e.dump_dir != "") begin
      file = $fopen($sformatf("%s/merge_%0d.txt", e.dump_dir, whole.number), "w");
      $fdisplay(file, "whole %0d", whole.number);
    end
    for (int i = 0; i + 1 < bounds.size(); i++) begin
      slice = make(format, d_code, p_code, heads, tokens, lseq, bounds[i], bounds[i+1] - bounds[i],
                   causal, 1, whole);
      tb_info(slice.describe());
      jobs.push_back(slice);
      if (e.dump_dir != "") $fdisplay(file, "slice %0d", slice.number);
    end
    if (e.dump_dir != "") $fclose(file);
  endfunction

  virtual task body();
    att_job jobs[$];
    e.setup_ring(5);
    group(jobs, KV_BF16, 1, 0, 4, 1, 100, '{0, 48, 80, 100}, 0);
    group(jobs, KV_E4M3, 0, 1, 2, 4, 70, '{0, 32, 64, 70}, 1);
    group(jobs, KV_E5M2, 2, 2, 1, 1, 300, '{0, 128, 300}, 0);
    group(jobs, KV_BF16, 0, 4, 16, 1, 120, '{0, 16, 32, 112, 120}, 0);
    e.submit(jobs);
    e.wait_done();
  endtask
endclass
