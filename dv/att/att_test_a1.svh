// review case A1: the pages' positions past the slice hold large values and
// NaNs, and V of the last position is 2^-9; with the other values zero, a
// stale position in the V block exponent shifts it out
class att_test_a1 extends att_test_base;
  function new(att_env e, string name);
    super.new(e, name);
  endfunction

  function att_job make(kv_format_e format, bit [1:0] d_code, int unsigned heads,
                        int unsigned length, bit partial, bit zero_values);
    att_job j;
    bit [15:0] tiny;
    j = e.builder.create(format, 0, heads, 1, length, 0, length, d_code);
    j.partial = partial;
    e.builder.place(j);
    e.builder.poison_outside(j, e.builder.sequence_of[j.number]);
    tiny = format == KV_BF16 ? 16'h3B00 : format == KV_E4M3 ? 16'h0001 : 16'h0018;
    for (int unsigned t = 0; t < length; t++) begin
      longint unsigned row;
      row = att_ref_model::kv_row_address(j, e.image, 1, t);
      for (int unsigned d = 0; d < j.dim(); d++) begin
        if (t == length - 1) e.builder.set_element(format, row, d, tiny);
        else if (zero_values) e.builder.set_element(format, row, d, 16'h0000);
      end
    end
    tb_info(j.describe());
    return j;
  endfunction

  virtual task body();
    att_job jobs[$];
    e.setup_ring(4);
    jobs.push_back(make(KV_E4M3, 0, 1, 17, 0, 1));
    jobs.push_back(make(KV_E4M3, 0, 1, 33, 0, 1));
    jobs.push_back(make(KV_E4M3, 0, 4, 33, 1, 0));
    jobs.push_back(make(KV_BF16, 1, 8, 17, 0, 1));
    jobs.push_back(make(KV_BF16, 1, 8, 33, 1, 1));
    jobs.push_back(make(KV_BF16, 1, 1, 33, 0, 0));
    jobs.push_back(make(KV_E5M2, 0, 2, 17, 1, 1));
    jobs.push_back(make(KV_E5M2, 2, 1, 33, 0, 0));
    e.submit(jobs);
    e.wait_done();
  endtask
endclass
