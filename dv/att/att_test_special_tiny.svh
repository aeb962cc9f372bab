// infinities against elements that align to 0 in block floating point, and
// against true zeros
class att_test_special_tiny extends att_test_base;
  typedef enum {
    TINY_POSITIVE,
    TINY_NEGATIVE,
    ZERO_POSITIVE,
    ZERO_NEGATIVE,
    PLAIN
  } kind_e;

  function new(att_env e, string name);
    super.new(e, name);
  endfunction

  // every K row holds this element in dimension 0, where Q is zero, and its
  // exponent makes every tiny element of the row align to 0
  function bit [15:0] big_key(kv_format_e format);
    case (format)
      KV_BF16: return 16'h4100;
      KV_E4M3: return 16'h007E;
      default: return 16'h004C;
    endcase
  endfunction

  function bit [15:0] infinity(kv_format_e format, bit negative);
    if (format == KV_BF16) return {negative, 15'h7F80};
    return {8'h0, negative, 7'h7C};
  endfunction

  // nonzero, far enough below the big element to align to 0
  function bit [15:0] tiny(kv_format_e format, bit negative);
    case (format)
      KV_BF16: begin
        if ($urandom_range(3) == 0) return {negative, 8'h00, 7'($urandom_range(1, 127))};
        return {negative, 8'($urandom_range(114, 100)), 7'($urandom)};
      end
      default: return {8'h0, negative, 4'h0, 3'($urandom_range(1, 7))};
    endcase
  endfunction

  function bit [15:0] code(kv_format_e format, kind_e kind);
    case (kind)
      TINY_POSITIVE: return tiny(format, 0);
      TINY_NEGATIVE: return tiny(format, 1);
      ZERO_POSITIVE: return 16'h0000;
      ZERO_NEGATIVE: return format == KV_BF16 ? 16'h8000 : 16'h0080;
      default: return e.builder.element(format, ATT_VALUES_PLAIN, 0);
    endcase
  endfunction

  function kind_e random_kind();
    case ($urandom_range(6))
      0, 1: return TINY_POSITIVE;
      2, 3: return TINY_NEGATIVE;
      4: return ZERO_POSITIVE;
      5: return ZERO_NEGATIVE;
      default: return PLAIN;
    endcase
  endfunction

  // Rows 0 to 3 hold an infinity in dimension 2, where K positions take a
  // tiny positive, a tiny negative, +0 and -0 in turn. The other rows carry
  // a 32 in dimension 1, so their tiny elements in dimensions 3 and 4 align
  // to 0, and meet a +inf of K at position a and a -inf at position b. Row 4
  // gets a score of -inf at both positions and keeps a finite result, and
  // row 5 gets +inf and is NaN, whatever the sign of the scale. Rows 6 and 7
  // put +0 and -0 against the infinities. E4M3 has no infinity, so its K rows
  // hold none.
  function att_job make(kv_format_e format, bit [1:0] d_code, int unsigned heads,
                        int unsigned tokens, int unsigned length, bit partial, bit negative_scale);
    att_job j;
    int unsigned position_a;
    int unsigned position_b;
    j = e.builder.create(format, 0, heads, tokens, length, 0, length, d_code);
    j.partial = partial;
    if (negative_scale) j.scale[31] = 1'b1;
    e.builder.place(j);

    position_a = $urandom_range(length - 1);
    position_b = (position_a + $urandom_range(1, length - 1)) % length;
    for (int unsigned t = 0; t < length; t++) begin
      longint unsigned row;
      row = att_ref_model::kv_row_address(j, e.image, 0, t);
      e.builder.set_element(format, row, 0, big_key(format));
      e.builder.set_element(format, row, 2, code(format, kind_e'(t % 4)));
      if (format == KV_E4M3) continue;
      if (t == position_a) e.builder.set_element(format, row, 3, infinity(format, 0));
      if (t == position_b) e.builder.set_element(format, row, 4, infinity(format, 1));
    end

    for (int unsigned r = 0; r < j.rows(); r++) begin
      longint unsigned row;
      kind_e kinds[2];
      row = j.q_row_address(r);
      e.builder.set_element(KV_BF16, row, 0, {1'($urandom_range(1)), 15'h0000});
      if (r < 4) begin
        e.builder.set_element(KV_BF16, row, 2, infinity(KV_BF16, r >= 2));
        continue;
      end
      e.builder.set_element(KV_BF16, row, 1, {1'($urandom_range(1)), 15'h4200});
      case (r)
        4, 5: begin
          if ((r == 4) ^ negative_scale) kinds = '{TINY_NEGATIVE, TINY_POSITIVE};
          else kinds = '{TINY_POSITIVE, TINY_NEGATIVE};
        end
        6: kinds = '{ZERO_POSITIVE, TINY_POSITIVE};
        7: kinds = '{TINY_NEGATIVE, ZERO_NEGATIVE};
        default: kinds = '{random_kind(), random_kind()};
      endcase
      e.builder.set_element(KV_BF16, row, 3, code(KV_BF16, kinds[0]));
      e.builder.set_element(KV_BF16, row, 4, code(KV_BF16, kinds[1]));
    end
    tb_info($sformatf("%s, +inf at %0d, -inf at %0d", j.describe(), position_a, position_b));
    return j;
  endfunction

  virtual task body();
    att_job jobs[$];
    e.setup_ring(4);
    jobs.push_back(make(KV_BF16, 0, 8, 2, 40, 0, 0));
    jobs.push_back(make(KV_BF16, 1, 4, 2, 33, 1, 1));
    jobs.push_back(make(KV_E4M3, 0, 8, 2, 40, 0, 0));
    jobs.push_back(make(KV_E4M3, 1, 4, 2, 33, 1, 1));
    jobs.push_back(make(KV_E5M2, 0, 8, 2, 40, 0, 0));
    jobs.push_back(make(KV_E5M2, 1, 4, 2, 33, 1, 1));
    e.submit(jobs);
    e.wait_done();
  endtask
endclass
