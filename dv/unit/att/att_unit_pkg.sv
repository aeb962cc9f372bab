package att_unit_pkg;

  // the attention bench's own model, unchanged, and what it needs
  `include "tb_common.svh"
  `include "mem_image.svh"
  `include "att_fp32.svh"
  `include "att_job.svh"
  `include "att_ref_model.svh"

  localparam int LANES = 8;
  localparam int ROWS = 16;
  localparam int BLOCK = 16;
  localparam int P_ONE = 1 << 16;

  localparam bit [1:0] CLASS_CODE_FINITE = 2'd0;
  localparam bit [1:0] CLASS_CODE_POS_INF = 2'd1;
  localparam bit [1:0] CLASS_CODE_NEG_INF = 2'd2;
  localparam bit [1:0] CLASS_CODE_NAN = 2'd3;

  function automatic bit [1:0] score_class(bit [31:0] value);
    if (att_fp32::is_nan(value)) return CLASS_CODE_NAN;
    if (value == att_fp32::POS_INF) return CLASS_CODE_POS_INF;
    if (value == att_fp32::NEG_INF) return CLASS_CODE_NEG_INF;
    return CLASS_CODE_FINITE;
  endfunction

  function automatic bit [1:0] element_class(element_t element);
    case (element.kind)
      CLASS_POS_INF: return CLASS_CODE_POS_INF;
      CLASS_NEG_INF: return CLASS_CODE_NEG_INF;
      CLASS_NAN: return CLASS_CODE_NAN;
      default: return CLASS_CODE_FINITE;
    endcase
  endfunction

  function automatic int random_range(int low, int high);
    return low + int'($urandom % (high - low + 1));
  endfunction

  function automatic bit chance(int percent);
    return ($urandom % 100) < percent;
  endfunction

  // rounding of magnitude * 2^exponent to FP32: whether the dropped bits are
  // exactly one half, and whether the tie goes up
  function automatic bit rounding_tie(wide_t magnitude, int exponent, output bit up);
    int msb;
    int lsb;
    int shift;
    wide_t rest;
    up  = 0;
    msb = att_fp32::top_bit(magnitude);
    if (msb < 0) return 0;
    lsb = msb + exponent - 23;
    if (lsb < -149) lsb = -149;
    shift = lsb - exponent;
    if (shift <= 0 || shift > 190) return 0;
    rest = magnitude & ((wide_t'(1) << shift) - 1);
    if (rest != (wide_t'(1) << (shift - 1))) return 0;
    up = magnitude[shift];
    return 1;
  endfunction

  function automatic bit add_tie(bit [31:0] a, bit [31:0] b, output bit up);
    longint ma;
    longint mb;
    int ea;
    int eb;
    wide_t larger;
    wide_t smaller;
    up = 0;
    if (a[30:23] == 8'hFF || b[30:23] == 8'hFF || att_fp32::is_zero(a) || att_fp32::is_zero(b))
      return 0;
    att_fp32::split(a, ma, ea);
    att_fp32::split(b, mb, eb);
    if (ea < eb) begin
      longint mt;
      int et;
      mt = ma;
      ma = mb;
      mb = mt;
      et = ea;
      ea = eb;
      eb = et;
      if (a[31] == b[31]) return 0;
    end
    if (ea - eb > 120) return 0;
    larger  = wide_t'(ma) << (ea - eb);
    smaller = wide_t'(mb);
    if (a[31] == b[31]) return rounding_tie(larger + smaller, eb, up);
    if (larger >= smaller) return rounding_tie(larger - smaller, eb, up);
    return rounding_tie(smaller - larger, eb, up);
  endfunction

  // one pass between the softmax and value units
  class att_pass;
    bit ctx;
    bit pass;
    bit job_last;
    int p[LANES][BLOCK];
    int corr[LANES];
    bit active[LANES];
    bit first[LANES];
    bit visible[LANES][BLOCK];
    bit zero[LANES][BLOCK];
    // a NaN row leaves its p and c open
    bit exact[LANES];
    // c of a row whose m and m' are both -inf, where 0 and 1.0 give the same
    // results
    bit corr_both_neg_inf[LANES];
  endclass

  // scores of a job in, passes and row statistics out
  class softmax_job;
    int number;
    bit ctx;
    bit [1:0] tag;
    int rows;
    int blocks;
    bit [31:0] score[][ROWS][BLOCK];
    bit visible[][ROWS][BLOCK];

    att_pass passes[$];
    bit [31:0] m[ROWS];
    bit [31:0] l[ROWS];
    bit seen[ROWS];
    bit nan[ROWS];

    // what the job reached, for the run's summary
    int rises;
    int corr_between;
    int corr_killed;
    int p_underflow;
    int exp2_ties;

    function new(int number, int rows, int blocks);
      this.number = number;
      this.rows = rows;
      this.blocks = blocks;
      score = new[blocks];
      visible = new[blocks];
      foreach (score[b, r, t]) begin
        score[b][r][t]   = 0;
        visible[b][r][t] = 0;
      end
    endfunction

    function int passes_per_block();
      return rows > LANES ? 2 : 1;
    endfunction

    function void compute();
      bit [31:0] row_m[ROWS];
      bit [31:0] row_l[ROWS];
      bit row_seen[ROWS];

      // NaN rows over the whole job
      for (int r = 0; r < ROWS; r++) begin
        bit any;
        bit minus_only;
        any = 0;
        minus_only = 1;
        for (int b = 0; b < blocks; b++) begin
          for (int t = 0; t < BLOCK; t++) begin
            if (!visible[b][r][t]) continue;
            any = 1;
            if (att_fp32::is_nan(score[b][r][t]) || score[b][r][t] == att_fp32::POS_INF) nan[r] = 1;
            if (score[b][r][t] != att_fp32::NEG_INF) minus_only = 0;
          end
        end
        if (any && minus_only) nan[r] = 1;
        row_seen[r] = 0;
        row_m[r] = att_fp32::NEG_INF;
        row_l[r] = 0;
      end

      for (int b = 0; b < blocks; b++) begin
        for (int pass = 0; pass < passes_per_block(); pass++) begin
          att_pass item;
          item = new();
          item.pass = pass;
          item.job_last = b == blocks - 1 && pass == passes_per_block() - 1;
          for (int lane = 0; lane < LANES; lane++) begin
            int r;
            bit any;
            r = LANES * pass + lane;
            any = 0;
            item.corr[lane] = 0;
            item.corr_both_neg_inf[lane] = 0;
            for (int t = 0; t < BLOCK; t++) begin
              item.visible[lane][t] = visible[b][r][t];
              item.zero[lane][t] = visible[b][r][t] && score[b][r][t] == att_fp32::NEG_INF;
              item.p[lane][t] = 0;
              if (visible[b][r][t]) any = 1;
            end
            item.active[lane] = any;
            item.first[lane]  = any && !row_seen[r];
            item.exact[lane]  = !nan[r];
            if (any && !nan[r]) step(b, r, item, lane, row_seen[r], row_m[r], row_l[r]);
            if (any) row_seen[r] = 1;
          end
          passes.push_back(item);
        end
      end

      for (int r = 0; r < ROWS; r++) begin
        seen[r] = row_seen[r];
        m[r] = row_m[r];
        l[r] = row_l[r];
      end
    endfunction

    // one row through one block, as the model's job loop does it
    function void step(int b, int r, att_pass item, int lane, bit seen, inout bit [31:0] m,
                       inout bit [31:0] l);
      bit [31:0] block_max;
      bit [31:0] new_max;
      longint psum;
      int c;
      block_max = att_fp32::NEG_INF;
      for (int t = 0; t < BLOCK; t++) begin
        if (!visible[b][r][t]) continue;
        if (score[b][r][t] != att_fp32::NEG_INF && (block_max == att_fp32::NEG_INF ||
                                                    att_fp32::greater(
                score[b][r][t], block_max
            )))
          block_max = score[b][r][t];
      end
      if (!seen) new_max = block_max;
      else new_max = att_fp32::greater(block_max, m) ? block_max : m;
      psum = 0;
      for (int t = 0; t < BLOCK; t++) begin
        if (!visible[b][r][t] || score[b][r][t] == att_fp32::NEG_INF) continue;
        item.p[lane][t] = att_ref_model::exp2(new_max, score[b][r][t]);
        psum += item.p[lane][t];
        if (item.p[lane][t] == 0) p_underflow++;
        if (exp2_tie(new_max, score[b][r][t])) exp2_ties++;
      end
      c = seen ? att_ref_model::exp2(new_max, m) : 0;
      item.corr[lane] = c;
      item.corr_both_neg_inf[lane] = seen && m == att_fp32::NEG_INF && new_max == att_fp32::NEG_INF;
      if (seen && new_max != m) rises++;
      if (seen && c > 0 && c < P_ONE) corr_between++;
      if (seen && c == 0) corr_killed++;
      if (!seen) l = att_fp32::from_integer(psum, -16);
      else
        l = att_fp32::add(
            att_fp32::mul(l, att_fp32::from_integer(c, -16)), att_fp32::from_integer(psum, -16)
        );
      m = new_max;
    endfunction
  endclass

  // whether the last rounding of EXP2(y, x) meets an exact half
  function automatic bit exp2_tie(bit [31:0] y, bit [31:0] x);
    longint mantissa;
    int exponent;
    longint delta;
    bit [31:0] d;
    if (y == x) return 0;
    d = att_fp32::add(y, x ^ 32'h8000_0000);
    if (att_fp32::is_inf(d) || !att_fp32::greater(32'h41A0_0000, d)) return 0;
    att_fp32::split(d, mantissa, exponent);
    delta = exponent + 16 >= 0 ? mantissa << (exponent + 16) : mantissa >> -(exponent + 16);
    return delta_tie(int'(delta));
  endfunction

  function automatic longint exp2_interpolated(int delta);
    int i;
    int r;
    i = (delta & 32'hFFFF) >> 10;
    r = delta & 32'h3FF;
    return att_ref_model::exp2_table[i] -
        ((longint'(att_ref_model::exp2_table[i] - att_ref_model::exp2_table[i+1]) * r) >> 10);
  endfunction

  function automatic bit delta_tie(int delta);
    int n;
    longint y;
    n = delta >> 16;
    y = exp2_interpolated(delta);
    return ((y + (64'd1 << (n + 3))) & ((64'd1 << (n + 4)) - 1)) == 0;
  endfunction

  // V of a job as the ring delivers it, and the passes that meet it
  class pv_job;
    int number;
    bit ctx;
    bit [1:0] tag;
    kv_format_e format;
    int heads;
    int tokens;
    int rows;
    int d_code;
    int dim;
    int blocks;
    int pos0;
    bit [1023:0] desc;

    // per block, position and dimension, flattened
    int count[];
    bit [15:0] code[];
    element_t element[];
    int sig[];
    int xv[];
    bit [1:0] kind[];

    att_pass passes[$];
    bit [31:0] acc[ROWS][];
    bit row_seen[ROWS];

    int bsum_ties_even;
    int bsum_ties_up;
    int add_ties_even;
    int add_ties_up;
    int subnormal_sums;
    int special_sums;
    int first_blocks;
    int killed_corrections;

    function new(int number, int heads, int tokens, int d_code, int blocks, kv_format_e format);
      this.number = number;
      this.heads = heads;
      this.tokens = tokens;
      this.rows = heads * tokens;
      this.d_code = d_code;
      this.dim = 64 << d_code;
      this.blocks = blocks;
      this.format = format;
      count = new[blocks];
      code = new[blocks * BLOCK * dim];
      element = new[blocks * BLOCK * dim];
      sig = new[blocks * BLOCK * dim];
      kind = new[blocks * BLOCK * dim];
      xv = new[blocks * dim];
      foreach (count[b]) count[b] = BLOCK;
      foreach (code[i]) code[i] = 0;
      for (int r = 0; r < ROWS; r++) acc[r] = new[dim];
    endfunction

    function int index(int b, int t, int d);
      return (b * BLOCK + t) * dim + d;
    endfunction

    function int passes_per_block();
      return rows > LANES ? 2 : 1;
    endfunction

    // descriptor with G, T and D in place and the rest random
    function void make_desc();
      for (int i = 0; i < 32; i++) desc[32*i+:32] = $urandom;
      desc[32+:5] = 5'(heads);
      desc[40+:5] = 5'(tokens);
      desc[48+:2] = 2'(d_code);
    endfunction

    // block floating point of each dimension over the slice's positions
    function void convert();
      for (int b = 0; b < blocks; b++) begin
        for (int d = 0; d < dim; d++) begin
          element_t column[];
          att_block_vector vector;
          column = new[count[b]];
          for (int t = 0; t < count[b]; t++) begin
            element[index(b, t, d)] = att_ref_model::decode(code[index(b, t, d)], format);
            column[t] = element[index(b, t, d)];
          end
          vector = att_ref_model::to_block(column, format);
          xv[b*dim+d] = vector.exponent;
          for (int t = 0; t < BLOCK; t++) begin
            sig[index(b, t, d)]  = t < count[b] ? vector.values[t] : 0;
            kind[index(b, t, d)] = t < count[b] ? element_class(element[index(b, t, d)]) : 0;
          end
        end
      end
    endfunction

    function att_pass pass_of(int b, int pass);
      return passes[b*passes_per_block()+pass];
    endfunction

    // the block sum of one lane and dimension
    function bit [31:0] block_sum(int b, att_pass item, int lane, int d);
      longint pv;
      bit [31:0] sum;
      bit up;
      bit special;
      element_t columns[][];
      bit visible[];
      bit [31:0] scores[];
      pv = 0;
      for (int t = 0; t < count[b]; t++) pv += longint'(item.p[lane][t]) * sig[index(b, t, d)];
      sum = att_fp32::from_integer(pv, xv[b*dim+d] - 30);
      if (rounding_tie(wide_t'(pv < 0 ? -pv : pv), xv[b*dim+d] - 30, up)) begin
        if (up) bsum_ties_up++;
        else bsum_ties_even++;
      end
      if (sum[30:23] == 0 && sum[22:0] != 0) subnormal_sums++;

      // the model's special sum, only where the column holds a special value
      special = 0;
      for (int t = 0; t < count[b]; t++) if (kind[index(b, t, d)] != CLASS_CODE_FINITE) special = 1;
      if (!special) return sum;
      columns = new[count[b]];
      visible = new[count[b]];
      scores  = new[count[b]];
      for (int t = 0; t < count[b]; t++) begin
        columns[t] = new[d + 1];
        columns[t][d] = element[index(b, t, d)];
        visible[t] = item.visible[lane][t];
        scores[t] = item.zero[lane][t] ? att_fp32::NEG_INF : 0;
      end
      sum = att_ref_model::special_sum(sum, columns, visible, scores, 0, count[b], d);
      if (sum[30:23] == 8'hFF) special_sums++;
      return sum;
    endfunction

    function void compute();
      bsum_ties_even = 0;
      bsum_ties_up = 0;
      add_ties_even = 0;
      add_ties_up = 0;
      subnormal_sums = 0;
      special_sums = 0;
      first_blocks = 0;
      killed_corrections = 0;
      for (int r = 0; r < ROWS; r++) row_seen[r] = 0;
      for (int b = 0; b < blocks; b++) begin
        for (int pass = 0; pass < passes_per_block(); pass++) begin
          att_pass item;
          item = pass_of(b, pass);
          for (int lane = 0; lane < LANES; lane++) begin
            int r;
            r = LANES * pass + lane;
            if (!item.active[lane]) continue;
            if (item.first[lane]) first_blocks++;
            else if (item.corr[lane] == 0) killed_corrections++;
            for (int d = 0; d < dim; d++) begin
              bit [31:0] sum;
              bit [31:0] scaled;
              bit up;
              sum = block_sum(b, item, lane, d);
              if (item.first[lane]) begin
                acc[r][d] = sum;
                continue;
              end
              scaled = att_ref_model::corrected(acc[r][d], item.corr[lane]);
              if (add_tie(scaled, sum, up)) begin
                if (up) add_ties_up++;
                else add_ties_even++;
              end
              acc[r][d] = att_fp32::add(scaled, sum);
            end
            row_seen[r] = 1;
          end
        end
      end
    endfunction
  endclass

endpackage
