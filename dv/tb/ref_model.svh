class ref_model;
  localparam bit [31:0] Fp32Nan = 32'h7FC0_0000;
  localparam bit [31:0] Fp32PosInf = 32'h7F80_0000;
  localparam bit [31:0] Fp32NegInf = 32'hFF80_0000;
  localparam longint unsigned AddrLimit = 64'h0001_0000_0000_0000;

  // validation in the order of the error codes
  static function bit [7:0] validate(job j);
    longint unsigned groups;
    if (j.m == 0 || j.n == 0 || j.k == 0) return 8'h01;
    if (j.in_format > 3 || j.out_format > 4 || j.reserved_bits != 0) return 8'h02;
    if (longint'(j.c_stride) < j.c_row_bytes()) return 8'h03;
    if (past_limit(j.a_base, j.a_rows(), j.a_stride, j.a_row_bytes())) return 8'h04;
    if (past_limit(j.b_base, j.b_rows(), j.b_stride, j.b_row_bytes())) return 8'h04;
    if (past_limit(j.c_base, j.m, j.c_stride, j.c_row_bytes())) return 8'h04;
    groups = j.groups();
    if (j.in_format == 3) begin
      if (j.a_scale_base + groups * j.m > AddrLimit) return 8'h04;
      if (j.b_scale_base + groups * j.n > AddrLimit) return 8'h04;
    end
    if (j.column_scale && j.column_scale_base + 4 * longint'(j.n) > AddrLimit) return 8'h04;
    if (j.bias && j.bias_base + 4 * longint'(j.n) > AddrLimit) return 8'h04;
    return 8'h00;
  endfunction

  static function bit past_limit(longint unsigned base, longint unsigned rows,
                                 longint unsigned stride, longint unsigned row_bytes);
    return base + (rows - 1) * stride + row_bytes > AddrLimit;
  endfunction

  // element decoding, value = mantissa * 2^exponent
  static function void decode(bit [2:0] format, bit [7:0] code, output longint mantissa,
                              output int exponent, output bit is_nan, output bit is_inf);
    bit sign;
    int field;
    is_nan = 0;
    is_inf = 0;
    case (format)
      3'd0: begin
        mantissa = longint'($signed(code));
        exponent = 0;
        return;
      end
      3'd1: begin
        sign  = code[7];
        field = code[6:3];
        if (code[6:0] == 7'h7F) is_nan = 1;
        mantissa = (field == 0) ? code[2:0] : (8 + code[2:0]);
        exponent = (field == 0) ? -9 : field - 10;
      end
      3'd2: begin
        sign  = code[7];
        field = code[6:2];
        if (field == 31) begin
          is_nan = code[1:0] != 0;
          is_inf = code[1:0] == 0;
        end
        mantissa = (field == 0) ? code[1:0] : (4 + code[1:0]);
        exponent = (field == 0) ? -16 : field - 17;
      end
      default: begin
        sign = code[3];
        field = code[2:1];
        mantissa = (field == 0) ? code[0] : (2 + code[0]);
        exponent = (field == 0) ? -1 : field - 2;
      end
    endcase
    if (sign) mantissa = -mantissa;
  endfunction

  static function int group_lsb(bit [2:0] format);
    case (format)
      3'd0: return 0;
      3'd1: return -18;
      3'd2: return -16;
      default: return -2;
    endcase
  endfunction

  // round mag >> shift to nearest even, shift may exceed the width
  static function longint unsigned shift_round(longint unsigned mag, int shift);
    longint unsigned kept;
    longint unsigned rest;
    longint unsigned half;
    if (shift <= 0) return mag << (-shift);
    if (shift > 64) return 0;
    if (shift == 64) return (mag > 64'h8000_0000_0000_0000) ? 1 : 0;
    kept = mag >> shift;
    rest = mag & ((64'd1 << shift) - 1);
    half = 64'd1 << (shift - 1);
    if (rest > half || (rest == half && kept[0])) kept++;
    return kept;
  endfunction

  static function int msb_index(longint unsigned value);
    for (int i = 63; i >= 0; i--) if (value[i]) return i;
    return -1;
  endfunction

  // sign * mag * 2^exponent rounded once to fp32
  static function bit [31:0] fp32_round(bit sign, longint unsigned mag, int exponent);
    int top;
    int unbiased;
    longint unsigned kept;
    int shift;
    if (mag == 0) return {sign, 31'h0};
    top = msb_index(mag);
    unbiased = top + exponent;
    if (unbiased > 127) return {sign, 31'h7F80_0000};
    if (unbiased >= -126) begin
      shift = top - 23;
      kept  = shift_round(mag, shift);
      if (kept[24]) begin
        kept = kept >> 1;
        unbiased++;
      end
      if (unbiased > 127) return {sign, 31'h7F80_0000};
      return {sign, 8'(unbiased + 127), kept[22:0]};
    end
    shift = -149 - exponent;
    kept  = shift_round(mag, shift);
    // a carry into bit 23 lands in the exponent field as the smallest normal
    return {sign, 31'(kept)};
  endfunction

  static function real fp32_to_real(bit [31:0] f);
    bit [63:0] d;
    longint unsigned mantissa;
    int exponent;
    if (f[30:23] == 8'hFF) begin
      d = {f[31], 11'h7FF, f[22:0] != 0, 51'h0};
      return $bitstoreal(d);
    end
    if (f[30:0] == 0) return $bitstoreal({f[31], 63'h0});
    mantissa = f[22:0];
    exponent = f[30:23];
    if (exponent == 0) begin
      exponent = 1;
      while (!mantissa[23]) begin
        mantissa = mantissa << 1;
        exponent--;
      end
    end else mantissa = mantissa | 64'h80_0000;
    d = {f[31], 11'(exponent - 127 + 1023), mantissa[22:0], 29'h0};
    return $bitstoreal(d);
  endfunction

  static function bit [31:0] real_to_fp32(real r);
    bit [63:0] d;
    longint unsigned mantissa;
    int exponent;
    d = $realtobits(r);
    if (d[62:52] == 11'h7FF) return d[51:0] != 0 ? Fp32Nan : {d[63], 31'h7F80_0000};
    if (d[62:0] == 0) return {d[63], 31'h0};
    mantissa = {12'h0, d[51:0]};
    exponent = d[62:52];
    if (exponent == 0) exponent = 1;
    else mantissa = mantissa | (64'd1 << 52);
    return fp32_round(d[63], mantissa, exponent - 1075);
  endfunction

  static function bit fp32_is_nan(bit [31:0] f);
    return f[30:23] == 8'hFF && f[22:0] != 0;
  endfunction

  // a sum of two fp32 values is exact enough in double that rounding it
  // again to fp32 equals a single rounding (53 >= 2 * 24 + 2)
  static function bit [31:0] fp32_add(bit [31:0] a, bit [31:0] b);
    if (fp32_is_nan(a) || fp32_is_nan(b)) return Fp32Nan;
    return real_to_fp32(fp32_to_real(a) + fp32_to_real(b));
  endfunction

  static function bit [31:0] fp32_mul(bit [31:0] a, bit [31:0] b);
    if (fp32_is_nan(a) || fp32_is_nan(b)) return Fp32Nan;
    return real_to_fp32(fp32_to_real(a) * fp32_to_real(b));
  endfunction

  static function bit [31:0] int_to_fp32(int value);
    longint magnitude;
    magnitude = value;
    if (magnitude < 0) return fp32_round(1, longint'(-magnitude), 0);
    return fp32_round(0, magnitude, 0);
  endfunction

  // fp32 to an integer, round to nearest even, saturating to [low, high]
  static function int fp32_to_int(bit [31:0] f, longint low, longint high);
    longint unsigned mantissa;
    int exponent;
    longint unsigned magnitude;
    longint value;
    if (fp32_is_nan(f)) return 0;
    if (f[30:23] == 8'hFF) return int'(f[31] ? low : high);
    mantissa = f[22:0];
    exponent = f[30:23];
    if (exponent == 0) exponent = 1;
    else mantissa = mantissa | 64'h80_0000;
    exponent = exponent - 150;
    if (exponent > 16) magnitude = 64'h1_0000_0000_0000;
    else magnitude = shift_round(mantissa, -exponent);
    value = f[31] ? -longint'(magnitude) : longint'(magnitude);
    if (value < low) value = low;
    if (value > high) value = high;
    return int'(value);
  endfunction

  static function bit [15:0] fp32_to_bf16(bit [31:0] f);
    bit [31:0] rounded;
    if (fp32_is_nan(f)) return 16'h7FC0;
    rounded = f + 32'h7FFF + {31'h0, f[16]};
    return rounded[31:16];
  endfunction

  static function bit [7:0] fp32_to_e4m3(bit [31:0] f);
    longint unsigned mantissa;
    int exponent;
    int top;
    int quantum;
    longint unsigned count;
    int field;
    if (fp32_is_nan(f)) return 8'h7F;
    if (f[30:23] == 8'hFF) return {f[31], 7'h7E};
    if (f[30:0] == 0) return {f[31], 7'h0};
    mantissa = f[22:0];
    exponent = f[30:23];
    if (exponent == 0) exponent = 1;
    else mantissa = mantissa | 64'h80_0000;
    exponent = exponent - 150;
    top = msb_index(mantissa) + exponent;
    if (top > 8) return {f[31], 7'h7E};
    quantum = ((top < -6) ? -6 : top) - 3;
    count   = shift_round(mantissa, quantum - exponent);
    if (count == 16) begin
      count = 8;
      quantum++;
    end
    if (count == 0) return {f[31], 7'h0};
    if (count < 8) return {f[31], 4'h0, count[2:0]};
    field = quantum + 10;
    if (field > 15 || (field == 15 && count[2:0] == 3'd7)) return {f[31], 7'h7E};
    return {f[31], 4'(field), count[2:0]};
  endfunction

  // exact decoding of a C input element into fp32
  static function bit [31:0] element_to_fp32(bit [2:0] out_format, bit [31:0] bits);
    longint mantissa;
    int exponent;
    bit is_nan;
    bit is_inf;
    case (out_format)
      3'd0: return fp32_is_nan(bits) ? Fp32Nan : bits;
      3'd1: return int_to_fp32(int'(bits));
      3'd2: return fp32_is_nan({bits[15:0], 16'h0}) ? Fp32Nan : {bits[15:0], 16'h0};
      3'd3: begin
        decode(3'd1, bits[7:0], mantissa, exponent, is_nan, is_inf);
        if (is_nan) return Fp32Nan;
        if (mantissa == 0) return {bits[7], 31'h0};
        if (mantissa < 0) return fp32_round(1, longint'(-mantissa), exponent);
        return fp32_round(0, mantissa, exponent);
      end
      default: return int_to_fp32(int'($signed(bits[7:0])));
    endcase
  endfunction

  static function bit [31:0] read_element(mem_image image, job j, int unsigned row,
                                          int unsigned column);
    longint unsigned addr;
    bit [31:0] bits;
    addr = j.c_address(row, column);
    bits = 0;
    for (int i = 0; i < j.out_bytes(); i++) bits[8*i+:8] = image.get(addr + i);
    if (j.out_format == 3'd4) bits = {{24{bits[7]}}, bits[7:0]};
    return bits;
  endfunction

  // operand codes of A (m, k) and B (k, n) from memory
  static function bit [7:0] operand_code(mem_image image, job j, bit is_b, int unsigned row_index,
                                         int unsigned column_index);
    bit [7:0] value;
    bit upper;
    value = image.get(j.operand_address(is_b, row_index, column_index, upper));
    if (j.in_format != 3'd3) return value;
    return upper ? {4'h0, value[7:4]} : {4'h0, value[3:0]};
  endfunction

  // every element of C as its output bits, element (m, n) at m * N + n
  static function void compute(job j, mem_image image, ref bit [31:0] result[]);
    int accumulator_int[];
    bit [31:0] accumulator_fp[];
    bit is_integer_acc;
    result = new[j.m * j.n];
    is_integer_acc = j.in_format == 3'd0;
    if (is_integer_acc) compute_int8(j, image, accumulator_int);
    else compute_float(j, image, accumulator_fp);
    for (int unsigned row = 0; row < j.m; row++) begin
      for (int unsigned column = 0; column < j.n; column++) begin
        int index;
        index = row * j.n + column;
        result[index] = epilogue(
            j,
            image,
            row,
            column,
            is_integer_acc,
            is_integer_acc ? accumulator_int[index] : 0,
            is_integer_acc ? 32'h0 : accumulator_fp[index]
        );
      end
    end
  endfunction

  static function void compute_int8(job j, mem_image image, ref int accumulator[]);
    byte a_values[];
    byte b_values[];
    int unsigned m;
    int unsigned n;
    int unsigned k;
    m = j.m;
    n = j.n;
    k = j.k;
    a_values = new[m * k];
    b_values = new[k * n];
    accumulator = new[m * n];
    for (int unsigned row = 0; row < m; row++)
    for (int unsigned step = 0; step < k; step++)
    a_values[row*k+step] = byte'(operand_code(image, j, 0, row, step));
    for (int unsigned step = 0; step < k; step++)
    for (int unsigned column = 0; column < n; column++)
    b_values[step*n+column] = byte'(operand_code(image, j, 1, step, column));
    for (int unsigned i = 0; i < m * n; i++) accumulator[i] = 0;
    for (int unsigned row = 0; row < m; row++) begin
      for (int unsigned step = 0; step < k; step++) begin
        int a_value;
        a_value = a_values[row*k+step];
        if (a_value == 0) continue;
        for (int unsigned column = 0; column < n; column++)
        accumulator[row*n+column] += a_value * int'(b_values[step*n+column]);
      end
    end
  endfunction

  static function void compute_float(job j, mem_image image, ref bit [31:0] accumulator[]);
    bit [7:0] a_codes[];
    bit [7:0] b_codes[];
    longint mantissa_table[256];
    int exponent_table[256];
    bit nan_table[256];
    bit inf_table[256];
    int unsigned m;
    int unsigned n;
    int unsigned k;
    int lsb;
    m   = j.m;
    n   = j.n;
    k   = j.k;
    lsb = group_lsb(j.in_format);
    for (int code = 0; code < 256; code++)
    decode(j.in_format, 8'(code), mantissa_table[code], exponent_table[code], nan_table[code],
           inf_table[code]);
    a_codes = new[m * k];
    b_codes = new[k * n];
    accumulator = new[m * n];
    for (int unsigned row = 0; row < m; row++)
    for (int unsigned step = 0; step < k; step++)
    a_codes[row*k+step] = operand_code(image, j, 0, row, step);
    for (int unsigned step = 0; step < k; step++)
    for (int unsigned column = 0; column < n; column++)
    b_codes[step*n+column] = operand_code(image, j, 1, step, column);

    for (int unsigned row = 0; row < m; row++) begin
      for (int unsigned column = 0; column < n; column++) begin
        bit [31:0] total;
        for (int unsigned group = 0; group * 32 < k; group++) begin
          longint sum;
          bit is_nan;
          bit pos_inf;
          bit neg_inf;
          bit [31:0] group_value;
          int scale_exponent;
          sum = 0;
          is_nan = 0;
          pos_inf = 0;
          neg_inf = 0;
          for (int unsigned step = group * 32; step < k && step < group * 32 + 32; step++) begin
            bit [7:0] a_code;
            bit [7:0] b_code;
            longint product;
            int shift;
            a_code = a_codes[row*k+step];
            b_code = b_codes[step*n+column];
            if (nan_table[a_code] || nan_table[b_code]) begin
              is_nan = 1;
              continue;
            end
            if (inf_table[a_code] || inf_table[b_code]) begin
              if (mantissa_table[a_code] == 0 || mantissa_table[b_code] == 0) is_nan = 1;
              else if ((mantissa_table[a_code] < 0) != (mantissa_table[b_code] < 0)) neg_inf = 1;
              else pos_inf = 1;
              continue;
            end
            product = mantissa_table[a_code] * mantissa_table[b_code];
            shift   = exponent_table[a_code] + exponent_table[b_code] - lsb;
            if (shift >= 0) sum += product <<< shift;
            else sum += product >>> (-shift);
          end
          scale_exponent = 0;
          if (j.in_format == 3'd3) begin
            bit [7:0] scale_a;
            bit [7:0] scale_b;
            scale_a = image.get(j.a_scale_base + longint'(group) * m + row);
            scale_b = image.get(j.b_scale_base + longint'(group) * n + column);
            if (scale_a == 8'hFF || scale_b == 8'hFF) is_nan = 1;
            scale_exponent = int'(scale_a) + int'(scale_b) - 254;
          end
          if (is_nan || (pos_inf && neg_inf)) group_value = Fp32Nan;
          else if (pos_inf) group_value = Fp32PosInf;
          else if (neg_inf) group_value = Fp32NegInf;
          else if (sum == 0) group_value = 32'h0;
          else if (sum < 0) group_value = fp32_round(1, longint'(-sum), lsb + scale_exponent);
          else group_value = fp32_round(0, sum, lsb + scale_exponent);
          total = (group == 0) ? group_value : fp32_add(total, group_value);
        end
        accumulator[row*n+column] = total;
      end
    end
  endfunction

  static function bit [31:0] epilogue(job j, mem_image image, int unsigned row, int unsigned column,
                                      bit is_integer_acc, int integer_value, bit [31:0] fp_value);
    bit is_integer;
    int value;
    bit [31:0] f;
    bit [31:0] c_bits;
    longint wide;
    is_integer = is_integer_acc;
    value = integer_value;
    f = fp_value;

    // integer to fp32
    if (is_integer && (j.column_scale || j.bias || j.out_format == 0 || j.out_format == 2 ||
                       j.out_format == 3)) begin
      f = int_to_fp32(value);
      is_integer = 0;
    end

    // column scale and bias
    if (j.column_scale) f = fp32_mul(f, image.get32(j.column_scale_base + 4 * longint'(column)));
    if (j.bias) f = fp32_add(f, image.get32(j.bias_base + 4 * longint'(column)));

    // c input
    if (j.c_input) begin
      c_bits = read_element(image, j, row, column);
      if (is_integer) begin
        wide = longint'(value) + longint'(int'(c_bits));
        if (wide > 64'sh7FFF_FFFF) wide = 64'sh7FFF_FFFF;
        if (wide < -64'sh8000_0000) wide = -64'sh8000_0000;
        value = int'(wide);
      end else f = fp32_add(f, element_to_fp32(j.out_format, c_bits));
    end

    // relu
    if (j.relu) begin
      if (is_integer) begin
        if (value < 0) value = 0;
      end else if (!fp32_is_nan(f) && f[31]) f = 32'h0;
    end

    // output conversion
    if (!is_integer && fp32_is_nan(f)) f = Fp32Nan;
    case (j.out_format)
      3'd0: return f;
      3'd1: return is_integer ? value : fp32_to_int(f, -64'sh8000_0000, 64'sh7FFF_FFFF);
      3'd2: return {16'h0, fp32_to_bf16(f)};
      3'd3: return {24'h0, fp32_to_e4m3(f)};
      default: begin
        if (is_integer) begin
          if (value > 127) value = 127;
          if (value < -128) value = -128;
          return {24'h0, value[7:0]};
        end
        value = fp32_to_int(f, -128, 127);
        return {24'h0, value[7:0]};
      end
    endcase
  endfunction
endclass
