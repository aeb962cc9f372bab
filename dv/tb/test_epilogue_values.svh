class test_epilogue_values extends test_base;
  string kind;

  // column scale and bias pairs: signed zeros, rounding ties of every
  // output format, saturation, NaN, infinities and subnormals
  localparam int Pairs = 48;
  localparam bit [63:0] ScaleBias[Pairs] = '{
      {32'h3F80_0000, 32'h0000_0000},
      {32'hBF80_0000, 32'h8000_0000},
      {32'hBF80_0000, 32'h0000_0000},
      {32'h3F80_0000, 32'h8000_0000},
      {32'h3F80_0000, 32'h3F80_8000},
      {32'h3F80_0000, 32'h3F81_8000},
      {32'h3F80_0000, 32'hBF81_8000},
      {32'h3F80_0000, 32'h4188_0000},
      {32'h3F80_0000, 32'h4198_0000},
      {32'h3F80_0000, 32'hBF88_0000},
      {32'h3F80_0000, 32'h3F98_0000},
      {32'h3F80_0000, 32'h3A80_0000},
      {32'h3F80_0000, 32'h3B40_0000},
      {32'h3F80_0000, 32'hBA80_0000},
      {32'h3F80_0000, 32'h43E8_0000},
      {32'h3F80_0000, 32'h447A_0000},
      {32'h3F80_0000, 32'hC974_2400},
      {32'h3F80_0000, 32'h4020_0000},
      {32'h3F80_0000, 32'h4060_0000},
      {32'h3F80_0000, 32'hC020_0000},
      {32'h3F80_0000, 32'h3F00_0000},
      {32'h3F80_0000, 32'hBF00_0000},
      {32'h3F80_0000, 32'h42FD_0000},
      {32'h3F80_0000, 32'h42FF_0000},
      {32'h3F80_0000, 32'hC300_8000},
      {32'h3F80_0000, 32'h4348_0000},
      {32'h3F80_0000, 32'h4F00_0000},
      {32'h3F80_0000, 32'hCF80_0000},
      {32'h3F80_0000, 32'h4EFF_FFFF},
      {32'h3F80_0000, 32'h7F80_0001},
      {32'h3F80_0000, 32'hFFC0_0000},
      {32'h3F80_0000, 32'h7F80_0000},
      {32'h3F80_0000, 32'hFF80_0000},
      {32'h3F80_0000, 32'h7F7F_FFFF},
      {32'h3F80_0000, 32'h0000_0001},
      {32'h7FC0_0001, 32'h3F80_0000},
      {32'h7F80_0000, 32'h0000_0000},
      {32'hFF80_0000, 32'h3F80_0000},
      {32'h7180_0000, 32'h0000_0000},
      {32'hFB80_0000, 32'h3F80_0000},
      {32'h0000_0200, 32'h0000_0000},
      {32'h0000_0000, 32'h40A0_0000},
      {32'h8000_0000, 32'h8000_0000},
      {32'h3F00_0000, 32'h3E80_0000},
      {32'h3F80_0000, 32'h4B00_0001},
      {32'h3F80_0000, 32'h3FC0_0000},
      {32'h3F80_0000, 32'hFF7F_FFFF},
      {32'h3F80_0000, 32'h3F7F_FFFF}
  };

  function new(env e, string name, string kind);
    super.new(e, name);
    this.kind = kind;
  endfunction

  function job make(bit [2:0] in_format, bit [2:0] out_format, bit [3:0] options,
                    int unsigned m = 33, int unsigned n = 35, int unsigned k = 40);
    return e.builder.create_placed(m, n, k, in_format, out_format, options);
  endfunction

  // C input element bits in the output format
  function bit [31:0] c_special(bit [2:0] out_format, int index);
    bit [31:0] fp32[5] = '{
        32'h7FC0_0001,
        32'h7F80_0000,
        32'hFF80_0000,
        32'h8000_0000,
        32'h7F7F_FFFF
    };
    bit [31:0] bf16[5] = '{32'h7F81, 32'h7F80, 32'hFF80, 32'h8000, 32'h7F7F};
    bit [31:0] e4m3[5] = '{32'h7F, 32'hFF, 32'h80, 32'h7E, 32'hFE};
    bit [31:0] int32[5] = '{32'h7FFF_FFFF, 32'h8000_0000, 32'h7FFF_FF80, 32'h8000_0001, 32'h0};
    bit [31:0] int8[5] = '{32'h7F, 32'h80, 32'h7E, 32'h81, 32'h0};
    case (out_format)
      OUT_FP32:  return fp32[index%5];
      OUT_BF16:  return bf16[index%5];
      OUT_E4M3:  return e4m3[index%5];
      OUT_INT32: return int32[index%5];
      default:   return int8[index%5];
    endcase
  endfunction

  function bit [31:0] negative_zero(bit [2:0] out_format);
    case (out_format)
      OUT_FP32: return 32'h8000_0000;
      OUT_BF16: return 32'h8000;
      OUT_E4M3: return 32'h80;
      default:  return 0;
    endcase
  endfunction

  function void set_c(job j, int unsigned row, int unsigned column, bit [31:0] value);
    for (int i = 0; i < j.out_bytes(); i++)
    e.image.set(j.c_address(row, column) + i, value[8*i+:8]);
  endfunction

  // rows 0 to 3 have zero A and a negative zero C, so their value is the
  // bias alone, row 4 sums negative zeros, rows 5 to 7 take special C inputs
  function job special(bit [2:0] in_format, bit [2:0] out_format, bit [3:0] options);
    job j;
    bit [7:0] minus_zero;
    j = make(in_format, out_format, options, 40, Pairs, 40);
    minus_zero = in_format == IN_MXFP4 ? 8'h08 : in_format == IN_INT8 ? 8'h00 : 8'h80;
    for (int unsigned step = 0; step < j.k; step++) begin
      for (int unsigned row = 0; row < 4; row++) e.builder.set_a(j, row, step, 8'h00);
      e.builder.set_a(j, 4, step, minus_zero);
    end
    for (int unsigned column = 0; column < j.n; column++) begin
      e.image.set32(j.column_scale_base + 4 * column, ScaleBias[column][63:32]);
      e.image.set32(j.bias_base + 4 * column, ScaleBias[column][31:0]);
      for (int unsigned row = 0; row < 4; row++) set_c(j, row, column, negative_zero(out_format));
      set_c(j, 4, column, 0);
      for (int unsigned row = 5; row < 8; row++)
      set_c(j, row, column, c_special(out_format, row + column));
    end
    return j;
  endfunction

  // E5M2 with each epilogue step, scale and bias each alone, and the
  // special values, for every output format
  task values();
    bit [2:0] in_formats[4] = '{IN_INT8, IN_E4M3, IN_E5M2, IN_MXFP4};
    e.setup_ring(4);
    foreach (in_formats[i]) begin
      for (int out_format = 0; out_format <= 4; out_format++) begin
        job jobs[$];
        if (in_formats[i] == IN_E5M2) begin
          jobs.push_back(make(in_formats[i], 3'(out_format), 4'b0000));
          jobs.push_back(make(in_formats[i], 3'(out_format), 4'b0001));
          jobs.push_back(make(in_formats[i], 3'(out_format), 4'b0010));
          jobs.push_back(make(in_formats[i], 3'(out_format), 4'b1100));
          jobs.push_back(make(in_formats[i], 3'(out_format), 4'b1111));
        end
        jobs.push_back(make(in_formats[i], 3'(out_format), 4'b0100));
        jobs.push_back(make(in_formats[i], 3'(out_format), 4'b1000));
        jobs.push_back(special(in_formats[i], 3'(out_format), 4'b1110));
        jobs.push_back(special(in_formats[i], 3'(out_format), 4'b1101));
        e.submit(jobs);
        e.wait_done();
      end
    end
  endtask

  // C at an unaligned base and an odd stride, with the bytes around every
  // row recorded before and compared after
  task narrow_c();
    bit [2:0] out_formats[3] = '{OUT_FP32, OUT_BF16, OUT_E4M3};
    int unsigned widths[3] = '{1, 31, 33};
    byte unsigned around[longint unsigned];
    job all_jobs[$];
    e.setup_ring(4);
    foreach (out_formats[o]) begin
      job jobs[$];
      foreach (widths[w]) begin
        for (int options = 0; options < 2; options++) begin
          job j;
          longint unsigned extent;
          j = e.builder.create(33 + 2 * w, widths[w], 40 + o, o == 2 ? IN_MXFP4 : IN_E4M3,
                               out_formats[o]);
          if (w == 0 && options == 0) j.in_format = IN_INT8;
          j.c_input = options;
          j.column_scale = options;
          j.relu = w == 1;
          j.c_stride = 32'(j.c_row_bytes() + 2 * $urandom_range(20) + 1);
          extent = (longint'(j.m) - 1) * j.c_stride + j.c_row_bytes();
          j.c_base = e.builder.allocate(extent, $urandom_range(1, 31));
          e.builder.place(j);
          for (
              longint unsigned addr = (j.c_base & ~64'd31) - 32;
              addr < ((j.c_base + extent + 31) & ~64'd31) + 32;
              addr++
          )
          around[addr] = e.image.get(addr);
          for (int unsigned row = 0; row < j.m; row++)
          for (int unsigned i = 0; i < j.c_row_bytes(); i++) around.delete(j.c_address(row, 0) + i);
          jobs.push_back(j);
          all_jobs.push_back(j);
        end
      end
      e.submit(jobs);
      e.wait_done();
    end
    foreach (around[addr])
      if (e.image.get(addr) != around[addr])
        tb_error($sformatf(
                 "byte %h outside C changed from %h to %h", addr, around[addr], e.image.get(addr)));
    tb_info($sformatf("%0d bytes around C unchanged", around.size()));
  endtask

  virtual task body();
    if (kind == "epilogue_narrow_c") narrow_c();
    else values();
  endtask
endclass
