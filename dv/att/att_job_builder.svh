class att_job_builder;
  mem_image image;
  att_page_allocator allocator;
  int jobs_made;

  function new(mem_image image, longint unsigned start);
    this.image = image;
    allocator  = new(image, start);
    att_job_coverage::image = image;
  endfunction

  // a job with dense layouts and the settings of the main decode path
  function att_job create(kv_format_e kv_format, bit out_bf16, int unsigned heads,
                          int unsigned tokens, int unsigned lseq, int unsigned start,
                          int unsigned length, bit [1:0] d_code = 1, bit [2:0] p_code = 0);
    att_job j;
    j = new();
    j.number = jobs_made++;
    j.kv_format = kv_format;
    j.out_bf16 = out_bf16;
    j.heads = heads;
    j.tokens = tokens;
    j.lseq = lseq;
    j.start = start;
    j.length = length;
    j.d_code = d_code;
    j.p_code = p_code;
    j.heads_in_page = 1;
    j.head_index = 0;
    j.values = ATT_VALUES_PLAIN;
    j.scale = default_scale(j.dim());
    return j;
  endfunction

  // log2(e) / sqrt(D)
  function bit [31:0] default_scale(int unsigned dim);
    return att_fp32::from_real(1.4426950408889634 / $sqrt(real'(dim)));
  endfunction

  function bit [31:0] random_fp32(int low_exponent, int high_exponent, bit negative = 0);
    return {negative, 8'($urandom_range(high_exponent + 127, low_exponent + 127)), 23'($urandom)};
  endfunction

  // one element code of a format, bits 15:8 unused for the 8-bit ones
  function bit [15:0] element(kv_format_e format, att_values_e values, bit is_v);
    bit sign;
    int exponent;
    sign = $urandom_range(1);
    if (values == ATT_VALUES_WIDE) begin
      case ($urandom_range(15))
        0: return {sign, 15'h0} >> (format == KV_BF16 ? 0 : 8);
        1: begin
          if (format == KV_BF16) return {sign, 8'h00, 7'($urandom_range(1, 127))};
          if (format == KV_E4M3) return {8'h0, sign, 4'h0, 3'($urandom_range(1, 7))};
          return {8'h0, sign, 5'h0, 2'($urandom_range(1, 3))};
        end
        default: ;
      endcase
      case (format)
        KV_BF16: begin
          exponent = $urandom_range(147, 97);
          if (is_v && $urandom_range(3) == 0) exponent = $urandom_range(254, 168);
          else if (is_v) exponent = $urandom_range(167, 97);
          return {sign, 8'(exponent), 7'($urandom)};
        end
        KV_E4M3: begin
          exponent = $urandom_range(15, 1);
          return {8'h0, sign, 4'(exponent), 3'($urandom_range(exponent == 15 ? 6 : 7))};
        end
        default: return {8'h0, sign, 5'($urandom_range(30, 1)), 2'($urandom)};
      endcase
    end
    case (format)
      KV_BF16: begin
        exponent = is_v ? $urandom_range(131, 125) : $urandom_range(128, 124);
        return {sign, 8'(exponent), 7'($urandom)};
      end
      KV_E4M3: begin
        exponent = is_v ? $urandom_range(12, 3) : $urandom_range(10, 4);
        return {8'h0, sign, 4'(exponent), 3'($urandom)};
      end
      default: begin
        exponent = is_v ? $urandom_range(20, 11) : $urandom_range(18, 12);
        return {8'h0, sign, 5'(exponent), 2'($urandom)};
      end
    endcase
  endfunction

  // NaN, infinity, zero and the largest finite codes of a format
  function bit [15:0] special_element(kv_format_e format, bit is_v);
    bit sign;
    sign = $urandom_range(1);
    case (format)
      KV_BF16: begin
        case ($urandom_range(4))
          0: return {sign, 15'h7FC1};
          1: return {sign, 15'h7F80};
          2: return {sign, 15'h0000};
          3: return {sign, 15'h7F80};
          default: return {sign, 15'h7F7F};
        endcase
      end
      KV_E4M3: begin
        case ($urandom_range(2))
          0: return {8'h0, sign, 7'h7F};
          1: return {8'h0, sign, 7'h00};
          default: return {8'h0, sign, 7'h7E};
        endcase
      end
      default: begin
        case ($urandom_range(3))
          0: return {8'h0, sign, 7'h7D};
          1: return {8'h0, sign, 7'h7C};
          2: return {8'h0, sign, 7'h00};
          default: return {8'h0, sign, 7'h7B};
        endcase
      end
    endcase
  endfunction

  function void set_element(kv_format_e format, longint unsigned row, int unsigned index,
                            bit [15:0] code);
    if (format == KV_BF16) begin
      image.set(row + 2 * index, code[7:0]);
      image.set(row + 2 * index + 1, code[15:8]);
    end else image.set(row + index, code[7:0]);
  endfunction

  function void fill_row(kv_format_e format, longint unsigned row, int unsigned dim,
                         att_values_e values, bit is_v);
    for (int unsigned i = 0; i < dim; i++) set_element(format, row, i, element(format, values, is_v));
  endfunction

  // a randomized job: scale, pools, pages, rows and specials
  function void place_random(att_job j, att_sequence kv_sequence = null);
    j.number = jobs_made++;
    case (j.scale_kind)
      0: j.scale = default_scale(j.dim()) ^ 32'($urandom_range(1023));
      1: j.scale = random_fp32(-7, -1);
      2: j.scale = random_fp32(0, 2);
      default: j.scale = random_fp32(-6, -2, 1);
    endcase
    if (j.values == ATT_VALUES_PEAKED) j.scale = random_fp32(1, 3);
    j.v_scale = random_v_scale(j.kv_format);
    place(j, kv_sequence, $urandom_range(7) == 0);
    if (!j.partial && $urandom_range(1)) j.stats_base = {16'h0, 32'($urandom)};
    if (!j.append && $urandom_range(1)) begin
      j.new_k_base = {16'h0, 32'($urandom)};
      j.new_v_base = {16'h0, 32'($urandom)};
      j.new_stride = $urandom;
    end
    if (j.values == ATT_VALUES_SPECIAL) sprinkle_special(j, sequence_of[j.number]);
  endfunction

  // down to the smallest normal FP32, so that f and O reach the subnormals
  function bit [31:0] random_v_scale(kv_format_e format);
    if (format == KV_BF16 && $urandom_range(1)) return 32'h3F80_0000;
    case ($urandom_range(15))
      0: return 32'h0080_0000;
      1, 2, 3: return random_fp32(-126, -9);
      default: return random_fp32(-8, 4);
    endcase
  endfunction

  att_sequence sequence_of[int];

  // bases and strides from the pool and the sequence, then Q, the slice's K
  // and V rows and the append sources are filled
  function void place(att_job j, att_sequence kv_sequence = null, bit far = 0);
    att_kv_cache cache;
    int unsigned q_row;
    int unsigned o_row;
    longint unsigned extent;
    if (kv_sequence == null) begin
      cache = allocator.new_cache(j.kv_format, j.d_code, j.p_code, j.heads_in_page, j.token_pad,
                                  j.page_pad, (j.lseq + j.page_size() - 1) / j.page_size(), far);
      kv_sequence = allocator.new_sequence(cache, j.head_index, j.lseq);
    end else begin
      cache = kv_sequence.cache;
      allocator.extend(kv_sequence, j.lseq);
    end
    sequence_of[j.number] = kv_sequence;
    j.k_base = cache.base(0, kv_sequence.head);
    j.v_base = cache.base(1, kv_sequence.head);
    j.page_stride = cache.page_stride;
    j.token_stride = cache.token_stride;
    j.table_base = kv_sequence.table_base;

    // query and output rows
    q_row = 2 * j.dim();
    o_row = j.o_row_bytes();
    if (j.q_head_major) begin
      j.q_token_stride = 32'(q_row + 32 * j.q_pad);
      j.q_head_stride  = 32'(j.tokens * j.q_token_stride);
    end else begin
      j.q_head_stride  = 32'(q_row + 32 * j.q_pad);
      j.q_token_stride = 32'(j.heads * j.q_head_stride);
    end
    if (j.o_head_major) begin
      j.o_token_stride = 32'(o_row + 32 * j.o_pad);
      j.o_head_stride  = 32'(j.tokens * j.o_token_stride);
    end else begin
      j.o_head_stride  = 32'(o_row + 32 * j.o_pad);
      j.o_token_stride = 32'(j.heads * j.o_head_stride);
    end
    extent = longint'(j.heads - 1) * j.q_head_stride + longint'(j.tokens - 1) * j.q_token_stride +
        q_row;
    j.q_base = allocator.allocate(extent);
    extent = longint'(j.heads - 1) * j.o_head_stride + longint'(j.tokens - 1) * j.o_token_stride +
        o_row;
    j.o_base = allocator.allocate(extent);
    if (j.partial) j.stats_base = allocator.allocate(8 * j.rows());
    for (int unsigned r = 0; r < j.rows(); r++)
    fill_row(KV_BF16, j.q_row_address(r), j.dim(), j.values, 0);

    // the slice's rows, once per pool row so that shared pages keep what
    // an earlier job was modelled with
    for (int unsigned t = j.start; t < j.start + j.length; t++) begin
      if (j.is_appended(t)) continue;
      for (int is_v = 0; is_v < 2; is_v++) begin
        longint unsigned row;
        row = kv_sequence.row_address(is_v, t);
        if (cache.row_filled.exists(row)) continue;
        fill_row(j.kv_format, row, j.dim(), j.values, is_v);
        cache.row_filled[row] = 1;
      end
    end

    // append sources, and the cache rows they replace
    j.append_k_rows.delete();
    j.append_v_rows.delete();
    if (j.append) begin
      j.new_stride = 32'(j.row_bytes() + 32 * $urandom_range(3));
      extent = longint'(j.tokens - 1) * j.new_stride + j.row_bytes();
      j.new_k_base = allocator.allocate(extent);
      j.new_v_base = allocator.allocate(extent);
      for (int unsigned token = 0; token < j.tokens; token++) begin
        fill_row(j.kv_format, j.new_row_address(0, token), j.dim(), j.values, 0);
        fill_row(j.kv_format, j.new_row_address(1, token), j.dim(), j.values, 1);
        j.append_k_rows.push_back(kv_sequence.row_address(0, j.lseq - j.tokens + token));
        j.append_v_rows.push_back(kv_sequence.row_address(1, j.lseq - j.tokens + token));
        cache.row_filled[j.append_k_rows[token]] = 1;
        cache.row_filled[j.append_v_rows[token]] = 1;
      end
    end
  endfunction

  // one to three special elements in Q, in K and in V
  function void sprinkle_special(att_job j, att_sequence kv_sequence);
    repeat ($urandom_range(
        1, 3
    ))
    set_element(KV_BF16, j.q_row_address($urandom_range(j.rows() - 1)), $urandom_range(j.dim() - 1),
                special_element(KV_BF16, 0));
    for (int is_v = 0; is_v < 2; is_v++) begin
      repeat ($urandom_range(
          1, 3
      )) begin
        int unsigned position;
        longint unsigned row;
        position = j.start + $urandom_range(j.length - 1);
        if (j.is_appended(position))
          row = j.new_row_address(is_v, position - (j.lseq - j.tokens));
        else row = kv_sequence.row_address(is_v, position);
        set_element(j.kv_format, row, $urandom_range(j.dim() - 1),
                    special_element(j.kv_format, is_v));
      end
    end
  endfunction

  // every position of the pages the job reads that lies outside its slice,
  // and the other heads' rows, get large values and NaNs
  function void poison_outside(att_job j, att_sequence kv_sequence);
    att_kv_cache cache;
    cache = kv_sequence.cache;
    for (int unsigned page = j.first_page(); page <= j.last_page(); page++) begin
      for (int unsigned slot = 0; slot < j.page_size(); slot++) begin
        int unsigned position;
        position = page * j.page_size() + slot;
        for (int unsigned head = 0; head < cache.heads_in_page; head++) begin
          if (head == kv_sequence.head && position >= j.start && position < j.start + j.length)
            continue;
          if (head == kv_sequence.head && j.is_appended(position)) continue;
          for (int is_v = 0; is_v < 2; is_v++) begin
            longint unsigned row;
            row = cache.base(is_v, head) + longint'(kv_sequence.pages[page]) * cache.page_stride +
                longint'(slot) * cache.token_stride;
            for (int unsigned i = 0; i < j.dim(); i++)
            set_element(j.kv_format, row, i, stale_element(j.kv_format));
          end
        end
      end
    end
  endfunction

  function bit [15:0] stale_element(kv_format_e format);
    bit sign;
    sign = $urandom_range(1);
    case (format)
      KV_BF16: return $urandom_range(1) ? {sign, 15'h7FC0} : {sign, 8'($urandom_range(254, 230)), 7'($urandom)};
      KV_E4M3: return {8'h0, sign, $urandom_range(1) ? 7'h7F : 7'h7E};
      default: return {8'h0, sign, $urandom_range(1) ? 7'h7E : 7'h7B};
    endcase
  endfunction
endclass
