typedef enum bit [1:0] {
  KV_BF16 = 2'd0,
  KV_E4M3 = 2'd1,
  KV_E5M2 = 2'd2
} kv_format_e;

typedef enum bit [2:0] {
  LENGTH_ONE,
  LENGTH_SHORT,
  LENGTH_BLOCK,
  LENGTH_BLOCK_PLUS,
  LENGTH_MEDIUM,
  LENGTH_LONG
} length_class_e;

typedef enum bit [1:0] {
  ATT_VALUES_PLAIN,
  ATT_VALUES_WIDE,
  ATT_VALUES_SPECIAL,
  ATT_VALUES_PEAKED
} att_values_e;

class att_job;
  // descriptor fields
  rand kv_format_e kv_format;
  rand bit out_bf16;
  rand bit partial;
  rand bit causal;
  rand bit append;
  rand bit fence;
  rand int unsigned heads;
  rand int unsigned tokens;
  rand bit [1:0] d_code;
  rand bit [2:0] p_code;
  rand int unsigned lseq;
  rand int unsigned start;
  rand int unsigned length;
  bit [31:0] scale = 32'h3F80_0000;
  bit [31:0] v_scale = 32'h3F80_0000;
  longint unsigned table_base;
  longint unsigned k_base;
  longint unsigned v_base;
  bit [31:0] page_stride;
  bit [31:0] token_stride;
  longint unsigned q_base;
  bit [31:0] q_head_stride;
  bit [31:0] q_token_stride;
  longint unsigned o_base;
  bit [31:0] o_head_stride;
  bit [31:0] o_token_stride;
  longint unsigned stats_base;
  longint unsigned new_k_base;
  longint unsigned new_v_base;
  bit [31:0] new_stride;

  // bits flipped in the packed descriptor, for malformed ones
  bit [31:0] word_flip[32];

  // random shape and layout, turned into fields by post_randomize and the
  // job builder
  rand length_class_e length_class;
  rand int unsigned start_blocks;
  rand int unsigned tail_positions;
  rand int unsigned token_pad;
  rand int unsigned page_pad;
  rand int unsigned heads_in_page;
  rand int unsigned head_index;
  rand bit q_head_major;
  rand int unsigned q_pad;
  rand bit o_head_major;
  rand int unsigned o_pad;
  rand att_values_e values;
  rand bit [1:0] scale_kind;

  // limits set by the test before randomize
  bit [2:0] allowed_formats = 3'b111;
  bit allow_append = 0;
  bit allow_special = 1;
  int unsigned max_length = 300;
  longint unsigned max_work = 64'd3_000_000;

  // every dist has its own block, so that a test which holds the field can
  // switch the dist off: the solver takes a dist bucket as a hard choice
  constraint format_c {
    kv_format inside {KV_BF16, KV_E4M3, KV_E5M2};
    ((allowed_formats >> kv_format) & 3'b1) == 3'b1;
    partial -> !out_bf16;
  }

  constraint format_dist_c {
    kv_format dist {
      KV_BF16 := 3,
      KV_E4M3 := 3,
      KV_E5M2 := 2
    };
  }

  constraint mode_dist_c {
    partial dist {
      0 := 3,
      1 := 1
    };
    causal dist {
      0 := 1,
      1 := 1
    };
    fence dist {
      0 := 7,
      1 := 1
    };
  }

  constraint append_dist_c {
    append dist {
      0 := 3,
      1 := 1
    };
  }

  constraint shape_c {
    heads inside {[1 : 16]};
    tokens inside {[1 : 16]};
    heads * tokens <= 16;
    d_code inside {[0 : 2]};
    p_code inside {[0 : 4]};
  }

  constraint heads_dist_c {
    heads dist {
      1 := 2,
      [2 : 7] :/ 2,
      8 := 2,
      [9 : 16] :/ 1
    };
  }

  constraint page_dist_c {
    p_code dist {
      0 := 3,
      [1 : 4] :/ 2
    };
  }

  // max_length is at least 33, and a long job is a medium one below 97
  constraint length_c {
    length_class dist {
      LENGTH_ONE := 1,
      LENGTH_SHORT := 2,
      LENGTH_BLOCK := 1,
      LENGTH_BLOCK_PLUS := 1,
      LENGTH_MEDIUM := 3,
      LENGTH_LONG := 1
    };
    length_class == LENGTH_ONE -> length == 1;
    length_class == LENGTH_SHORT -> length inside {[2 : 15]};
    length_class == LENGTH_BLOCK -> length inside {16, 32, 48};
    length_class == LENGTH_BLOCK_PLUS -> length inside {17, 33, 49};
    length_class == LENGTH_MEDIUM -> length inside {[18 : 96]};
    length_class == LENGTH_LONG -> length inside {[(max_length > 96 ? 97 : 18) : max_length]};
    length <= max_length;
    start_blocks dist {
      0 := 3,
      [1 : 12] :/ 2
    };
    start_blocks <= 12;
    tail_positions dist {
      0 := 3,
      [1 : 40] :/ 2
    };
    start == 16 * start_blocks;
    lseq == start + length + tail_positions;
    tokens <= lseq;
    (!partial && causal) -> start + tokens <= lseq;
  }

  constraint layout_c {
    heads_in_page inside {[1 : 4]};
    head_index < heads_in_page;
    token_pad <= 40;
    page_pad <= 9;
    q_pad <= 6;
    o_pad <= 6;
  }

  constraint layout_dist_c {
    token_pad dist {
      0 := 4,
      [1 : 4] :/ 2,
      [5 : 40] :/ 1
    };
    page_pad dist {
      0 := 3,
      [1 : 9] :/ 2
    };
    q_pad dist {
      0 := 3,
      [1 : 6] :/ 1
    };
    o_pad dist {
      0 := 3,
      [1 : 6] :/ 1
    };
  }

  constraint heads_in_page_dist_c {
    heads_in_page dist {
      1 := 3,
      [2 : 4] :/ 1
    };
  }

  constraint values_c {
    values dist {
      ATT_VALUES_PLAIN := 5,
      ATT_VALUES_WIDE := 2,
      ATT_VALUES_SPECIAL := 1,
      ATT_VALUES_PEAKED := 2
    };
  }

  // switches that hold a field, set before randomize
  function void hold_fields();
    if (!allow_append) begin
      append_dist_c.constraint_mode(0);
      append.rand_mode(0);
      append = 0;
    end
    if (!allow_special) begin
      values_c.constraint_mode(0);
      values.rand_mode(0);
      case ($urandom_range(8))
        0, 1: values = ATT_VALUES_WIDE;
        2, 3: values = ATT_VALUES_PEAKED;
        default: values = ATT_VALUES_PLAIN;
      endcase
    end
  endfunction

  // the solver sees no product of length, rows and dimension, so a job over
  // the work budget loses length here
  function void post_randomize();
    while (longint'(length) * rows() * dim() > max_work && length > 17 &&
           lseq - length / 2 >= start + tokens) begin
      lseq   = lseq - length / 2;
      length = length - length / 2;
    end
  endfunction

  // bookkeeping
  int number;
  int unsigned ring_index;
  longint submit_cycle;
  bit [7:0] expected_code;
  bit check_result = 1;
  bit [31:0] expected_o[];
  bit [31:0] expected_m[];
  bit [31:0] expected_l[];
  bit row_seen[];
  bit row_nan[];
  bit crosses_4k;
  bit far_pages;
  longint unsigned append_k_rows[$];
  longint unsigned append_v_rows[$];

  function int unsigned rows();
    return heads * tokens;
  endfunction

  function int unsigned dim();
    return 64 << d_code;
  endfunction

  function int unsigned page_size();
    return 16 << p_code;
  endfunction

  function int unsigned element_bytes();
    return kv_format == KV_BF16 ? 2 : 1;
  endfunction

  function int unsigned row_bytes();
    return dim() * element_bytes();
  endfunction

  function int unsigned out_bytes();
    return out_bf16 ? 2 : 4;
  endfunction

  function int unsigned o_row_bytes();
    return dim() * out_bytes();
  endfunction

  function int unsigned blocks();
    return (length + 15) / 16;
  endfunction

  // positions whose pages the job reads end at E
  function int unsigned table_end();
    return append ? lseq : start + length;
  endfunction

  // with append, the appended positions can lie on pages before the slice
  function int unsigned first_page();
    if (append && lseq - tokens < start) return (lseq - tokens) / page_size();
    return start / page_size();
  endfunction

  function int unsigned last_page();
    return (table_end() - 1) / page_size();
  endfunction

  function int unsigned head_of(int unsigned row);
    return row % heads;
  endfunction

  function int unsigned token_of(int unsigned row);
    return row / heads;
  endfunction

  function bit sees(int unsigned row, int unsigned position);
    if (position < start || position >= start + length) return 0;
    if (causal && longint'(position) > longint'(lseq) - tokens + token_of(row)) return 0;
    return 1;
  endfunction

  function longint unsigned q_row_address(int unsigned row);
    return q_base + longint'(head_of(row)) * q_head_stride +
        longint'(token_of(row)) * q_token_stride;
  endfunction

  function longint unsigned o_row_address(int unsigned row);
    return o_base + longint'(head_of(row)) * o_head_stride +
        longint'(token_of(row)) * o_token_stride;
  endfunction

  function longint unsigned stats_address(int unsigned row);
    return stats_base + 8 * longint'(row);
  endfunction

  function longint unsigned new_row_address(bit is_v, int unsigned token);
    return (is_v ? new_v_base : new_k_base) + longint'(token) * new_stride;
  endfunction

  function bit is_appended(int unsigned position);
    return append && position >= lseq - tokens;
  endfunction

  function bit [31:0] word(int w);
    bit [31:0] value;
    case (w)
      0: value = {23'h0, fence, append, causal, partial, out_bf16, 2'b00, kv_format};
      1: value = {9'h0, p_code, 2'b00, d_code, 3'b000, 5'(tokens), 3'b000, 5'(heads)};
      2: value = {12'h0, 20'(lseq)};
      3: value = {12'h0, 20'(start)};
      4: value = {12'h0, 20'(length)};
      5: value = scale;
      6: value = v_scale;
      8: value = table_base[31:0];
      9: value = {16'h0, table_base[47:32]};
      10: value = k_base[31:0];
      11: value = {16'h0, k_base[47:32]};
      12: value = v_base[31:0];
      13: value = {16'h0, v_base[47:32]};
      14: value = page_stride;
      15: value = token_stride;
      16: value = q_base[31:0];
      17: value = {16'h0, q_base[47:32]};
      18: value = q_head_stride;
      19: value = q_token_stride;
      20: value = o_base[31:0];
      21: value = {16'h0, o_base[47:32]};
      22: value = o_head_stride;
      23: value = o_token_stride;
      24: value = stats_base[31:0];
      25: value = {16'h0, stats_base[47:32]};
      26: value = new_k_base[31:0];
      27: value = {16'h0, new_k_base[47:32]};
      28: value = new_v_base[31:0];
      29: value = {16'h0, new_v_base[47:32]};
      30: value = new_stride;
      default: value = 0;
    endcase
    return value ^ word_flip[w];
  endfunction

  function void write_descriptor(mem_image image, longint unsigned addr);
    for (int w = 0; w < 32; w++) image.set32(addr + 4 * w, word(w));
  endfunction

  function string describe();
    string flags;
    flags = partial ? "partial" : "normalized";
    if (causal) flags = {flags, ", causal"};
    if (append) flags = {flags, ", append"};
    if (fence) flags = {flags, ", fence"};
    return $sformatf(
        "job %0d: %s cache, %s out, %s, G %0d T %0d D %0d P %0d Lseq %0d S %0d L %0d, scale %h, V scale %h, token stride %0d, page stride %0d",
        number,
        kv_format.name(),
        out_bf16 ? "BF16" : "FP32",
        flags,
        heads,
        tokens,
        dim(),
        page_size(),
        lseq,
        start,
        length,
        scale,
        v_scale,
        token_stride,
        page_stride
    );
  endfunction
endclass
