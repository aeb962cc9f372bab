// special values and softmax corner cases, set element by element over
// plain values after placement
class att_test_special extends att_test_base;
  string kind;

  function new(att_env e, string name, string kind);
    super.new(e, name);
    this.kind = kind;
  endfunction

  function att_job make(kv_format_e format, bit partial, bit causal, bit [1:0] d_code,
                        int unsigned heads, int unsigned tokens, int unsigned lseq,
                        int unsigned start, int unsigned length);
    att_job j;
    j = e.builder.create(format, 0, heads, tokens, lseq, start, length, d_code);
    j.partial = partial;
    j.causal  = causal;
    e.builder.place(j);
    return j;
  endfunction

  function void set_q(att_job j, int unsigned row, int unsigned d, bit [15:0] code);
    e.builder.set_element(KV_BF16, j.q_row_address(row), d, code);
  endfunction

  function void set_kv(att_job j, bit is_v, int unsigned position, int unsigned d,
                       bit [15:0] code);
    e.builder.set_element(j.kv_format, att_ref_model::kv_row_address(j, e.image, is_v, position), d,
                          code);
  endfunction

  function void fill_k(att_job j, int unsigned position, bit [15:0] code);
    for (int unsigned d = 0; d < j.dim(); d++) set_kv(j, 0, position, d, code);
  endfunction

  // every Q element positive, so that one K row can lead every score
  function void positive_q(att_job j);
    for (int unsigned r = 0; r < j.rows(); r++) begin
      for (int unsigned d = 0; d < j.dim(); d++) begin
        bit [15:0] code;
        code = att_ref_model::read_code(e.image, j.q_row_address(r), d, KV_BF16);
        set_q(j, r, d, {1'b0, code[14:0]});
      end
    end
  endfunction

  virtual task body();
    att_job jobs[$];
    e.setup_ring(4);
    case (kind)
      "nan_inf": nan_inf(jobs);
      "softmax": softmax(jobs);
      "fp8": fp8(jobs);
      default: tb_error($sformatf("unknown special case %s", kind));
    endcase
    foreach (jobs[i]) tb_info(jobs[i].describe());
    e.submit(jobs);
    e.wait_done();
  endtask

  // infinite and NaN scores by row, a -inf score with an infinite value, and
  // infinities of one and of both signs in one dimension of V
  function void score_and_value_specials(att_job j);
    for (int unsigned d = 0; d < j.dim(); d++) set_kv(j, 0, 5, d, 16'h3F80);
    set_kv(j, 0, 5, 9, 16'h7F80);
    set_q(j, 0, 9, 16'hBF80);
    set_q(j, 1, 9, 16'hC000);
    set_q(j, 2, 9, 16'h3F80);
    set_q(j, 3, 9, 16'h0000);
    set_kv(j, 1, 5, 4, 16'h7F80);
    set_kv(j, 1, 12, 6, 16'h7F80);
    set_kv(j, 1, 20, 8, 16'hFF80);
    set_kv(j, 1, 30, 8, 16'h7F80);
    set_kv(j, 1, 25, 11, 16'h7FC0);
    set_kv(j, 1, 17, 13, 16'hFF80);
    set_kv(j, 1, 18, 13, 16'hFF80);
    set_kv(j, 1, 3, 14, 16'h7F80);
    set_kv(j, 1, 35, 14, 16'hFF80);
  endfunction

  task nan_inf(ref att_job jobs[$]);
    att_job j;

    // infinite and NaN queries
    j = make(KV_BF16, 0, 0, 0, 4, 1, 40, 0, 40);
    set_q(j, 0, 3, 16'h7F80);
    set_q(j, 1, 5, 16'hFF80);
    for (int unsigned t = 0; t < 40; t++) set_kv(j, 0, t, 5, 16'hBF80);
    set_q(j, 2, 60, 16'h7FC1);
    jobs.push_back(j);

    // a NaN key seen by the later tokens only, and a -inf score that the
    // maximum skips
    j = make(KV_BF16, 0, 1, 0, 2, 4, 36, 0, 36);
    set_kv(j, 0, 34, 2, 16'hFFC0);
    for (int unsigned r = 0; r < j.rows(); r++) set_q(j, r, 7, 16'h3F80);
    set_kv(j, 0, 10, 7, 16'hFF80);
    jobs.push_back(j);

    // infinite keys against signed and zero queries, and value specials
    j = make(KV_BF16, 0, 0, 0, 4, 1, 40, 0, 40);
    score_and_value_specials(j);
    jobs.push_back(j);
    j = make(KV_BF16, 1, 0, 1, 4, 1, 40, 0, 40);
    score_and_value_specials(j);
    jobs.push_back(j);

    // equal scores and values at the largest finite BF16, so that block sums
    // overflow to +inf, then meet -inf in a later block, or cancel
    j = make(KV_BF16, 0, 0, 0, 2, 1, 40, 0, 40);
    for (int unsigned t = 1; t < 40; t++) begin
      for (int unsigned d = 0; d < j.dim(); d++)
      set_kv(j, 0, t, d, att_ref_model::read_code(
             e.image, att_ref_model::kv_row_address(j, e.image, 0, 0), d, KV_BF16));
    end
    for (int unsigned t = 0; t < 40; t++) begin
      set_kv(j, 1, t, 0, 16'h7F7F);
      set_kv(j, 1, t, 1, t < 16 ? 16'h7F7F : 16'hFF7F);
      set_kv(j, 1, t, 2, t % 2 ? 16'h7F00 : 16'hFF00);
      if (t < 2) set_kv(j, 1, t, 3, 16'h7E80);
    end
    jobs.push_back(j);
  endtask

  task softmax(ref att_job jobs[$]);
    att_job j;

    // scores 32, 12, 12.5, 7 and 16 against a maximum of 32, so that P is
    // 0 at a gap of 20 and more and the rest of the block is far below
    j = make(KV_BF16, 0, 0, 0, 2, 1, 40, 0, 40);
    j.scale = 32'h3F80_0000;
    for (int unsigned d = 0; d < j.dim(); d++) begin
      set_q(j, 0, d, 16'h3F80);
      set_q(j, 1, d, 16'h3F00);
    end
    fill_k(j, 0, 16'h3F00);
    fill_k(j, 1, 16'h3E40);
    fill_k(j, 2, 16'h3E48);
    fill_k(j, 3, 16'h3DE0);
    fill_k(j, 4, 16'h3E80);
    for (int unsigned t = 5; t < 40; t++) fill_k(j, t, 16'hBF80);
    jobs.push_back(j);

    // equal scores everywhere
    j = make(KV_E4M3, 0, 0, 1, 4, 1, 35, 0, 35);
    for (int unsigned t = 1; t < 35; t++) begin
      for (int unsigned d = 0; d < j.dim(); d++)
      set_kv(j, 0, t, d, att_ref_model::read_code(
             e.image, att_ref_model::kv_row_address(j, e.image, 0, 0), d, KV_E4M3));
    end
    jobs.push_back(j);

    // the first eight tokens see no position of block 2, and the maximum of
    // the last eight rises there
    j = make(KV_BF16, 0, 1, 0, 1, 16, 40, 0, 40);
    positive_q(j);
    fill_k(j, 36, 16'h4000);
    jobs.push_back(j);

    // the maximum rises in block 3 and again in the last block
    j = make(KV_E5M2, 1, 0, 1, 8, 1, 100, 0, 100);
    positive_q(j);
    fill_k(j, 50, 16'h0040);
    fill_k(j, 97, 16'h0041);
    jobs.push_back(j);
  endtask

  task fp8(ref att_job jobs[$]);
    att_job j;

    // E4M3: subnormal values and keys, a NaN value, and a NaN key seen by
    // the second token alone
    j = make(KV_E4M3, 0, 1, 1, 2, 2, 50, 0, 50);
    j.v_scale = 32'h3D00_0000;
    for (int unsigned t = 0; t < 50; t += 3) begin
      for (int unsigned d = 0; d < j.dim(); d += 5) set_kv(j, 1, t, d, 16'(t % 7 + 1));
      set_kv(j, 0, t, t % j.dim(), 16'h0083);
    end
    set_kv(j, 1, 20, 3, 16'h007F);
    set_kv(j, 0, 49, 1, 16'h00FF);
    jobs.push_back(j);

    // E4M3 values of a whole dimension subnormal, V scale 3
    j = make(KV_E4M3, 1, 0, 0, 4, 1, 33, 0, 33);
    j.v_scale = 32'h4040_0000;
    for (int unsigned t = 0; t < 33; t++) set_kv(j, 1, t, 2, 16'(t % 8));
    jobs.push_back(j);

    // E5M2: infinite values of one sign and of both, a -inf score with an
    // infinite value, a NaN value and subnormals
    j = make(KV_E5M2, 0, 0, 0, 8, 1, 40, 0, 40);
    j.v_scale = 32'h3FC0_0000;
    positive_q(j);
    set_kv(j, 1, 7, 2, 16'h007C);
    set_kv(j, 1, 9, 5, 16'h00FC);
    set_kv(j, 1, 30, 5, 16'h00FC);
    set_kv(j, 1, 3, 6, 16'h00FC);
    set_kv(j, 1, 35, 6, 16'h007C);
    set_kv(j, 0, 12, 0, 16'h00FC);
    set_kv(j, 1, 12, 11, 16'h007C);
    set_kv(j, 1, 22, 13, 16'h007E);
    for (int unsigned t = 0; t < 40; t += 2) begin
      set_kv(j, 1, t, 20, 16'(t % 4));
      set_kv(j, 0, t, 21, 16'h0082);
    end
    jobs.push_back(j);

    // V scale at the smallest normal FP32 and far below one, so that f and O
    // are subnormal
    j = make(KV_E4M3, 1, 0, 0, 4, 1, 40, 0, 40);
    j.v_scale = 32'h0080_0000;
    jobs.push_back(j);
    j = make(KV_E5M2, 0, 0, 1, 4, 1, 40, 0, 40);
    j.v_scale = 32'h0380_0000;
    jobs.push_back(j);
    j = make(KV_BF16, 0, 0, 0, 8, 1, 21, 0, 21);
    j.v_scale = 32'h0080_0000;
    for (int unsigned t = 0; t < 21; t++) set_kv(j, 1, t, 1, 16'(t + 1));
    jobs.push_back(j);
  endtask
endclass
