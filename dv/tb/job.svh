class job;
  // descriptor fields
  bit [2:0] in_format;
  bit [2:0] out_format;
  bit transpose_a;
  bit transpose_b;
  bit relu;
  bit c_input;
  bit column_scale;
  bit bias;
  bit fence;
  bit [31:0] reserved_bits;
  int unsigned m;
  int unsigned n;
  int unsigned k;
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
