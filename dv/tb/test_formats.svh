class test_formats extends test_base;
  string kind;

  function new(env e, string name, string kind);
    super.new(e, name);
    this.kind = kind;
  endfunction

  virtual function void configure();
    e.memory.read_latency = 50;
    e.memory.read_jitter  = 30;
  endfunction

  function job make(bit [2:0] in_format, int unsigned m, int unsigned n, int unsigned k,
                    bit transpose_a, bit transpose_b, int unsigned a_stride = 0,
                    int unsigned b_stride = 0);
    job j;
    j = e.builder.create(m, n, k, in_format, in_format == IN_INT8 ? OUT_INT32 : OUT_FP32);
    j.transpose_a = transpose_a;
    j.transpose_b = transpose_b;
    j.a_stride = a_stride;
    j.b_stride = b_stride;
    e.builder.place(j);
    return j;
  endfunction

  // every input format with natural and transposed A and B
  task format_transpose();
    bit [2:0] formats[4] = '{IN_INT8, IN_E4M3, IN_E5M2, IN_MXFP4};
    foreach (formats[f]) begin
      job jobs[$];
      for (int layout = 0; layout < 4; layout++)
      jobs.push_back(
          make(formats[f], 37 + 8 * layout, 70 - 4 * layout, 100 + 2 * f, layout[0], layout[1]));
      e.submit(jobs);
      e.wait_done();
    end
  endtask

  // transposed rows a multiple of 256 bytes apart would all start in one
  // bank under a flat placement
  task bank_stride();
    bit [2:0] formats[4] = '{IN_INT8, IN_E4M3, IN_E5M2, IN_MXFP4};
    foreach (formats[f]) begin
      job jobs[$];
      int unsigned scale;
      scale = formats[f] == IN_MXFP4 ? 2 : 1;
      jobs.push_back(make(formats[f], 256 * scale, 32, 64, 1, 0));
      jobs.push_back(make(formats[f], 70, 40, 96, 1, 0, 512));
      jobs.push_back(make(formats[f], 32, 64, 256 * scale, 0, 1));
      jobs.push_back(make(formats[f], 40, 33, 100, 0, 1, 0, 768));
      jobs.push_back(make(formats[f], 64, 64, 256 * scale, 1, 1));
      e.submit(jobs);
      e.wait_done();
    end
  endtask

  // the 1 x 16 block with padded MXFP4 panel rows
  task mxfp4_wide();
    job jobs[$];
    jobs.push_back(make(IN_MXFP4, 32, 512, 1024, 0, 1));
    e.submit(jobs);
    e.wait_done();
  endtask

  virtual task body();
    e.setup_ring(4);
    case (kind)
      "format_transpose": format_transpose();
      "bank_stride_formats": bank_stride();
      default: mxfp4_wide();
    endcase
  endtask
endclass
