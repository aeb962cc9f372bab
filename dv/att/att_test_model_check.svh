// the model alone: hand-worked jobs, its arithmetic against the float64
// script, and random jobs whose results the script checks within its bound
class att_test_model_check extends att_test_base;
  int unsigned random_jobs = 40;
  int file;

  function new(att_env e, string name);
    super.new(e, name);
  endfunction

  virtual task run();
    void'($value$plusargs("JOBS=%d", random_jobs));
    if (e.dump_dir == "") tb_error("no dump folder, the float64 script would check nothing");
    else vectors();
    hand_cases();
    random_cases();
  endtask

  function bit [31:0] fp32(real value);
    return att_fp32::from_real(value);
  endfunction

  function bit [15:0] bf16(real value);
    bit [31:0] bits;
    bits = fp32(value);
    return bits[31:16];
  endfunction

  function bit [31:0] random_operand();
    case ($urandom_range(9))
      0: return {1'($urandom), 8'h00, 23'($urandom)};
      1: return {1'($urandom), 8'hFF, 23'($urandom_range(1)) << 22};
      2: return {1'($urandom), 8'($urandom_range(250, 254)), 23'($urandom)};
      3: return {1'($urandom), 8'($urandom_range(1, 4)), 23'($urandom)};
      4: return {1'($urandom), 31'h0};
      default: return {1'($urandom), 8'($urandom_range(100, 160)), 23'($urandom)};
    endcase
  endfunction

  // exp2 arguments: differences below, at and above 20, and equal values
  function void exp2_pair(output bit [31:0] y, output bit [31:0] x);
    real difference;
    x = {1'($urandom), 8'($urandom_range(110, 140)), 23'($urandom)};
    case ($urandom_range(5))
      0: difference = 0;
      1: difference = 20.0;
      2: difference = 19.0 + $urandom_range(1000) / 1000.0;
      3: difference = $urandom_range(1000) / 65536.0;
      default: difference = $urandom_range(20000) / 1000.0;
    endcase
    y = att_fp32::add(x, fp32(difference));
    if (att_fp32::greater(x, y)) y = x;
  endfunction

  function void vectors();
    file = $fopen({e.dump_dir, "/att_vectors.txt"}, "w");
    att_ref_model::build_tables();
    foreach (att_ref_model::exp2_table[i])
    $fdisplay(file, "exp2_table %0d %0d", i, att_ref_model::exp2_table[i]);
    foreach (att_ref_model::rcp_table[i])
    $fdisplay(file, "rcp_table %0d %0d", i, att_ref_model::rcp_table[i]);
    for (int i = 0; i < 20000; i++) begin
      bit [31:0] a;
      bit [31:0] b;
      wide_t magnitude;
      int exponent;
      bit sign;
      a = random_operand();
      b = (i % 3 == 0) ? a ^ 32'h8000_0000 ^ 32'($urandom_range(3)) : random_operand();
      if (i % 7 == 0) b = {b[31], 8'(int'(a[30:23]) - 30 + $urandom_range(60)), b[22:0]};
      $fdisplay(file, "add %h %h %h", a, b, att_fp32::add(a, b));
      $fdisplay(file, "mul %h %h %h", a, b, att_fp32::mul(a, b));
      $fdisplay(file, "bf16 %h %h", a, att_fp32::to_bf16(a));
      magnitude = {$urandom, $urandom, $urandom, $urandom} >> $urandom_range(127);
      exponent = $urandom_range(0, 400) - 300;
      sign = $urandom_range(1);
      $fdisplay(file, "round %0d %h %0d %h", sign, magnitude, exponent, att_fp32::round(
                sign, magnitude, exponent));
      exp2_pair(a, b);
      $fdisplay(file, "exp2 %h %h %0d", a, b, att_ref_model::exp2(a, b));
      a = {1'b0, 8'($urandom_range(127, 160)), 23'($urandom)};
      if (i % 5 == 0) a = {1'b0, 8'd127, 23'($urandom_range(3)) << 21};
      $fdisplay(file, "rcp %h %h", a, att_ref_model::rcp(a));
    end
    $fclose(file);
  endfunction

  // a job of dense layout on its own pool, with the model's rows replaced
  function att_job hand_job(kv_format_e format, bit out_bf16, bit partial, bit causal,
                            int unsigned tokens, int unsigned lseq, int unsigned start,
                            int unsigned length, bit [1:0] d_code = 0);
    att_job j;
    j = e.builder.create(format, out_bf16, 1, tokens, lseq, start, length, d_code);
    j.partial = partial;
    j.causal = causal;
    j.scale = 32'h3F80_0000;
    e.builder.place(j);
    return j;
  endfunction

  function longint unsigned row_of(att_job j, bit is_v, int unsigned position);
    return att_ref_model::kv_row_address(j, e.image, is_v, position);
  endfunction

  // one row of a code, a unit vector, or d + 1 scaled
  function void set_row(att_job j, longint unsigned row, bit [15:0] codes[$]);
    foreach (codes[d]) e.builder.set_element(j.kv_format, row, d, codes[d]);
  endfunction

  function void unit_row(att_job j, longint unsigned row, bit [15:0] first, bit bf16_row = 0);
    bit [15:0] codes[$];
    codes.push_back(first);
    for (int unsigned d = 1; d < j.dim(); d++) codes.push_back(0);
    if (bf16_row) foreach (codes[d]) e.builder.set_element(KV_BF16, row, d, codes[d]);
    else set_row(j, row, codes);
  endfunction

  function void ramp_row(att_job j, longint unsigned row, int unsigned scale, int unsigned offset);
    bit [15:0] codes[$];
    for (int unsigned d = 0; d < j.dim(); d++) codes.push_back(bf16(real'(scale * d + offset)));
    set_row(j, row, codes);
  endfunction

  function void copy_row(att_job j, longint unsigned from, longint unsigned to);
    for (int unsigned i = 0; i < j.row_bytes(); i++) e.image.set(to + i, e.image.get(from + i));
  endfunction

  function void expect_o(att_job j, int unsigned row, int unsigned d, bit [31:0] expected,
                         string what);
    bit [31:0] actual;
    actual = j.expected_o[row*j.dim()+d];
    if (actual != expected)
      tb_error($sformatf("model, %s: O(%0d, %0d) is %h, hand-worked %h", what, row, d, actual,
                         expected));
  endfunction

  function void expect_stats(att_job j, int unsigned row, bit [31:0] m, bit [31:0] l, string what);
    if (j.expected_m[row] != m || j.expected_l[row] != l)
      tb_error($sformatf(
               "model, %s: statistics of row %0d are (%h, %h), hand-worked (%h, %h)",
               what,
               row,
               j.expected_m[row],
               j.expected_l[row],
               m,
               l
               ));
  endfunction

  function void compute(att_job j);
    bit [7:0] code;
    code = att_ref_model::validate_job(j);
    if (code != 0) tb_error($sformatf("model: hand-worked job %0d malformed, code %h", j.number, code));
    att_ref_model::compute(j, e.image);
  endfunction

  function void hand_cases();
    att_job j;
    element_t element;
    int checked;

    // one position: O is V exactly, in both output formats and for E4M3
    for (int variant = 0; variant < 3; variant++) begin
      j = hand_job(variant == 2 ? KV_E4M3 : KV_BF16, variant == 1, 0, 0, 1, 1, 0, 1);
      compute(j);
      for (int unsigned d = 0; d < j.dim(); d++) begin
        bit [15:0] code;
        code = att_ref_model::read_code(e.image, row_of(j, 1, 0), d, j.kv_format);
        if (variant == 2) begin
          element = att_ref_model::decode(code, KV_E4M3);
          expect_o(j, 0, d, att_fp32::from_integer(element.sign ? -element.sig : element.sig,
                                                   element.exponent - 10), "one E4M3 position");
        end else expect_o(j, 0, d, variant == 1 ? {16'h0, code} : {code, 16'h0}, "one position");
      end
    end

    // two equal scores: the mean of V
    j = hand_job(KV_BF16, 0, 0, 0, 1, 2, 0, 2);
    copy_row(j, row_of(j, 0, 0), row_of(j, 0, 1));
    ramp_row(j, row_of(j, 1, 0), 1, 1);
    ramp_row(j, row_of(j, 1, 1), 2, 3);
    compute(j);
    for (int unsigned d = 0; d < j.dim(); d++)
    expect_o(j, 0, d, fp32((3.0 * d + 4) / 2), "two equal scores");

    // causal: token 0 sees position 0 alone
    j = hand_job(KV_BF16, 0, 0, 1, 2, 2, 0, 2);
    copy_row(j, row_of(j, 0, 0), row_of(j, 0, 1));
    ramp_row(j, row_of(j, 1, 0), 1, 1);
    ramp_row(j, row_of(j, 1, 1), 2, 3);
    compute(j);
    for (int unsigned d = 0; d < j.dim(); d++) begin
      expect_o(j, 0, d, fp32(d + 1), "causal first token");
      expect_o(j, 1, d, fp32((3.0 * d + 4) / 2), "causal second token");
    end

    // scores 2 and 1 in partial mode: weights 1 and 1/2
    j = hand_job(KV_BF16, 0, 1, 0, 1, 2, 0, 2);
    unit_row(j, j.q_row_address(0), bf16(1.0), 1);
    unit_row(j, row_of(j, 0, 0), bf16(2.0));
    unit_row(j, row_of(j, 0, 1), bf16(1.0));
    ramp_row(j, row_of(j, 1, 0), 1, 1);
    ramp_row(j, row_of(j, 1, 1), 2, 3);
    compute(j);
    for (int unsigned d = 0; d < j.dim(); d++)
    expect_o(j, 0, d, fp32((4.0 * d + 5) / 2), "scores one apart");
    expect_stats(j, 0, fp32(2.0), fp32(1.5), "scores one apart");

    // a partial row that sees nothing, beside one that sees one position
    j = hand_job(KV_BF16, 0, 1, 1, 2, 17, 16, 1);
    unit_row(j, j.q_row_address(1), bf16(1.0), 1);
    unit_row(j, row_of(j, 0, 16), bf16(2.0));
    ramp_row(j, row_of(j, 1, 16), 1, 1);
    compute(j);
    for (int unsigned d = 0; d < j.dim(); d++) begin
      expect_o(j, 0, d, 32'h0, "unseen row");
      expect_o(j, 1, d, fp32(d + 1), "row beside an unseen one");
    end
    expect_stats(j, 0, 32'hFF80_0000, 32'h0, "unseen row");
    expect_stats(j, 1, fp32(2.0), fp32(1.0), "row beside an unseen one");

    // a NaN key makes the row NaN
    j = hand_job(KV_BF16, 0, 1, 0, 1, 2, 0, 2);
    e.builder.set_element(KV_BF16, row_of(j, 0, 1), 5, 16'h7FC1);
    compute(j);
    for (int unsigned d = 0; d < j.dim(); d++) expect_o(j, 0, d, 32'h7FC0_0000, "NaN key");
    expect_stats(j, 0, 32'h7FC0_0000, 32'h7FC0_0000, "NaN key");

    // an infinite value gives an infinite element
    j = hand_job(KV_BF16, 0, 0, 0, 1, 1, 0, 1);
    ramp_row(j, row_of(j, 1, 0), 1, 1);
    e.builder.set_element(KV_BF16, row_of(j, 1, 0), 5, 16'h7F80);
    compute(j);
    for (int unsigned d = 0; d < j.dim(); d++)
    expect_o(j, 0, d, d == 5 ? 32'h7F80_0000 : fp32(d + 1), "infinite value");

    // a score of -inf takes no part, and its infinite value gives NaN
    j = hand_job(KV_BF16, 0, 0, 0, 1, 2, 0, 2);
    unit_row(j, j.q_row_address(0), bf16(1.0), 1);
    unit_row(j, row_of(j, 0, 0), bf16(2.0));
    unit_row(j, row_of(j, 0, 1), 16'hFF80);
    ramp_row(j, row_of(j, 1, 0), 1, 1);
    ramp_row(j, row_of(j, 1, 1), 2, 3);
    e.builder.set_element(KV_BF16, row_of(j, 1, 1), 3, 16'h7F80);
    compute(j);
    for (int unsigned d = 0; d < j.dim(); d++)
    expect_o(j, 0, d, d == 3 ? 32'h7FC0_0000 : fp32(d + 1), "score of -inf");

    // a score 25 below the maximum gets no weight
    j = hand_job(KV_BF16, 0, 0, 0, 1, 2, 0, 2);
    unit_row(j, j.q_row_address(0), bf16(1.0), 1);
    unit_row(j, row_of(j, 0, 0), 16'h0000);
    unit_row(j, row_of(j, 0, 1), bf16(-25.0));
    ramp_row(j, row_of(j, 1, 0), 1, 1);
    compute(j);
    for (int unsigned d = 0; d < j.dim(); d++) expect_o(j, 0, d, fp32(d + 1), "far score");

    // the maximum rises in the second block, so the first is halved
    j = hand_job(KV_BF16, 0, 1, 0, 1, 17, 0, 17);
    unit_row(j, j.q_row_address(0), bf16(1.0), 1);
    for (int unsigned t = 0; t < 16; t++) begin
      unit_row(j, row_of(j, 0, t), 16'h0000);
      ramp_row(j, row_of(j, 1, t), 0, 1);
    end
    unit_row(j, row_of(j, 0, 16), bf16(1.0));
    ramp_row(j, row_of(j, 1, 16), 1, 1);
    compute(j);
    for (int unsigned d = 0; d < j.dim(); d++) expect_o(j, 0, d, fp32(d + 9.0), "maximum rises");
    expect_stats(j, 0, fp32(1.0), fp32(9.0), "maximum rises");

    // review case A1: stale 448 and NaN past the slice leave 2^-9 intact
    j = hand_job(KV_E4M3, 0, 0, 0, 1, 17, 0, 17);
    e.builder.poison_outside(j, e.builder.sequence_of[j.number]);
    for (int unsigned t = 0; t < 17; t++) begin
      bit [15:0] codes[$];
      copy_row(j, row_of(j, 0, 0), row_of(j, 0, t));
      for (int unsigned d = 0; d < j.dim(); d++) codes.push_back(t == 16 ? 16'h01 : 16'h00);
      set_row(j, row_of(j, 1, t), codes);
    end
    compute(j);
    checked = 0;
    for (int unsigned d = 0; d < j.dim(); d++) begin
      real value;
      value = att_fp32::to_real(j.expected_o[d]);
      if (value < 0.999999 * (2.0 ** -9) / 17 || value > 1.000001 * (2.0 ** -9) / 17) begin
        if (checked++ < 4) tb_error($sformatf("model, A1 case: O(0, %0d) is %h", d, j.expected_o[d]));
      end
    end
    tb_info($sformatf("model: %0d hand-worked jobs done", e.builder.jobs_made));
  endfunction

  // random jobs over the main path, their results written where the engine
  // would write them
  function void random_cases();
    for (int unsigned i = 0; i < random_jobs; i++) begin
      att_job j;
      bit [7:0] code;
      j = random_job(i % 8 == 7 ? 1200 : 200);
      code = att_ref_model::validate_job(j);
      if (code == 0) code = att_ref_model::check_pages(j, e.image);
      if (code != 0) begin
        tb_error($sformatf("model: random %s is malformed, code %h", j.describe(), code));
        continue;
      end
      att_ref_model::compute(j, e.image);
      e.coverage.sample(j);
      if (e.dump_dir != "") e.dump_inputs(j);
      e.emulate(j);
      tb_info(j.describe());
    end
  endfunction
endclass
