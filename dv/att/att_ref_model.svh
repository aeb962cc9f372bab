typedef enum bit [1:0] {
  CLASS_FINITE,
  CLASS_POS_INF,
  CLASS_NEG_INF,
  CLASS_NAN
} value_class_e;

typedef struct {
  bit sign;
  int sig;
  int exponent;
  value_class_e kind;
} element_t;

// vectors of one job in block floating point
class att_block_vector;
  int values[];
  int exponent;
  bit any_nan;
  bit any_inf;
endclass

class att_ref_model;
  static int exp2_table[65];
  static int rcp_table[128];
  static bit tables_ready;

  // a job's row state, for the trace
  static bit trace;

  static function void build_tables();
    if (tables_ready) return;
    for (int i = 0; i <= 64; i++) exp2_table[i] = $rtoi($pow(2.0, 20.0 - i / 64.0) + 0.5);
    for (int j = 0; j < 128; j++) rcp_table[j] = ((1 << 25) + 257 + 2 * j) / (2 * (257 + 2 * j));
    tables_ready = 1;
  endfunction

  // element decoding
  static function int mantissa_bits(kv_format_e format);
    return format == KV_BF16 ? 7 : format == KV_E4M3 ? 3 : 2;
  endfunction

  static function int bias(kv_format_e format);
    return format == KV_BF16 ? 127 : format == KV_E4M3 ? 7 : 15;
  endfunction

  static function element_t decode(bit [15:0] code, kv_format_e format);
    element_t element;
    int m;
    int field;
    int fraction;
    int top;
    m = mantissa_bits(format);
    case (format)
      KV_BF16: begin
        element.sign = code[15];
        field = code[14:7];
        fraction = code[6:0];
        top = 255;
      end
      KV_E4M3: begin
        element.sign = code[7];
        field = code[6:3];
        fraction = code[2:0];
        top = -1;
      end
      default: begin
        element.sign = code[7];
        field = code[6:2];
        fraction = code[1:0];
        top = 31;
      end
    endcase
    element.kind = CLASS_FINITE;
    if (format == KV_E4M3 && field == 15 && fraction == 7) element.kind = CLASS_NAN;
    if (field == top) begin
      if (fraction != 0) element.kind = CLASS_NAN;
      else element.kind = element.sign ? CLASS_NEG_INF : CLASS_POS_INF;
    end
    element.sig = field != 0 ? fraction + (1 << m) : fraction;
    element.exponent = field > 1 ? field : 1;
    return element;
  endfunction

  static function bit is_zero(element_t element);
    return element.kind == CLASS_FINITE && element.sig == 0;
  endfunction

  // a vector to 16-bit integers on the largest exponent of its finite
  // nonzero elements
  static function att_block_vector to_block(element_t elements[], kv_format_e format);
    att_block_vector vector;
    int top;
    int m;
    vector = new();
    vector.values = new[elements.size()];
    m = mantissa_bits(format);
    top = 1;
    foreach (elements[i]) begin
      if (elements[i].kind == CLASS_NAN) vector.any_nan = 1;
      if (elements[i].kind == CLASS_POS_INF || elements[i].kind == CLASS_NEG_INF)
        vector.any_inf = 1;
      if (elements[i].kind == CLASS_FINITE && elements[i].sig != 0 && elements[i].exponent > top)
        top = elements[i].exponent;
    end
    foreach (elements[i]) begin
      int shift;
      int magnitude;
      vector.values[i] = 0;
      if (elements[i].kind != CLASS_FINITE) continue;
      shift = top - elements[i].exponent;
      magnitude = shift >= 31 ? 0 : (elements[i].sig << (14 - m)) >>> shift;
      vector.values[i] = elements[i].sign ? -magnitude : magnitude;
    end
    vector.exponent = top - bias(format);
    return vector;
  endfunction

  static function bit [15:0] read_code(mem_image image, longint unsigned row, int unsigned index,
                                       kv_format_e format);
    if (format == KV_BF16) return {image.get(row + 2 * index + 1), image.get(row + 2 * index)};
    return {8'h0, image.get(row + index)};
  endfunction

  static function void read_row(mem_image image, longint unsigned row, int unsigned dim,
                                kv_format_e format, ref element_t elements[]);
    elements = new[dim];
    for (int unsigned i = 0; i < dim; i++) elements[i] = decode(read_code(image, row, i, format), format);
  endfunction

  // 2^(x - y) for y >= x, in 16 fraction bits
  static function int exp2(bit [31:0] y, bit [31:0] x);
    bit [31:0] d;
    longint mantissa;
    int exponent;
    longint delta;
    int n;
    int f;
    int i;
    int r;
    longint interpolated;
    build_tables();
    if (y == x) return (y == att_fp32::NEG_INF) ? 0 : 1 << 16;
    d = att_fp32::add(y, x ^ 32'h8000_0000);
    if (att_fp32::is_nan(d) || d[31] && !att_fp32::is_zero(d)) begin
      tb_error($sformatf("model: EXP2(%h, %h) with y below x", y, x));
      return 0;
    end
    if (att_fp32::is_inf(d) || !att_fp32::greater(32'h41A0_0000, d)) return 0;
    att_fp32::split(d, mantissa, exponent);
    delta = exponent + 16 >= 0 ? mantissa << (exponent + 16) : mantissa >> -(exponent + 16);
    n = int'(delta >> 16);
    f = int'(delta & 64'hFFFF);
    i = f >> 10;
    r = f & 32'h3FF;
    interpolated = exp2_table[i] - ((longint'(exp2_table[i] - exp2_table[i+1]) * r) >> 10);
    return int'((interpolated + (64'd1 << (n + 3))) >> (n + 4));
  endfunction

  // 1 / l from a table seed and two Newton steps, for a normal positive l
  static function bit [31:0] rcp(bit [31:0] l);
    bit [127:0] x;
    bit [127:0] y;
    bit [127:0] t;
    bit [127:0] u;
    int k;
    int j;
    build_tables();
    if (att_fp32::is_nan(l) || l[31] || l[30:23] == 0 || l[30:23] == 8'hFF) begin
      tb_error($sformatf("model: reciprocal of %h", l));
      return att_fp32::QNAN;
    end
    x = {104'h0, 1'b1, l[22:0]};
    k = int'(l[30:23]) - 127;
    j = int'((x - (128'd1 << 23)) >> 16);
    y = 128'(rcp_table[j]) << 16;
    repeat (2) begin
      t = (x * y) >> 23;
      u = (128'd1 << 33) - t;
      y = (y * u) >> 32;
    end
    return att_fp32::round(0, wide_t'(y), -32 - k);
  endfunction

  // an infinite accumulator keeps its infinity through the correction
  static function bit [31:0] corrected(bit [31:0] value, int c);
    if (att_fp32::is_inf(value)) return value;
    return att_fp32::mul(value, att_fp32::from_integer(c, -16));
  endfunction

  static function bit [31:0] to_output(bit [31:0] value, bit bf16);
    if (att_fp32::is_nan(value)) return bf16 ? 32'h7FC0 : att_fp32::QNAN;
    return bf16 ? {16'h0, att_fp32::to_bf16(value)} : value;
  endfunction

  // validation of the packed descriptor, first matching code
  static function bit [7:0] validate(bit [31:0] w[32]);
    bit [1:0] kv_format;
    bit out_bf16;
    bit partial;
    bit causal;
    bit append;
    int unsigned heads;
    int unsigned tokens;
    bit [1:0] d_code;
    bit [2:0] p_code;
    longint unsigned lseq;
    longint unsigned start;
    longint unsigned length;
    longint unsigned dim;
    longint unsigned row;
    longint unsigned o_row;
    longint unsigned limit;
    longint unsigned table_end;
    longint unsigned bases[$];
    longint unsigned strides[$];
    int high_words[$];
    kv_format = w[0][1:0];
    out_bf16 = w[0][4];
    partial = w[0][5];
    causal = w[0][6];
    append = w[0][7];
    heads = w[1][4:0];
    tokens = w[1][12:8];
    d_code = w[1][17:16];
    p_code = w[1][22:20];
    lseq = w[2][19:0];
    start = w[3][19:0];
    length = w[4][19:0];
    limit = 64'h1_0000_0000_0000;

    // reserved bits and encodings
    high_words = '{9, 11, 13, 17, 21};
    if (partial) high_words.push_back(25);
    if (append) begin
      high_words.push_back(27);
      high_words.push_back(29);
    end
    if ((w[0] & 32'hFFFF_FE0C) != 0 || (w[1] & 32'hFF8C_E0E0) != 0) return 8'h02;
    if ((w[2] & 32'hFFF0_0000) != 0 || (w[3] & 32'hFFF0_0000) != 0) return 8'h02;
    if ((w[4] & 32'hFFF0_0000) != 0 || w[7] != 0 || w[31] != 0) return 8'h02;
    foreach (high_words[i]) if (w[high_words[i]][31:16] != 0) return 8'h02;
    if (kv_format == 3 || d_code == 3 || p_code > 4 || (partial && out_bf16)) return 8'h02;

    // shape and slice
    if (heads == 0 || heads > 16 || tokens == 0 || tokens > 16 || heads * tokens > 16)
      return 8'h01;
    if (lseq == 0 || length == 0 || tokens > lseq || start % 16 != 0 || start + length > lseq)
      return 8'h01;

    // alignment and row lengths
    dim = 64 << d_code;
    row = dim * (kv_format == 0 ? 2 : 1);
    o_row = dim * (out_bf16 ? 2 : 4);
    bases = '{{w[11][15:0], w[10]}, {w[13][15:0], w[12]}, {w[17][15:0], w[16]},
              {w[21][15:0], w[20]}};
    strides = '{w[14], w[15], w[18], w[19], w[22], w[23]};
    if (partial) bases.push_back({w[25][15:0], w[24]});
    if (append) begin
      bases.push_back({w[27][15:0], w[26]});
      bases.push_back({w[29][15:0], w[28]});
      strides.push_back(w[30]);
    end
    foreach (bases[i]) if (bases[i] % 32 != 0) return 8'h03;
    foreach (strides[i]) if (strides[i] % 32 != 0) return 8'h03;
    if (w[8] % 4 != 0) return 8'h03;
    if (w[15] < row || (append && w[30] < row)) return 8'h03;

    // extents
    if ({w[17][15:0], w[16]} + (heads - 1) * longint'(w[18]) + (tokens - 1) * longint'(w[19]) +
        2 * dim > limit)
      return 8'h04;
    if ({w[21][15:0], w[20]} + (heads - 1) * longint'(w[22]) + (tokens - 1) * longint'(w[23]) +
        o_row > limit)
      return 8'h04;
    if (partial && {w[25][15:0], w[24]} + 8 * heads * tokens > limit) return 8'h04;
    if (append) begin
      if ({w[27][15:0], w[26]} + (tokens - 1) * longint'(w[30]) + row > limit) return 8'h04;
      if ({w[29][15:0], w[28]} + (tokens - 1) * longint'(w[30]) + row > limit) return 8'h04;
    end
    table_end = append ? lseq : start + length;
    if ({w[9][15:0], w[8]} + 4 * ((table_end - 1) / (16 << p_code)) + 4 > limit) return 8'h04;

    // a normalized row that sees nothing
    if (!partial && causal && start + tokens > lseq) return 8'h05;
    return 8'h00;
  endfunction

  static function bit [7:0] validate_job(att_job j);
    bit [31:0] w[32];
    for (int i = 0; i < 32; i++) w[i] = j.word(i);
    return validate(w);
  endfunction

  // a page whose rows pass 2^48 fails the job once its entry is read
  static function bit [7:0] check_pages(att_job j, mem_image image);
    for (int unsigned page = j.first_page(); page <= j.last_page(); page++) begin
      bit [31:0] number;
      number = image.get32(j.table_base + 4 * page);
      for (int is_v = 0; is_v < 2; is_v++) begin
        // a 32-bit page number times a 32-bit stride can pass 2^64
        bit [79:0] addr;
        addr = 80'(is_v ? j.v_base : j.k_base) + 80'(number) * 80'(j.page_stride);
        if (addr + 80'(j.page_size() - 1) * 80'(j.token_stride) + 80'(j.row_bytes()) >
            80'h1_0000_0000_0000)
          return 8'h16;
      end
    end
    return 8'h00;
  endfunction

  static function longint unsigned kv_row_address(att_job j, mem_image image, bit is_v,
                                                  int unsigned position);
    bit [31:0] page;
    longint unsigned row;
    if (j.is_appended(position)) return j.new_row_address(is_v, position - (j.lseq - j.tokens));
    page = image.get32(j.table_base + 4 * (position / j.page_size()));
    row = (is_v ? j.v_base : j.k_base) + longint'(page) * j.page_stride +
        longint'(position % j.page_size()) * j.token_stride;
    if (page >= 32'h1_0000) j.far_pages = 1;
    if ((row >> 12) != ((row + j.row_bytes() - 1) >> 12)) j.crosses_4k = 1;
    return row;
  endfunction

  // every O element, and m and l in partial mode
  static function void compute(att_job j, mem_image image);
    int unsigned rows;
    int unsigned dim;
    int unsigned length;
    int unsigned blocks;
    att_block_vector q[];
    att_block_vector k[];
    element_t q_elements[][];
    element_t k_elements[][];
    element_t v_elements[][];
    bit q_nan[];
    bit q_inf[];
    bit k_nan[];
    bit k_inf[];
    bit v_special[];
    int v_values[][];
    int v_exponent[][];

    build_tables();
    rows = j.rows();
    dim = j.dim();
    length = j.length;
    blocks = j.blocks();
    j.expected_o = new[rows * dim];
    j.expected_m = new[rows];
    j.expected_l = new[rows];
    j.row_seen = new[rows];
    j.row_nan = new[rows];

    // queries
    q = new[rows];
    q_elements = new[rows];
    q_nan = new[rows];
    q_inf = new[rows];
    for (int unsigned r = 0; r < rows; r++) begin
      read_row(image, j.q_row_address(r), dim, KV_BF16, q_elements[r]);
      q[r] = to_block(q_elements[r], KV_BF16);
      q_nan[r] = q[r].any_nan;
      q_inf[r] = q[r].any_inf;
    end

    // keys and raw values of the slice
    k = new[length];
    k_elements = new[length];
    v_elements = new[length];
    k_nan = new[length];
    k_inf = new[length];
    v_special = new[length];
    for (int unsigned i = 0; i < length; i++) begin
      read_row(image, kv_row_address(j, image, 0, j.start + i), dim, j.kv_format, k_elements[i]);
      read_row(image, kv_row_address(j, image, 1, j.start + i), dim, j.kv_format, v_elements[i]);
      k[i] = to_block(k_elements[i], j.kv_format);
      k_nan[i] = k[i].any_nan;
      k_inf[i] = k[i].any_inf;
      foreach (v_elements[i][d]) if (v_elements[i][d].kind != CLASS_FINITE) v_special[i] = 1;
    end

    // values per block and dimension, on the slice's positions alone
    v_values = new[length];
    foreach (v_values[i]) v_values[i] = new[dim];
    v_exponent = new[blocks];
    for (int unsigned b = 0; b < blocks; b++) begin
      int unsigned first;
      int unsigned count;
      first = 16 * b;
      count = length - first < 16 ? length - first : 16;
      v_exponent[b] = new[dim];
      for (int unsigned d = 0; d < dim; d++) begin
        element_t column[];
        att_block_vector vector;
        column = new[count];
        for (int unsigned i = 0; i < count; i++) column[i] = v_elements[first+i][d];
        vector = to_block(column, j.kv_format);
        v_exponent[b][d] = vector.exponent;
        for (int unsigned i = 0; i < count; i++) v_values[first+i][d] = vector.values[i];
      end
    end

    for (int unsigned r = 0; r < rows; r++) begin
      bit [31:0] scores[];
      bit visible[];
      bit any_visible;
      bit row_nan;
      bit all_minus_inf;
      bit seen;
      bit [31:0] m;
      bit [31:0] l;
      bit [31:0] acc[];

      // scores of the visible positions
      scores = new[length];
      visible = new[length];
      any_visible = 0;
      row_nan = 0;
      all_minus_inf = 1;
      for (int unsigned i = 0; i < length; i++) begin
        visible[i] = j.sees(r, j.start + i);
        if (!visible[i]) continue;
        any_visible = 1;
        scores[i] = score(q[r], k[i], q_elements[r], k_elements[i], q_nan[r] || k_nan[i],
                          q_inf[r] || k_inf[i], j.scale);
        if (att_fp32::is_nan(scores[i]) || scores[i] == att_fp32::POS_INF) row_nan = 1;
        if (scores[i] != att_fp32::NEG_INF) all_minus_inf = 0;
      end
      if (any_visible && all_minus_inf) row_nan = 1;
      j.row_seen[r] = any_visible;
      j.row_nan[r]  = row_nan;

      if (!any_visible) begin
        for (int unsigned d = 0; d < dim; d++) j.expected_o[r*dim+d] = 0;
        j.expected_m[r] = att_fp32::NEG_INF;
        j.expected_l[r] = 0;
        continue;
      end
      if (row_nan) begin
        for (int unsigned d = 0; d < dim; d++)
        j.expected_o[r*dim+d] = to_output(att_fp32::QNAN, j.out_bf16);
        j.expected_m[r] = att_fp32::QNAN;
        j.expected_l[r] = att_fp32::QNAN;
        continue;
      end

      // online softmax and values, block by block
      seen = 0;
      m = att_fp32::NEG_INF;
      l = 0;
      acc = new[dim];
      for (int unsigned b = 0; b < blocks; b++) begin
        int unsigned first;
        int unsigned count;
        bit any;
        bit [31:0] block_max;
        bit [31:0] new_max;
        int p[16];
        int c;
        longint psum;
        bit [31:0] new_l;
        bit block_special;
        first = 16 * b;
        count = length - first < 16 ? length - first : 16;
        any = 0;
        block_max = att_fp32::NEG_INF;
        block_special = 0;
        for (int unsigned i = first; i < first + count; i++) begin
          if (!visible[i]) continue;
          any = 1;
          if (v_special[i]) block_special = 1;
          if (scores[i] != att_fp32::NEG_INF && (block_max == att_fp32::NEG_INF ||
                                                 att_fp32::greater(scores[i], block_max)))
            block_max = scores[i];
        end
        if (!any) continue;
        if (!seen) new_max = block_max;
        else new_max = att_fp32::greater(block_max, m) ? block_max : m;
        psum = 0;
        for (int unsigned i = 0; i < 16; i++) begin
          p[i] = 0;
          if (i >= count || !visible[first+i]) continue;
          if (scores[first+i] == att_fp32::NEG_INF) continue;
          p[i] = exp2(new_max, scores[first+i]);
          psum += p[i];
        end
        c = seen ? exp2(new_max, m) : 0;
        if (!seen) new_l = att_fp32::from_integer(psum, -16);
        else
          new_l = att_fp32::add(att_fp32::mul(l, att_fp32::from_integer(c, -16)),
                                att_fp32::from_integer(psum, -16));
        if (trace)
          tb_info($sformatf(
                  "model job %0d row %0d block %0d: max %h -> %h, c %0d, psum %0d, l %h -> %h",
                  j.number,
                  r,
                  b,
                  m,
                  new_max,
                  c,
                  psum,
                  l,
                  new_l
                  ));
        for (int unsigned d = 0; d < dim; d++) begin
          bit [31:0] block_sum;
          longint pv;
          pv = 0;
          for (int unsigned i = 0; i < count; i++) pv += longint'(p[i]) * v_values[first+i][d];
          block_sum = att_fp32::from_integer(pv, v_exponent[b][d] - 30);
          if (block_special) block_sum = special_sum(block_sum, v_elements, visible, scores, first,
                                                     count, d);
          if (!seen) acc[d] = block_sum;
          else acc[d] = att_fp32::add(corrected(acc[d], c), block_sum);
        end
        m = new_max;
        l = new_l;
        seen = 1;
      end

      // output
      j.expected_m[r] = m;
      j.expected_l[r] = l;
      if (j.partial) begin
        for (int unsigned d = 0; d < dim; d++)
        j.expected_o[r*dim+d] = to_output(att_fp32::mul(acc[d], j.v_scale), 0);
      end else begin
        bit [31:0] factor;
        factor = att_fp32::mul(j.v_scale, rcp(l));
        for (int unsigned d = 0; d < dim; d++)
        j.expected_o[r*dim+d] = to_output(att_fp32::mul(acc[d], factor), j.out_bf16);
      end
    end
  endfunction

  // one score, with the special cases of its products
  static function bit [31:0] score(att_block_vector q, att_block_vector k, element_t q_elements[],
                                   element_t k_elements[], bit any_nan, bit any_inf,
                                   bit [31:0] scale);
    longint dot;
    bit [31:0] s1;
    if (any_nan) return att_fp32::QNAN;
    if (any_inf) begin
      bit positive;
      bit negative;
      positive = 0;
      negative = 0;
      foreach (q_elements[d]) begin
        bit q_infinite;
        bit k_infinite;
        q_infinite = q_elements[d].kind == CLASS_POS_INF || q_elements[d].kind == CLASS_NEG_INF;
        k_infinite = k_elements[d].kind == CLASS_POS_INF || k_elements[d].kind == CLASS_NEG_INF;
        if ((q_infinite && is_zero(k_elements[d])) || (k_infinite && is_zero(q_elements[d])))
          return att_fp32::QNAN;
        if (q_infinite || k_infinite) begin
          if (q_elements[d].sign ^ k_elements[d].sign) negative = 1;
          else positive = 1;
        end
      end
      if (positive && negative) return att_fp32::QNAN;
      if (positive || negative)
        return att_fp32::mul(negative ? att_fp32::NEG_INF : att_fp32::POS_INF, scale);
    end
    dot = 0;
    foreach (q.values[d]) dot += longint'(q.values[d]) * k.values[d];
    s1 = att_fp32::from_integer(dot, q.exponent + k.exponent - 28);
    return att_fp32::mul(s1, scale);
  endfunction

  // NaN and infinities among the visible values of one dimension of a block
  static function bit [31:0] special_sum(bit [31:0] block_sum, element_t v_elements[][],
                                         bit visible[], bit [31:0] scores[], int unsigned first,
                                         int unsigned count, int unsigned d);
    bit positive;
    bit negative;
    positive = 0;
    negative = 0;
    for (int unsigned i = first; i < first + count; i++) begin
      value_class_e kind;
      if (!visible[i]) continue;
      kind = v_elements[i][d].kind;
      if (kind == CLASS_NAN) return att_fp32::QNAN;
      if (kind == CLASS_FINITE) continue;
      if (scores[i] == att_fp32::NEG_INF) return att_fp32::QNAN;
      if (kind == CLASS_POS_INF) positive = 1;
      else negative = 1;
    end
    if (positive && negative) return att_fp32::QNAN;
    if (positive) return att_fp32::POS_INF;
    if (negative) return att_fp32::NEG_INF;
    return block_sum;
  endfunction
endclass
