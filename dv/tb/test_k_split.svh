class test_k_split extends test_base;
  function new(env e, string name);
    super.new(e, name);
  endfunction

  virtual function void configure();
    e.memory.read_latency  = 40;
    e.memory.read_jitter   = 20;
    e.memory.write_latency = 60;
    e.memory.write_jitter  = 40;
  endfunction

  // a job over K steps first to first + k - 1 of the whole job's operands
  function job part(job whole, int unsigned first, int unsigned k);
    job j;
    j = e.builder.create(whole.m, whole.n, k, whole.in_format, whole.out_format);
    j.a_stride = whole.a_stride;
    j.b_stride = whole.b_stride;
    j.a_base = whole.a_base + j.row_bytes_of(first);
    j.b_base = whole.b_base + longint'(first) * whole.b_stride;
    if (whole.in_format == IN_MXFP4) begin
      j.a_scale_base = whole.a_scale_base + longint'(first / 32) * whole.m;
      j.b_scale_base = whole.b_scale_base + longint'(first / 32) * whole.n;
    end
    j.c_stride = whole.c_stride + 32'($urandom_range(3) * 4);
    j.c_base   = e.builder.allocate((longint'(j.m) - 1) * j.c_stride + j.c_row_bytes());
    return j;
  endfunction

  // the second half reads C only after the first half's record has its
  // response. The scoreboard's order check is off for it, because it would
  // take the first half's writes to the shared C as the second half's.
  function void check_gate(job first, job second);
    longint record_done;
    longint unsigned record;
    longint unsigned low;
    longint unsigned high;
    int unsigned reads;
    record = e.comp_base + 32 * longint'(first.ring_index);
    record_done = -1;
    foreach (e.memory.write_log[i])
    if (e.memory.write_log[i].addr == record && e.memory.write_log[i].accept_cycle >= first.submit_cycle)
      record_done = e.memory.write_log[i].done_cycle;
    low   = first.c_base & ~64'd31;
    high  = first.c_address(first.m - 1, first.n - 1) + first.out_bytes() - 1;
    reads = 0;
    foreach (e.memory.read_log[i]) begin
      if (e.memory.read_log[i].accept_cycle < second.submit_cycle) continue;
      if (e.memory.read_log[i].addr > high ||
          e.memory.read_log[i].addr + 32 * e.memory.read_log[i].beats <= low)
        continue;
      reads++;
      if (record_done < 0 || e.memory.read_log[i].accept_cycle <= record_done)
        tb_error($sformatf(
                 "second half read C at cycle %0d, before the first half's record response at %0d",
                 e.memory.read_log[i].accept_cycle,
                 record_done
                 ));
    end
    if (reads == 0) tb_error("no C input read of the second half seen");
  endfunction

  // exact value of one operand element
  function real element(job j, bit is_b, int unsigned row, int unsigned column);
    longint mantissa;
    int exponent;
    bit is_nan;
    bit is_inf;
    ref_model::decode(j.in_format, ref_model::operand_code(e.image, j, is_b, row, column), mantissa,
                      exponent, is_nan, is_inf);
    return real'(mantissa) * (2.0 ** exponent);
  endfunction

  // the chained result against the single job: exact for INT8, otherwise
  // within both jobs' rounding bounds added together
  function void compare(job whole, job second);
    int unsigned errors;
    int unsigned groups;
    errors = 0;
    groups = whole.groups();
    for (int unsigned row = 0; row < whole.m; row++) begin
      for (int unsigned column = 0; column < whole.n; column++) begin
        bit [31:0] single;
        bit [31:0] chained;
        real magnitude;
        real bound;
        real difference;
        single  = ref_model::read_element(e.image, whole, row, column);
        chained = ref_model::read_element(e.image, second, row, column);
        if (whole.in_format == IN_INT8) begin
          if (single != chained && errors++ < 8)
            tb_error($sformatf(
                     "split C(%0d, %0d) is %h, the single job gave %h", row, column, chained, single
                     ));
          continue;
        end
        magnitude = 0.0;
        for (int unsigned g = 0; g < groups; g++) begin
          real scale;
          real group;
          int  exponent;
          exponent = 0;
          if (whole.in_format == IN_MXFP4)
            exponent = int'(e.image.get(
                whole.a_scale_base + g * whole.m + row
            )) + int'(e.image.get(
                whole.b_scale_base + g * whole.n + column
            )) - 254;
          scale = 2.0 ** exponent;
          group = 0.0;
          for (int unsigned step = 32 * g; step < 32 * g + 32 && step < whole.k; step++) begin
            real product;
            product = element(whole, 0, row, step) * element(whole, 1, step, column);
            group += product < 0 ? -product : product;
          end
          if (whole.in_format == IN_E5M2) group += 32.0 * (2.0 ** -16);
          magnitude += group * scale;
        end
        bound = (2.0 * groups + 2.0) * (2.0 ** -24) * magnitude * 1.0001 +
            (2.0 * groups + 2.0) * (2.0 ** -149);
        difference = ref_model::fp32_to_real(chained) - ref_model::fp32_to_real(single);
        if (difference < 0) difference = -difference;
        if (!(difference <= bound) && errors++ < 8)
          tb_error($sformatf(
                   "split C(%0d, %0d) is %h, the single job gave %h, beyond the bound %g",
                   row,
                   column,
                   chained,
                   single,
                   bound
                   ));
      end
    end
    if (errors > 0)
      tb_error($sformatf(
               "format %0d: %0d split elements differ from the single job", whole.in_format, errors
               ));
  endfunction

  // K split at a group boundary into two jobs, the second adding the
  // first one's C, against one job over the whole K
  virtual task body();
    bit [2:0] formats[4] = '{IN_INT8, IN_E4M3, IN_E5M2, IN_MXFP4};
    int unsigned splits[4] = '{96, 64, 160, 128};
    e.setup_ring(3);
    foreach (formats[f]) begin
      job whole;
      job first;
      job second;
      whole = e.builder.create_placed(48 + 8 * f, 40 + 16 * f, splits[f] + 100 + 20 * f, formats[f],
                                      formats[f] == IN_INT8 ? OUT_INT32 : OUT_FP32);
      first = part(whole, 0, splits[f]);
      second = part(whole, splits[f], whole.k - splits[f]);
      second.c_base = first.c_base;
      second.c_stride = first.c_stride;
      second.c_input = 1;
      second.follows_record = 0;
      first.check_result = 0;
      e.queue_chained(first, second);
      e.queue_job(whole);
      e.ring_doorbell();
      e.wait_done();
      check_gate(first, second);
      compare(whole, second);
    end
  endtask
endclass
