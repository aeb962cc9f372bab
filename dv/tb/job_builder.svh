class job_builder;
  mem_image image;
  longint unsigned next_free;
  bit unaligned;
  int jobs_made;

  function new(mem_image image, longint unsigned start);
    this.image = image;
    next_free  = start;
  endfunction

  // regions never share a 32-byte beat, so a burst of one job's C can
  // only strobe bytes of that C
  function longint unsigned allocate(longint unsigned bytes, int offset = -1);
    longint unsigned addr;
    addr = ((next_free + 64 + $urandom_range(4) * 32) & ~64'd31);
    if (offset >= 0) addr += offset;
    else if (unaligned) addr += $urandom_range(31);
    next_free = addr + bytes + 64;
    return addr;
  endfunction

  // a page-crossing base puts the end of the first row past a 4 KiB line
  function longint unsigned allocate_placed(longint unsigned bytes, placement_e placement,
                                            longint unsigned row_bytes);
    longint unsigned addr;
    longint unsigned tail;
    case (placement)
      PLACE_ALIGNED:   return allocate(bytes, 0);
      PLACE_UNALIGNED: return allocate(bytes, $urandom_range(1, 31));
      default: begin
        if (row_bytes < 2) return allocate(bytes, $urandom_range(31));
        tail = $urandom_range(1, row_bytes > 4095 ? 4095 : row_bytes - 1);
        addr = ((next_free + 64 + 4095) & ~64'd4095) + 4096 - tail;
        next_free = addr + bytes + 64;
        return addr;
      end
    endcase
  endfunction

  function longint unsigned allocate_in_page(longint unsigned bytes, int offset);
    longint unsigned addr;
    addr = ((next_free + 64 + 4095) & ~64'd4095) + offset;
    next_free = addr + bytes + 64;
    return addr;
  endfunction

  // a randomized job placed and filled, with its special values
  function void place_random(job j);
    longint unsigned a_extent;
    longint unsigned b_extent;
    longint unsigned c_extent;
    j.number = jobs_made++;
    a_extent = (j.a_rows() - 1) * j.a_stride + j.a_row_bytes();
    b_extent = (j.b_rows() - 1) * j.b_stride + j.b_row_bytes();
    c_extent = (longint'(j.m) - 1) * j.c_stride + j.c_row_bytes();
    if (j.a_page_offset >= 0) j.a_base = allocate_in_page(a_extent, j.a_page_offset);
    else j.a_base = allocate_placed(a_extent, j.a_placement, j.a_row_bytes());
    if (j.b_page_offset >= 0) j.b_base = allocate_in_page(b_extent, j.b_page_offset);
    else j.b_base = allocate_placed(b_extent, j.b_placement, j.b_row_bytes());
    if (j.c_page_offset >= 0) j.c_base = allocate_in_page(c_extent, j.c_page_offset);
    else j.c_base = allocate_placed(c_extent, j.c_placement, j.c_row_bytes());
    place(j);
    case (j.value_mix)
      VALUES_SPECIAL: sprinkle_special(j);
      VALUES_LARGE: begin
        mix_operand(j, 0, 1);
        mix_operand(j, 1, 1);
        if (j.in_format == 3'd3) begin
          for (longint unsigned i = 0; i < j.groups() * j.m; i++)
          if ($urandom_range(3) == 0) image.set(j.a_scale_base + i, 8'($urandom_range(200, 150)));
          for (longint unsigned i = 0; i < j.groups() * j.n; i++)
          if ($urandom_range(3) == 0) image.set(j.b_scale_base + i, 8'($urandom_range(254, 180)));
        end
        if (j.column_scale)
          for (int unsigned i = 0; i < j.n; i++)
          if ($urandom_range(3) == 0)
            image.set32(j.column_scale_base + 4 * i, random_fp32(90, 127));
      end
      VALUES_SMALL: begin
        mix_operand(j, 0, 0);
        mix_operand(j, 1, 0);
        if (j.in_format == 3'd3) begin
          for (longint unsigned i = 0; i < j.groups() * j.m; i++)
          if ($urandom_range(1) == 0) image.set(j.a_scale_base + i, 8'($urandom_range(40)));
          for (longint unsigned i = 0; i < j.groups() * j.n; i++)
          if ($urandom_range(1) == 0) image.set(j.b_scale_base + i, 8'($urandom_range(60)));
        end
        if (j.column_scale)
          for (int unsigned i = 0; i < j.n; i++)
          if ($urandom_range(3) == 0)
            image.set32(j.column_scale_base + 4 * i, random_fp32(-126, -100));
      end
      default: ;
    endcase
  endfunction

  function bit [7:0] special_code(bit [2:0] format);
    case (format)
      3'd1: return pick({8'h7F, 8'hFF, 8'h00, 8'h80, 8'h01, 8'h87, 8'h7E, 8'hFE});
      3'd2: return pick({8'h7C, 8'hFC, 8'h7D, 8'hFF, 8'h00, 8'h80, 8'h01, 8'h7B});
      3'd3: return pick({8'h0, 8'h8, 8'h1, 8'h9, 8'h7, 8'hF, 8'h7, 8'hF});
      default: return pick({8'h80, 8'h7F, 8'h80, 8'h81, 8'h00, 8'h7F, 8'h80, 8'h7F});
    endcase
  endfunction

  function bit [7:0] pick(bit [63:0] codes);
    return codes[8*$urandom_range(7)+:8];
  endfunction

  function bit [7:0] large_code(bit [2:0] format);
    bit [7:0] code;
    code = {1'($urandom), 7'h00};
    case (format)
      3'd1: code[6:0] = 7'($urandom_range(8'h7E, 8'h70));
      3'd2: code[6:0] = 7'($urandom_range(8'h7B, 8'h70));
      3'd3: code = {4'h0, code[7], 3'($urandom_range(7, 6))};
      default:
      code = $urandom_range(1) ? 8'h80 + 8'($urandom_range(3)) : 8'h7F - 8'($urandom_range(3));
    endcase
    return code;
  endfunction

  function bit [7:0] small_code(bit [2:0] format);
    bit [7:0] code;
    code = {1'($urandom), 7'h00};
    case (format)
      3'd1: code[6:0] = 7'($urandom_range(7));
      3'd2: code[6:0] = 7'($urandom_range(3));
      3'd3: code = {4'h0, code[7], 3'($urandom_range(1))};
      default: code = 8'($urandom_range(2)) - 8'd1;
    endcase
    return code;
  endfunction

  // a quarter of the elements at the largest magnitudes, or half of them
  // zero or subnormal
  function void mix_operand(job j, bit is_b, bit large_values);
    int unsigned rows;
    int unsigned columns;
    rows = is_b ? j.k : j.m;
    columns = is_b ? j.n : j.k;
    for (int unsigned row = 0; row < rows; row++) begin
      for (int unsigned column = 0; column < columns; column++) begin
        if (large_values && $urandom_range(3) == 0)
          set_element(j, is_b, row, column, large_code(j.in_format));
        else if (!large_values && $urandom_range(1) == 0)
          set_element(j, is_b, row, column, small_code(j.in_format));
      end
    end
  endfunction

  // a few NaN, infinity, zero, subnormal and extreme operands, scales and C
  // elements
  function void sprinkle_special(job j);
    repeat ($urandom_range(
        1, 3
    ))
    set_a(j, $urandom_range(j.m - 1), $urandom_range(j.k - 1), special_code(j.in_format));
    repeat ($urandom_range(
        1, 3
    ))
    set_b(j, $urandom_range(j.k - 1), $urandom_range(j.n - 1), special_code(j.in_format));
    if (j.in_format == 3'd3) begin
      image.set(j.a_scale_base + $urandom_range(j.groups() * j.m - 1), pick(
                {8'hFF, 8'h00, 8'hFE, 8'h01, 8'hFF, 8'h00, 8'hFE, 8'h7F}));
      image.set(j.b_scale_base + $urandom_range(j.groups() * j.n - 1), pick(
                {8'hFF, 8'h00, 8'hFE, 8'h01, 8'hFF, 8'h00, 8'hFE, 8'h7F}));
    end
    if (j.c_input) begin
      repeat ($urandom_range(
          1, 3
      )) begin
        bit [31:0] value;
        longint unsigned addr;
        addr = j.c_address($urandom_range(j.m - 1), $urandom_range(j.n - 1));
        case (j.out_format)
          3'd0:
          value = pick({8'h7F, 8'hFF, 8'h00, 8'h80, 8'h7F, 8'hFF, 8'h00, 8'h80}) << 24 |
              ($urandom_range(1) ? 32'h0080_0000 : 32'h0040_0000);
          3'd1: value = $urandom_range(1) ? 32'h7FFF_FFF0 : 32'h8000_0010;
          3'd2: value = $urandom_range(1) ? 32'h7F80 : 32'hFFC1;
          3'd3: value = $urandom_range(1) ? 32'h7F : 32'hFE;
          default: value = $urandom_range(1) ? 32'h7F : 32'h80;
        endcase
        for (int i = 0; i < j.out_bytes(); i++) image.set(addr + i, value[8*i+:8]);
      end
    end
  endfunction

  function job create(int unsigned m, int unsigned n, int unsigned k, bit [2:0] in_format = 0,
                      bit [2:0] out_format = 1);
    job j;
    j = new();
    j.number = jobs_made++;
    j.m = m;
    j.n = n;
    j.k = k;
    j.in_format = in_format;
    j.out_format = out_format;
    return j;
  endfunction

  function job create_placed(int unsigned m, int unsigned n, int unsigned k,
                            bit [2:0] in_format = IN_INT8, bit [2:0] out_format = OUT_INT32,
                            bit [3:0] epilogue = 4'b0000);
    job j;
    j = create(m, n, k, in_format, out_format);
    j.set_epilogue(epilogue);
    place(j);
    return j;
  endfunction

  function bit [7:0] random_code(bit [2:0] format);
    bit [7:0] code;
    code = 8'($urandom);
    case (format)
      3'd1: if (code[6:0] == 7'h7F) code[0] = 0;
      3'd2: if (code[6:2] == 5'h1F) code[6] = 0;
      3'd3: code[7:4] = 0;
      default: ;
    endcase
    return code;
  endfunction

  function void fill_operand(bit [2:0] format, longint unsigned base, longint unsigned rows,
                             longint unsigned stride, longint unsigned row_bytes);
    for (longint unsigned row = 0; row < rows; row++) begin
      for (longint unsigned i = 0; i < row_bytes; i++) begin
        bit [7:0] value;
        value = random_code(format);
        if (format == 3'd3) value[7:4] = 4'($urandom);
        image.set(base + row * stride + i, value);
      end
    end
  endfunction

  function bit [31:0] random_fp32(int low_exponent, int high_exponent);
    return {
      1'($urandom), 8'($urandom_range(high_exponent + 127, low_exponent + 127)), 23'($urandom)
    };
  endfunction

  function bit [31:0] random_c_element(bit [2:0] out_format);
    bit [31:0] value;
    value = random_fp32(-4, 12);
    case (out_format)
      3'd0: return value;
      3'd1: return $urandom;
      3'd2: return {16'h0, value[31:16]};
      3'd3: return {24'h0, random_code(1)};
      default: return {24'h0, 8'($urandom)};
    endcase
  endfunction

  // strides of zero become natural ones
  function void place(job j);
    longint unsigned extent;
    if (j.a_stride == 0) j.a_stride = 32'(j.a_row_bytes());
    if (j.b_stride == 0) j.b_stride = 32'(j.b_row_bytes());
    if (j.c_stride == 0) j.c_stride = 32'(j.c_row_bytes());

    extent = (j.a_rows() - 1) * j.a_stride + j.a_row_bytes();
    if (j.a_base == 0) j.a_base = allocate(extent);
    fill_operand(j.in_format, j.a_base, j.a_rows(), j.a_stride, j.a_row_bytes());

    extent = (j.b_rows() - 1) * j.b_stride + j.b_row_bytes();
    if (j.b_base == 0) j.b_base = allocate(extent);
    fill_operand(j.in_format, j.b_base, j.b_rows(), j.b_stride, j.b_row_bytes());

    extent = (longint'(j.m) - 1) * j.c_stride + j.c_row_bytes();
    if (j.c_base == 0) j.c_base = allocate(extent);
    for (int unsigned row = 0; row < j.m; row++) begin
      for (int unsigned column = 0; column < j.n; column++) begin
        bit [31:0] value;
        value = random_c_element(j.out_format);
        for (int i = 0; i < j.out_bytes(); i++)
        image.set(j.c_address(row, column) + i, value[8*i+:8]);
      end
    end

    if (j.in_format == 3'd3) begin
      if (j.a_scale_base == 0) j.a_scale_base = allocate(j.groups() * j.m);
      if (j.b_scale_base == 0) j.b_scale_base = allocate(j.groups() * j.n);
      for (longint unsigned i = 0; i < j.groups() * j.m; i++)
      image.set(j.a_scale_base + i, 8'($urandom_range(132, 122)));
      for (longint unsigned i = 0; i < j.groups() * j.n; i++)
      image.set(j.b_scale_base + i, 8'($urandom_range(132, 122)));
    end
    if (j.column_scale) begin
      if (j.column_scale_base == 0) j.column_scale_base = allocate(4 * j.n);
      for (int unsigned i = 0; i < j.n; i++)
      image.set32(j.column_scale_base + 4 * i, random_fp32(-6, 2));
    end
    if (j.bias) begin
      if (j.bias_base == 0) j.bias_base = allocate(4 * j.n);
      for (int unsigned i = 0; i < j.n; i++) image.set32(j.bias_base + 4 * i, random_fp32(-4, 10));
    end
  endfunction

  // single elements for special-value tests
  function void set_a(job j, int unsigned row, int unsigned step, bit [7:0] code);
    set_element(j, 0, row, step, code);
  endfunction

  function void set_b(job j, int unsigned step, int unsigned column, bit [7:0] code);
    set_element(j, 1, step, column, code);
  endfunction

  function void set_element(job j, bit is_b, int unsigned row_index, int unsigned column_index,
                            bit [7:0] code);
    longint unsigned addr;
    bit [7:0] value;
    bit upper;
    addr = j.operand_address(is_b, row_index, column_index, upper);
    if (j.in_format != 3'd3) begin
      image.set(addr, code);
      return;
    end
    value = image.get(addr);
    if (upper) value[7:4] = code[3:0];
    else value[3:0] = code[3:0];
    image.set(addr, value);
  endfunction
endclass
