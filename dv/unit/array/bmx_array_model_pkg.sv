package bmx_array_model_pkg;

  localparam int FMT_INT8 = 0;
  localparam int FMT_E4M3 = 1;
  localparam int FMT_E5M2 = 2;
  localparam int FMT_E2M1 = 3;
  localparam int GROUP = 32;
  localparam int SUM_W = 54;

  typedef struct {
    longint       scaled;
    bit           nan;
    bit infinite;
    bit           zero;
    bit           sign;
  } element_t;

  typedef struct {
    longint sum;
    bit     nan;
    bit     pinf;
    bit     ninf;
  } result_t;

  function automatic string format_name(int fmt);
    case (fmt)
      FMT_INT8: return "INT8";
      FMT_E4M3: return "E4M3";
      FMT_E5M2: return "E5M2";
      default:  return "E2M1";
    endcase
  endfunction

  // number of distinct codes of a format (E2M1 uses the low nibble)
  function automatic int code_count(int fmt);
    return (fmt == FMT_E2M1) ? 16 : 256;
  endfunction

  // element value as an integer multiple of the format's smallest subnormal
  // (2^-9 for E4M3, 2^-16 for E5M2, 2^-1 for E2M1, 1 for INT8)
  function automatic element_t decode(bit [7:0] code, int fmt);
    element_t e;
    int ebits, mbits;
    int exponent, mantissa, significand;
    e = '{scaled: 0, nan: 0, infinite : 0, zero: 0, sign: 0};
    if (fmt == FMT_INT8) begin
      e.scaled = longint'($signed(code));
      e.sign   = code[7];
      e.zero   = (code == 8'd0);
      return e;
    end
    case (fmt)
      FMT_E4M3: begin
        ebits = 4;
        mbits = 3;
      end
      FMT_E5M2: begin
        ebits = 5;
        mbits = 2;
      end
      default: begin
        ebits = 2;
        mbits = 1;
      end
    endcase
    e.sign   = code[ebits+mbits];
    exponent = (int'(code) >> mbits) & ((1 << ebits) - 1);
    mantissa = int'(code) & ((1 << mbits) - 1);
    if (fmt == FMT_E4M3 && exponent == 15 && mantissa == 7) begin
      e.nan = 1;
      return e;
    end
    if (fmt == FMT_E5M2 && exponent == 31) begin
      e.nan = (mantissa != 0);
      e.infinite = (mantissa == 0);
      return e;
    end
    significand = (exponent == 0) ? mantissa : (1 << mbits) + mantissa;
    e.scaled = longint'(significand) <<< ((exponent == 0) ? 0 : exponent - 1);
    e.zero = (e.scaled == 0);
    if (e.sign) e.scaled = -e.scaled;
    return e;
  endfunction

  // one product at the group-sum fixed point, with its flags
  function automatic result_t product(bit [7:0] a, bit [7:0] b, int fmt);
    result_t r;
    element_t ea, eb;
    logic signed [127:0] exact;
    ea = decode(a, fmt);
    eb = decode(b, fmt);
    r  = '{sum: 0, nan: 0, pinf: 0, ninf: 0};
    if (ea.nan || eb.nan || (ea.infinite && eb.zero) || (eb.infinite && ea.zero)) begin
      r.nan = 1;
    end else if (ea.infinite || eb.infinite) begin
      r.pinf = (ea.sign == eb.sign);
      r.ninf = (ea.sign != eb.sign);
    end else begin
      // E5M2 products are in scaled of 2^-32, past the range of 64 bits, and
      // truncate toward minus infinity
      exact = 128'(ea.scaled) * 128'(eb.scaled);
      if (fmt == FMT_E5M2) exact = exact >>> 16;
      r.sum = longint'(exact);
    end
    return r;
  endfunction

  // group flags combine as the specification states
  function automatic result_t finish(result_t acc);
    result_t r;
    r      = acc;
    r.nan  = acc.nan || (acc.pinf && acc.ninf);
    r.pinf = acc.pinf && !r.nan;
    r.ninf = acc.ninf && !r.nan;
    return r;
  endfunction

  function automatic result_t add(result_t acc, result_t p);
    result_t r;
    r.sum  = acc.sum + p.sum;
    r.nan  = acc.nan || p.nan;
    r.pinf = acc.pinf || p.pinf;
    r.ninf = acc.ninf || p.ninf;
    return r;
  endfunction

  function automatic longint sign_extend(bit [SUM_W-1:0] value);
    return longint'({{(64 - SUM_W) {value[SUM_W-1]}}, value});
  endfunction

  function automatic string describe(result_t r);
    if (r.nan) return "NaN";
    if (r.pinf) return "+inf";
    if (r.ninf) return "-inf";
    return $sformatf("%0d", r.sum);
  endfunction

  // operand choice
  typedef enum int {
    KIND_RANDOM,
    KIND_ZERO,
    KIND_MAX,
    KIND_MIN,
    KIND_NAN,
    KIND_INF
  } kind_e;

  class operand_source;
    int fmt;

    function new(int fmt);
      this.fmt = fmt;
    endfunction

    function bit [7:0] sign_bit();
      return (fmt == FMT_E2M1) ? 8'h08 : 8'h80;
    endfunction

    function bit [7:0] with_sign(bit [7:0] magnitude);
      return ($urandom_range(1) != 0) ? (magnitude | sign_bit()) : magnitude;
    endfunction

    // any finite code of the format
    function bit [7:0] finite();
      bit [7:0] code;
      element_t e;
      do begin
        code = 8'($urandom_range(code_count(fmt) - 1));
        e = decode(code, fmt);
      end while (e.nan || e.infinite);
      return code;
    endfunction

    function bit [7:0] make(kind_e kind);
      case (kind)
        KIND_ZERO: return (fmt == FMT_INT8) ? 8'h00 : with_sign(8'h00);
        KIND_MAX: begin
          case (fmt)
            FMT_INT8: return ($urandom_range(1) != 0) ? 8'h80 : 8'h7F;
            FMT_E4M3: return with_sign(8'h7E);
            FMT_E5M2: return with_sign(8'h7B);
            default:  return with_sign(8'h07);
          endcase
        end
        KIND_MIN:
        return (fmt == FMT_INT8) ? (($urandom_range(1) != 0) ? 8'hFF : 8'h01) : with_sign(8'h01);
        KIND_NAN: begin
          case (fmt)
            FMT_E4M3: return with_sign(8'h7F);
            FMT_E5M2: return with_sign(8'h7C | 8'($urandom_range(1, 3)));
            default:  return finite();
          endcase
        end
        KIND_INF: return (fmt == FMT_E5M2) ? with_sign(8'h7C) : finite();
        default: return finite();
      endcase
    endfunction
  endclass

  // group stimulus and its expected results
  typedef enum int {
    PROFILE_RANDOM,
    PROFILE_SPECIAL,
    PROFILE_EXTREME,
    PROFILE_SMALL,
    PROFILE_SPARSE,
    PROFILE_INF_ZERO
  } profile_e;

  class array_group;
    int             rows;
    int             cols;
    int             fmt;
    profile_e       profile;
    bit       [7:0] a       [][];  // a[row][k]
    bit       [7:0] b       [][];  // b[k][col]

    function new(int rows, int cols);
      this.rows = rows;
      this.cols = cols;
      a = new[rows];
      foreach (a[i]) a[i] = new[GROUP];
      b = new[GROUP];
      foreach (b[k]) b[k] = new[cols];
    endfunction

    function bit [7:0] pick(operand_source source, int special_percent, int small_percent);
      int roll;
      roll = $urandom_range(99);
      if (roll < special_percent) begin
        case ($urandom_range(
            3
        ))
          0: return source.make(KIND_NAN);
          1: return source.make(KIND_INF);
          2: return source.make(KIND_ZERO);
          default: return source.make(KIND_INF);
        endcase
      end
      if (roll < special_percent + small_percent) begin
        return ($urandom_range(1) != 0) ? source.make(KIND_MIN) : source.make(KIND_ZERO);
      end
      return source.make(KIND_RANDOM);
    endfunction

    function void fill(int fmt, profile_e profile);
      operand_source source;
      bit [7:0] max_a, max_b;
      int special;
      this.fmt = fmt;
      this.profile = profile;
      source = new(fmt);
      special = $urandom_range(1, 4);
      max_a = source.make(KIND_MAX);
      max_b = source.make(KIND_MAX);
      for (int i = 0; i < rows; i++) begin
        for (int k = 0; k < GROUP; k++) begin
          case (profile)
            PROFILE_SPECIAL: a[i][k] = pick(source, special, 5);
            PROFILE_EXTREME: a[i][k] = max_a;
            PROFILE_SMALL:   a[i][k] = pick(source, 0, 80);
            PROFILE_SPARSE:  a[i][k] = ($urandom_range(7) == 0) ? source.make(KIND_RANDOM) : 8'h00;
            default:         a[i][k] = source.make(KIND_RANDOM);
          endcase
        end
      end
      for (int k = 0; k < GROUP; k++) begin
        for (int j = 0; j < cols; j++) begin
          case (profile)
            PROFILE_SPECIAL: b[k][j] = pick(source, special, 5);
            PROFILE_EXTREME: b[k][j] = max_b;
            PROFILE_SMALL:   b[k][j] = pick(source, 0, 80);
            PROFILE_SPARSE:  b[k][j] = ($urandom_range(7) == 0) ? source.make(KIND_RANDOM) : 8'h00;
            default:         b[k][j] = source.make(KIND_RANDOM);
          endcase
        end
      end
      // infinity against zero (E5M2 +inf at A(0,3) and +0 at B(3,0))
      if (profile == PROFILE_INF_ZERO) begin
        this.fmt = FMT_E5M2;
        for (int i = 0; i < rows; i++) begin
          for (int k = 0; k < GROUP; k++) a[i][k] = finite_code(FMT_E5M2);
        end
        for (int k = 0; k < GROUP; k++) begin
          for (int j = 0; j < cols; j++) b[k][j] = finite_code(FMT_E5M2);
        end
        a[0][3] = 8'h7C;
        b[3][0] = 8'h00;
      end
    endfunction

    function bit [7:0] finite_code(int fmt);
      operand_source source;
      source = new(fmt);
      return source.finite();
    endfunction

    // edge masks as the feeders apply them
    function void mask(int valid_rows, int valid_cols, int valid_steps);
      for (int i = 0; i < rows; i++) begin
        for (int k = 0; k < GROUP; k++) begin
          if (i >= valid_rows || k >= valid_steps) a[i][k] = 8'h00;
        end
      end
      for (int k = 0; k < GROUP; k++) begin
        for (int j = 0; j < cols; j++) begin
          if (j >= valid_cols || k >= valid_steps) b[k][j] = 8'h00;
        end
      end
    endfunction

    function result_t expected(int i, int j);
      result_t acc;
      acc = '{sum: 0, nan: 0, pinf: 0, ninf: 0};
      for (int k = 0; k < GROUP; k++) acc = add(acc, product(a[i][k], b[k][j], fmt));
      return finish(acc);
    endfunction
  endclass

  // lane-by-cycle stimulus and the expected row outputs
  typedef struct {
    bit      valid;
    result_t result;
    int      group;
    int      col;
    int      fmt;
  } row_expect_t;

  class array_schedule;
    int rows;
    int cols;
    int latency;
    int cycles;

    bit [7:0] a_code[][];
    bit [1:0] a_fmt[][];
    bit a_last[][];
    bit [7:0] b_code[][];
    bit rst_n[];
    bit a_used[][];
    bit b_used[][];
    row_expect_t expected[][];

    // statistics
    int groups;
    int format_changes;
    int resets;
    int lost;

    function new(int rows, int cols, int latency, int cycles);
      this.rows = rows;
      this.cols = cols;
      this.latency = latency;
      this.cycles = cycles;
      a_code = new[cycles];
      a_fmt = new[cycles];
      a_last = new[cycles];
      b_code = new[cycles];
      a_used = new[cycles];
      b_used = new[cycles];
      rst_n = new[cycles];
      expected = new[cycles];
      for (int c = 0; c < cycles; c++) begin
        a_code[c] = new[rows];
        a_fmt[c] = new[rows];
        a_last[c] = new[rows];
        b_code[c] = new[cols];
        a_used[c] = new[rows];
        b_used[c] = new[cols];
        expected[c] = new[rows];
        rst_n[c] = 1'b1;
        // idle lanes carry zero codes with any format
        foreach (a_fmt[c][i]) a_fmt[c][i] = 2'($urandom_range(3));
      end
    endfunction

    // reset over cycles first to last with garbage on every lane, after which
    // the feeders are idle and results still inside the array are lost
    function void reset(int first, int last);
      for (int c = first; c < cycles; c++) begin
        foreach (a_code[c][i]) begin
          a_code[c][i] = 8'h00;
          a_last[c][i] = 1'b0;
          a_used[c][i] = 1'b0;
        end
        foreach (b_code[c][j]) begin
          b_code[c][j] = 8'h00;
          b_used[c][j] = 1'b0;
        end
        foreach (expected[c][i]) begin
          if (c > first && expected[c][i].valid) begin
            expected[c][i].valid = 1'b0;
            lost++;
          end
        end
      end
      for (int c = first; c <= last && c < cycles; c++) begin
        rst_n[c] = 1'b0;
        foreach (a_code[c][i]) begin
          a_code[c][i] = 8'($urandom());
          a_last[c][i] = 1'($urandom());
        end
        foreach (b_code[c][j]) b_code[c][j] = 8'($urandom());
      end
      resets++;
    endfunction

    // place a group that starts at t0
    function void place(array_group group, int t0, int id, int previous_fmt);
      int c;
      for (int i = 0; i < rows; i++) begin
        for (int k = 0; k < GROUP; k++) begin
          c = t0 + i + k;
          if (a_used[c][i]) $fatal(1, "schedule: A lane %0d used twice in cycle %0d", i, c);
          a_used[c][i] = 1;
          a_code[c][i] = group.a[i][k];
          a_fmt[c][i]  = 2'(group.fmt);
          a_last[c][i] = (k == GROUP - 1);
        end
      end
      for (int j = 0; j < cols; j++) begin
        for (int k = 0; k < GROUP; k++) begin
          c = t0 + j + k;
          if (b_used[c][j]) $fatal(1, "schedule: B lane %0d used twice in cycle %0d", j, c);
          b_used[c][j] = 1;
          b_code[c][j] = group.b[k][j];
        end
      end
      for (int i = 0; i < rows; i++) begin
        for (int j = 0; j < cols; j++) begin
          c = t0 + latency + i + j;
          if (c >= cycles) continue;
          if (expected[c][i].valid)
            $fatal(1, "schedule: row %0d has two results in cycle %0d", i, c);
          expected[c][i] = '{
              valid: 1,
              result: group.expected(i, j),
              group: id,
              col: j,
              fmt: group.fmt
          };
        end
      end
      groups++;
      if (previous_fmt >= 0 && previous_fmt != group.fmt) format_changes++;
    endfunction
  endclass

endpackage
