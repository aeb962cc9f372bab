typedef bit [191:0] wide_t;

class att_fp32;
  localparam bit [31:0] QNAN = 32'h7FC0_0000;
  localparam bit [31:0] POS_INF = 32'h7F80_0000;
  localparam bit [31:0] NEG_INF = 32'hFF80_0000;
  localparam bit [31:0] ONE = 32'h3F80_0000;

  static function bit is_nan(bit [31:0] a);
    return a[30:23] == 8'hFF && a[22:0] != 0;
  endfunction

  static function bit is_inf(bit [31:0] a);
    return a[30:23] == 8'hFF && a[22:0] == 0;
  endfunction

  static function bit is_zero(bit [31:0] a);
    return a[30:0] == 0;
  endfunction

  // a finite value as mantissa times a power of two
  static function void split(bit [31:0] a, output longint mantissa, output int exponent);
    if (a[30:23] == 0) begin
      mantissa = longint'(a[22:0]);
      exponent = -149;
    end else begin
      mantissa = longint'({1'b1, a[22:0]});
      exponent = int'(a[30:23]) - 150;
    end
  endfunction

  static function int top_bit(wide_t value);
    for (int word = 2; word >= 0; word--) begin
      if (value[64*word+:64] != 0) begin
        for (int i = 63; i >= 0; i--) if (value[64*word+i]) return 64 * word + i;
      end
    end
    return -1;
  endfunction

  // round to nearest even of (magnitude + fraction) * 2^exponent, where a
  // set sticky stands for a fraction strictly between 0 and 1
  static function bit [31:0] round(bit sign, wide_t magnitude, int exponent, bit sticky = 0);
    int msb;
    int lsb_exponent;
    int shift;
    wide_t kept;
    wide_t rest;
    wide_t half;
    bit up;
    msb = top_bit(magnitude);
    if (msb < 0) return {sign, 31'h0};
    lsb_exponent = msb + exponent - 23;
    if (lsb_exponent < -149) lsb_exponent = -149;
    shift = lsb_exponent - exponent;
    if (shift <= 0) begin
      kept = magnitude << -shift;
      up   = 0;
    end else if (shift > 192) begin
      kept = 0;
      up   = 0;
    end else begin
      kept = shift == 192 ? wide_t'(0) : magnitude >> shift;
      rest = magnitude & ((wide_t'(1) << shift) - 1);
      half = wide_t'(1) << (shift - 1);
      up   = rest > half || (rest == half && (sticky || kept[0]));
    end
    kept = kept + up;
    if (kept == (wide_t'(1) << 24)) begin
      kept = wide_t'(1) << 23;
      lsb_exponent++;
    end
    if (kept >= (wide_t'(1) << 23)) begin
      if (lsb_exponent + 150 >= 255) return {sign, 31'h7F80_0000};
      return {sign, 8'(lsb_exponent + 150), kept[22:0]};
    end
    return {sign, 8'h00, kept[22:0]};
  endfunction

  // an exact integer times a power of two; zero is +0
  static function bit [31:0] from_integer(longint value, int exponent);
    if (value == 0) return 32'h0;
    if (value < 0) return round(1, wide_t'(-value), exponent);
    return round(0, wide_t'(value), exponent);
  endfunction

  static function bit [31:0] add(bit [31:0] a, bit [31:0] b);
    longint ma;
    longint mb;
    int ea;
    int eb;
    bit sa;
    bit sb;
    wide_t larger;
    wide_t smaller;
    if (is_nan(a) || is_nan(b)) return QNAN;
    if (is_inf(a) && is_inf(b)) return a[31] == b[31] ? a : QNAN;
    if (is_inf(a)) return a;
    if (is_inf(b)) return b;
    if (is_zero(a) && is_zero(b)) return {a[31] & b[31], 31'h0};
    if (is_zero(a)) return b;
    if (is_zero(b)) return a;
    split(a, ma, ea);
    split(b, mb, eb);
    sa = a[31];
    sb = b[31];
    // the operand with the larger exponent goes first
    if (eb > ea) begin
      longint mt;
      int et;
      bit st;
      mt = ma;
      ma = mb;
      mb = mt;
      et = ea;
      ea = eb;
      eb = et;
      st = sa;
      sa = sb;
      sb = st;
    end
    if (ea - eb <= 120) begin
      larger   = wide_t'(ma) << (ea - eb);
      smaller = wide_t'(mb);
      if (sa == sb) return round(sa, larger + smaller, eb);
      if (larger == smaller) return 32'h0;
      if (larger > smaller) return round(sa, larger - smaller, eb);
      return round(sb, smaller - larger, eb);
    end
    // the smaller operand lies below one unit of the shifted larger one
    larger = wide_t'(ma) << 64;
    if (sa == sb) return round(sa, larger, ea - 64, 1);
    return round(sa, larger - 1, ea - 64, 1);
  endfunction

  static function bit [31:0] mul(bit [31:0] a, bit [31:0] b);
    longint ma;
    longint mb;
    int ea;
    int eb;
    bit sign;
    sign = a[31] ^ b[31];
    if (is_nan(a) || is_nan(b)) return QNAN;
    if ((is_inf(a) && is_zero(b)) || (is_zero(a) && is_inf(b))) return QNAN;
    if (is_inf(a) || is_inf(b)) return {sign, 31'h7F80_0000};
    if (is_zero(a) || is_zero(b)) return {sign, 31'h0};
    split(a, ma, ea);
    split(b, mb, eb);
    return round(sign, wide_t'(ma) * wide_t'(mb), ea + eb);
  endfunction

  static function bit [15:0] to_bf16(bit [31:0] a);
    bit [31:0] rounded;
    if (is_nan(a)) return 16'h7FC0;
    rounded = a + 32'h7FFF + 32'(a[16]);
    return rounded[31:16];
  endfunction

  // ordered compare of two non-NaN values, with -0 below +0 as the running
  // maximum orders them
  static function bit greater(bit [31:0] a, bit [31:0] b);
    bit [31:0] ka;
    bit [31:0] kb;
    ka = a[31] ? ~a : a | 32'h8000_0000;
    kb = b[31] ? ~b : b | 32'h8000_0000;
    return ka > kb;
  endfunction

  // a double rounded to FP32, for constants
  static function bit [31:0] from_real(real value);
    bit [63:0] bits;
    bits = $realtobits(value);
    if (bits[62:0] == 0) return {bits[63], 31'h0};
    return round(bits[63], wide_t'({1'b1, bits[51:0]}), int'(bits[62:52]) - 1075);
  endfunction

  static function real to_real(bit [31:0] a);
    longint mantissa;
    int exponent;
    if (is_nan(a) || is_inf(a)) return 0.0;
    split(a, mantissa, exponent);
    return (a[31] ? -1.0 : 1.0) * real'(mantissa) * 2.0 ** exponent;
  endfunction
endclass
