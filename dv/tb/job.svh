typedef enum bit [3:0] {
  DIM_1,
  DIM_31,
  DIM_32,
  DIM_33,
  DIM_63,
  DIM_64,
  DIM_65,
  DIM_PARTIAL_GROUP,
  DIM_ANY
} dimension_class_e;

typedef enum bit [1:0] {
  STRIDE_DENSE,
  STRIDE_ODD,
  STRIDE_BANK,
  STRIDE_LONG
} stride_kind_e;

typedef enum bit [1:0] {
  PLACE_ALIGNED,
  PLACE_UNALIGNED,
  PLACE_PAGE_CROSS
} placement_e;

typedef enum bit [1:0] {
  VALUES_PLAIN,
  VALUES_SPECIAL,
  VALUES_LARGE,
  VALUES_SMALL
} value_mix_e;

class job;
  // a replayed case gives strides in bytes and the offset of each base in
  // its 4 KiB page (a negative offset lets the builder choose)
  bit replay;
  int a_page_offset = -1;
  int b_page_offset = -1;
  int c_page_offset = -1;

  // descriptor fields
  rand bit [2:0] in_format;
  rand bit [2:0] out_format;
  rand bit transpose_a;
  rand bit transpose_b;
  rand bit relu;
  rand bit c_input;
  rand bit column_scale;
  rand bit bias;
  rand bit fence;
  bit [31:0] reserved_bits;
  rand int unsigned m;
  rand int unsigned n;
  rand int unsigned k;
  longint unsigned a_base;
  longint unsigned b_base;
  longint unsigned c_base;
  longint unsigned a_scale_base;
  longint unsigned b_scale_base;
  longint unsigned column_scale_base;
  longint unsigned bias_base;
  bit [31:0] a_stride;
  bit [31:0] b_stride;
  bit [31:0] c_stride;

  // random layout and contents, turned into strides by post_randomize and
  // into bases and bytes by the job builder
  rand dimension_class_e m_class;
  rand dimension_class_e n_class;
  rand dimension_class_e k_class;
  rand stride_kind_e a_stride_kind;
  rand stride_kind_e b_stride_kind;
  rand stride_kind_e c_stride_kind;
  rand bit [5:0] a_stride_pad;
  rand bit [5:0] b_stride_pad;
  rand bit [5:0] c_stride_pad;
  rand placement_e a_placement;
  rand placement_e b_placement;
  rand placement_e c_placement;
  rand value_mix_e value_mix;

  // limits set by the test before randomize
  bit [3:0] allowed_inputs = 4'b1111;
  bit [4:0] allowed_outputs = 5'b11111;
  int unsigned max_dimension = 300;
  longint unsigned max_macs = 64'd4_000_000;

  constraint format_c {
    in_format inside {[0 : 3]};
    out_format inside {[0 : 4]};
    ((allowed_inputs >> in_format) & 4'b1) == 4'b1;
    ((allowed_outputs >> out_format) & 5'b1) == 5'b1;
  }

  constraint transpose_c {
    transpose_a dist {
      0 := 2,
      1 := 1
    };
    transpose_b dist {
      0 := 2,
      1 := 1
    };
  }

  constraint epilogue_c {
    c_input dist {
      0 := 3,
      1 := 1
    };
    column_scale dist {
      0 := 3,
      1 := 1
    };
    bias dist {
      0 := 3,
      1 := 1
    };
    relu dist {
      0 := 3,
      1 := 1
    };
  }

  constraint fence_c {
    fence dist {
      0 := 7,
      1 := 1
    };
  }

  // edge sizes take about half of the draws
  constraint dimension_class_c {
    m_class dist {
      DIM_1   := 2,
      DIM_31  := 1,
      DIM_32  := 1,
      DIM_33  := 1,
      DIM_63  := 1,
      DIM_64  := 1,
      DIM_65  := 1,
      DIM_ANY := 8
    };
    n_class dist {
      DIM_1   := 2,
      DIM_31  := 1,
      DIM_32  := 1,
      DIM_33  := 1,
      DIM_63  := 1,
      DIM_64  := 1,
      DIM_65  := 1,
      DIM_ANY := 8
    };
    k_class dist {
      DIM_1 := 2,
      DIM_31 := 1,
      DIM_32 := 1,
      DIM_33 := 1,
      DIM_63 := 1,
      DIM_64 := 1,
      DIM_65 := 1,
      DIM_PARTIAL_GROUP := 3,
      DIM_ANY := 5
    };
    m_class != DIM_PARTIAL_GROUP;
    n_class != DIM_PARTIAL_GROUP;
  }

  constraint dimension_c {
    m_class == DIM_1 -> m == 1;
    m_class == DIM_31 -> m == 31;
    m_class == DIM_32 -> m == 32;
    m_class == DIM_33 -> m == 33;
    m_class == DIM_63 -> m == 63;
    m_class == DIM_64 -> m == 64;
    m_class == DIM_65 -> m == 65;
    m_class == DIM_ANY -> m inside {[1 : max_dimension]};
    n_class == DIM_1 -> n == 1;
    n_class == DIM_31 -> n == 31;
    n_class == DIM_32 -> n == 32;
    n_class == DIM_33 -> n == 33;
    n_class == DIM_63 -> n == 63;
    n_class == DIM_64 -> n == 64;
    n_class == DIM_65 -> n == 65;
    n_class == DIM_ANY -> n inside {[1 : max_dimension]};
    k_class == DIM_1 -> k == 1;
    k_class == DIM_31 -> k == 31;
    k_class == DIM_32 -> k == 32;
    k_class == DIM_33 -> k == 33;
    k_class == DIM_63 -> k == 63;
    k_class == DIM_64 -> k == 64;
    k_class == DIM_65 -> k == 65;
    k_class == DIM_PARTIAL_GROUP -> k inside {[34 : max_dimension + 34]} && k % 32 != 0;
    k_class == DIM_ANY -> k inside {[1 : max_dimension]};
  }

  constraint a_stride_c {
    a_stride_kind dist {
      STRIDE_DENSE := 4,
      STRIDE_ODD   := 2,
      STRIDE_BANK  := 2,
      STRIDE_LONG  := 2
    };
  }

  constraint b_stride_c {
    b_stride_kind dist {
      STRIDE_DENSE := 4,
      STRIDE_ODD   := 2,
      STRIDE_BANK  := 2,
      STRIDE_LONG  := 2
    };
  }

  constraint c_stride_c {
    c_stride_kind dist {
      STRIDE_DENSE := 4,
      STRIDE_ODD   := 2,
      STRIDE_BANK  := 1,
      STRIDE_LONG  := 3
    };
  }

  constraint placement_c {
    a_placement dist {
      PLACE_ALIGNED := 3,
      PLACE_UNALIGNED := 3,
      PLACE_PAGE_CROSS := 2
    };
    b_placement dist {
      PLACE_ALIGNED := 3,
      PLACE_UNALIGNED := 3,
      PLACE_PAGE_CROSS := 2
    };
    c_placement dist {
      PLACE_ALIGNED := 3,
      PLACE_UNALIGNED := 3,
      PLACE_PAGE_CROSS := 2
    };
  }

  constraint value_c {
    value_mix dist {
      VALUES_PLAIN   := 5,
      VALUES_SPECIAL := 2,
      VALUES_LARGE   := 2,
      VALUES_SMALL   := 1
    };
  }

  // the solver sees no product of the dimensions, so a shape over the
  // MAC budget is cut here by halving its largest free dimension
  function void post_randomize();
    while (longint'(m) * n * k > max_macs) begin
      if (m_class == DIM_ANY && m >= n && m >= k && m > 1) m = m / 2;
      else if (n_class == DIM_ANY && n >= k && n > 1) n = n / 2;
      else if (k_class == DIM_ANY && k > 1) k = k / 2;
      else if (m_class == DIM_ANY && m > 1) m = m / 2;
      else if (n_class == DIM_ANY && n > 1) n = n / 2;
      else if (k_class == DIM_PARTIAL_GROUP && k > 64) k = k / 2 | 1;
      else break;
    end
    if (replay) return;
    a_stride = stride_for(a_stride_kind, a_stride_pad, a_row_bytes());
    b_stride = stride_for(b_stride_kind, b_stride_pad, b_row_bytes());
    c_stride = stride_for(c_stride_kind, c_stride_pad, c_row_bytes());
    a_base = 0;
    b_base = 0;
    c_base = 0;
    a_scale_base = 0;
    b_scale_base = 0;
    column_scale_base = 0;
    bias_base = 0;
  endfunction

  // a multiple of 256 bytes puts every row in one bank under flat placement
  function bit [31:0] stride_for(stride_kind_e kind, bit [5:0] pad, longint unsigned row_bytes);
    longint unsigned stride;
    case (kind)
      STRIDE_ODD: begin
        stride = row_bytes + 1 + pad;
        if (stride[0] == 0) stride++;
      end
      STRIDE_BANK: stride = ((row_bytes + 255) / 256) * 256 * (pad[0] ? 2 : 1);
      STRIDE_LONG: stride = row_bytes + 1 + 5 * longint'(pad);
      default: stride = row_bytes;
    endcase
    return 32'(stride);
  endfunction

  // bookkeeping
  int number;
  int unsigned ring_index;
  bit [7:0] expected_code;
  bit poisoned;
  bit [31:0] expected[];
  longint submit_cycle;
  bit follows_record = 1;
  bit check_result = 1;

  function string describe();
    return $sformatf(
        "job %0d idx %0d %0dx%0dx%0d in %0d out %0d ta %0d tb %0d relu %0d cin %0d cs %0d bias %0d fence %0d a %h/%0d b %h/%0d c %h/%0d",
        number,
        ring_index,
        m,
        n,
        k,
        in_format,
        out_format,
        transpose_a,
        transpose_b,
        relu,
        c_input,
        column_scale,
        bias,
        fence,
        a_base,
        a_stride,
        b_base,
        b_stride,
        c_base,
        c_stride
    );
  endfunction

  // element and row geometry
  function int unsigned out_bytes();
    case (out_format)
      3'd0, 3'd1: return 4;
      3'd2: return 2;
      default: return 1;
    endcase
  endfunction

  function longint unsigned row_bytes_of(longint unsigned elements);
    if (in_format == 3'd3) return (elements + 1) / 2;
    return elements;
  endfunction

  function longint unsigned a_rows();
    return transpose_a ? k : m;
  endfunction

  function longint unsigned a_row_bytes();
    return row_bytes_of(transpose_a ? m : k);
  endfunction

  function longint unsigned b_rows();
    return transpose_b ? n : k;
  endfunction

  function longint unsigned b_row_bytes();
    return row_bytes_of(transpose_b ? k : n);
  endfunction

  function longint unsigned c_row_bytes();
    return longint'(n) * out_bytes();
  endfunction

  function longint unsigned groups();
    return (k + 31) / 32;
  endfunction

  function longint unsigned c_address(int unsigned row, int unsigned column);
    return c_base + longint'(row) * c_stride + longint'(column) * out_bytes();
  endfunction

  // stored byte of element (row, column) of A (M x K) or B (K x N), and for
  // MXFP4 whether the element is its upper nibble
  function longint unsigned operand_address(bit is_b, int unsigned row, int unsigned column,
                                            output bit upper);
    longint unsigned stored_row;
    longint unsigned position;
    if (is_b ? transpose_b : transpose_a) begin
      stored_row = column;
      position   = row;
    end else begin
      stored_row = row;
      position   = column;
    end
    upper = position[0];
    if (in_format == 3'd3) position = position / 2;
    return (is_b ? b_base : a_base) + stored_row * (is_b ? b_stride : a_stride) + position;
  endfunction

  // epilogue steps by bit: ReLU, C input, column scale, bias
  function void set_epilogue(bit [3:0] steps);
    relu = steps[0];
    c_input = steps[1];
    column_scale = steps[2];
    bias = steps[3];
  endfunction

  // descriptor words
  function bit [31:0] control();
    bit [31:0] word;
    word = reserved_bits;
    word[2:0] = in_format;
    word[6:4] = out_format;
    word[8] = transpose_a;
    word[9] = transpose_b;
    word[10] = relu;
    word[11] = c_input;
    word[12] = column_scale;
    word[13] = bias;
    word[14] = fence;
    return word;
  endfunction

  function bit [31:0] word(int index);
    case (index)
      0: return control();
      1: return {n[15:0], m[15:0]};
      2: return {a_base[47:32], k[15:0]};
      3: return a_base[31:0];
      4: return a_stride;
      5: return b_base[31:0];
      6: return {c_base[47:32], b_base[47:32]};
      7: return c_base[31:0];
      8: return b_stride;
      9: return c_stride;
      10: return a_scale_base[31:0];
      11: return {b_scale_base[47:32], a_scale_base[47:32]};
      12: return b_scale_base[31:0];
      13: return column_scale_base[31:0];
      14: return {bias_base[47:32], column_scale_base[47:32]};
      default: return bias_base[31:0];
    endcase
  endfunction

  function void write_descriptor(mem_image image, longint unsigned addr);
    for (int w = 0; w < 16; w++) image.set32(addr + 4 * w, word(w));
  endfunction

  function void read_descriptor(mem_image image, longint unsigned addr);
    bit [31:0] words[16];
    for (int w = 0; w < 16; w++) words[w] = image.get32(addr + 4 * w);
    in_format = words[0][2:0];
    out_format = words[0][6:4];
    transpose_a = words[0][8];
    transpose_b = words[0][9];
    relu = words[0][10];
    c_input = words[0][11];
    column_scale = words[0][12];
    bias = words[0][13];
    fence = words[0][14];
    reserved_bits = words[0] & 32'hFFFF_8088;
    m = words[1][15:0];
    n = words[1][31:16];
    k = words[2][15:0];
    a_base = {words[2][31:16], words[3]};
    a_stride = words[4];
    b_base = {words[6][15:0], words[5]};
    c_base = {words[6][31:16], words[7]};
    b_stride = words[8];
    c_stride = words[9];
    a_scale_base = {words[11][15:0], words[10]};
    b_scale_base = {words[11][31:16], words[12]};
    column_scale_base = {words[14][15:0], words[13]};
    bias_base = {words[14][31:16], words[15]};
  endfunction
endclass
