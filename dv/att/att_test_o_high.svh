// output rows that straddle a 2^37-byte boundary between the heads of one
// query token, so that the next token's first row takes the carry from its
// own base and not from the last head
class att_test_o_high extends att_test_base;
  function new(att_env e, string name);
    super.new(e, name);
  endfunction

  virtual task body();
    e.setup_ring(2);
    for (int out_bf16 = 0; out_bf16 < 2; out_bf16++) begin
      for (int heads = 2; heads <= 4; heads += 2) begin
        att_job jobs[$];
        att_job j;
        j = e.builder.create(KV_BF16, 1'(out_bf16), heads, 2, 40, 0, 40);
        e.builder.place(j);
        j.o_base = 64'h20_0000_0000 - longint'(heads / 2) * j.o_head_stride;
        tb_info(j.describe());
        jobs.push_back(j);
        e.submit(jobs);
        e.wait_done();
      end
    end
  endtask
endclass
