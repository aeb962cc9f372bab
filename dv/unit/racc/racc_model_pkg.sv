// exact reference arithmetic: every value is an integer times a power of two,
// and rounding happens once, on the exact result
package racc_model_pkg;

  localparam int MAG_W = 320;
  localparam int SUM_W = 54;
  localparam bit [31:0] QNAN = 32'h7FC0_0000;
  localparam bit [31:0] POS_INF = 32'h7F80_0000;
  localparam bit [31:0] NEG_INF = 32'hFF80_0000;

  typedef bit [MAG_W-1:0] mag_t;

  // rounding cases met, for the test summary
  int ties_even;
  int ties_up;
  int inexact;
  int subnormals;
  int overflows;
  int cancellations;

  function automatic int msb_index(mag_t mag);
    for (int i = MAG_W - 1; i >= 0; i--) begin
      if (mag[i]) return i;
    end
    return -1;
  endfunction

  // (-1)^sign * mag * 2^exp2 to FP32, round to nearest even
  function automatic bit [31:0] round_fp32(bit sign, mag_t mag, int exp2);
    int   top;
    int   ulp;
    int   drop;
    mag_t kept;
    mag_t rest;
    mag_t half;
    int   biased;
    if (mag == 0) return {sign, 31'd0};
    top = msb_index(mag);
    ulp = top + exp2 - 23;
    if (ulp < -149) ulp = -149;
    drop = ulp - exp2;
    if (drop <= 0) begin
      kept = mag << (-drop);
    end else if (drop > top + 1) begin
      kept = 0;
    end else begin
      kept = mag >> drop;
      rest = mag & ((mag_t'(1) << drop) - 1);
      half = mag_t'(1) << (drop - 1);
      if (rest != 0) inexact++;
      if (rest == half) begin
        if (kept[0]) ties_up++;
        else ties_even++;
      end
      if (rest > half || (rest == half && kept[0])) kept = kept + 1;
    end
    if (kept == (mag_t'(1) << 24)) begin
      kept = mag_t'(1) << 23;
      ulp  = ulp + 1;
    end
    if (kept >= (mag_t'(1) << 23)) begin
      biased = ulp + 150;
      if (biased >= 255) begin
        overflows++;
        return {sign, 8'hFF, 23'd0};
      end
      return {sign, biased[7:0], kept[22:0]};
    end
    subnormals++;
    return {sign, 8'd0, kept[22:0]};
  endfunction

  function automatic bit is_nan(bit [31:0] v);
    return (v[30:23] == 8'hFF) && (v[22:0] != 0);
  endfunction

  function automatic bit is_inf(bit [31:0] v);
    return (v[30:23] == 8'hFF) && (v[22:0] == 0);
  endfunction

  // finite value as significand times 2^exp2
  function automatic void decode(bit [31:0] v, output mag_t mag, output int exp2);
    if (v[30:23] == 0) begin
      mag  = mag_t'(v[22:0]);
      exp2 = -149;
    end else begin
      mag  = mag_t'({1'b1, v[22:0]});
      exp2 = int'(v[30:23]) - 150;
    end
  endfunction

  function automatic bit [31:0] fp32_add(bit [31:0] a, bit [31:0] b);
    mag_t ma, mb, sum;
    int ea, eb, emin;
    bit sa, sb, sign;
    sa = a[31];
    sb = b[31];
    if (is_nan(a) || is_nan(b)) return QNAN;
    if (is_inf(a) && is_inf(b)) return (sa == sb) ? a : QNAN;
    if (is_inf(a)) return a;
    if (is_inf(b)) return b;
    decode(a, ma, ea);
    decode(b, mb, eb);
    emin = (ea < eb) ? ea : eb;
    ma   = ma << (ea - emin);
    mb   = mb << (eb - emin);
    if (sa == sb) begin
      sum  = ma + mb;
      sign = sa;
    end else if (ma > mb) begin
      sum  = ma - mb;
      sign = sa;
    end else if (mb > ma) begin
      sum  = mb - ma;
      sign = sb;
    end else begin
      cancellations++;
      return {sa & sb, 31'd0};
    end
    if (sum == 0) return {sa & sb, 31'd0};
    return round_fp32(sign, sum, emin);
  endfunction

  function automatic int lsb_exponent(bit [1:0] fmt);
    case (fmt)
      2'd1: return -18;
      2'd2: return -16;
      default: return -2;
    endcase
  endfunction

  // group sum to the value that is accumulated
  function automatic bit [31:0] convert(bit [1:0] fmt, bit [SUM_W-1:0] sum, bit nan, bit pinf,
                                        bit ninf, bit [7:0] sa, bit [7:0] sb);
    bit   sign;
    mag_t mag;
    if (fmt == 2'd0) return sum[31:0];
    if (nan || (pinf && ninf) || sa == 8'hFF || sb == 8'hFF) return QNAN;
    if (pinf) return POS_INF;
    if (ninf) return NEG_INF;
    if (sum == 0) return 32'd0;
    sign = sum[SUM_W-1];
    mag  = sign ? mag_t'(-sum) : mag_t'(sum);
    if (sign) mag = mag & ((mag_t'(1) << SUM_W) - 1);
    return round_fp32(sign, mag, lsb_exponent(fmt) + int'(sa) + int'(sb) - 254);
  endfunction

  function automatic bit [31:0] accumulate(bit [1:0] fmt, bit first, bit [31:0] acc,
                                           bit [31:0] value);
    if (first) return value;
    if (fmt == 2'd0) return acc + value;
    return fp32_add(acc, value);
  endfunction

  // a group sum whose converted value is exactly target, if the scales allow
  function automatic bit sum_for_value(bit [31:0] target, bit [1:0] fmt, bit [7:0] sa, bit [7:0] sb,
                                       output bit [SUM_W-1:0] sum);
    mag_t mag;
    int   exp2;
    int   shift;
    if (is_nan(target) || is_inf(target) || target[30:0] == 0) return 0;
    if (sa == 8'hFF || sb == 8'hFF) return 0;
    decode(target, mag, exp2);
    shift = exp2 - (lsb_exponent(fmt) + int'(sa) + int'(sb) - 254);
    while (shift < 0 && mag[0] == 1'b0) begin
      mag   = mag >> 1;
      shift = shift + 1;
    end
    if (shift < 0 || shift > SUM_W) return 0;
    mag = mag << shift;
    if (mag >= (mag_t'(1) << (SUM_W - 1))) return 0;
    sum = target[31] ? -mag[SUM_W-1:0] : mag[SUM_W-1:0];
    return 1;
  endfunction

endpackage
