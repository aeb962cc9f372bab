class test_shape_list extends test_base;
  string kind;

  function new(env e, string name, string kind);
    super.new(e, name);
    this.kind = kind;
  endfunction

  virtual function void configure();
    e.memory.read_latency = 60;
    e.memory.read_jitter  = 40;
  endfunction

  function job make(int unsigned m, int unsigned n, int unsigned k, bit [2:0] in_format,
                    bit [2:0] out_format, bit transpose_a, bit transpose_b);
    job j;
    j = e.builder.create(m, n, k, in_format, out_format);
    j.transpose_a = transpose_a;
    j.transpose_b = transpose_b;
    e.builder.place(j);
    return j;
  endfunction

  // thin blocks whose panel rows are padded to whole words, and a format
  // change with no gap between the jobs
  virtual task body();
    job jobs[$];
    e.setup_ring(3);
    case (kind)
      "int8_thin": begin
        jobs.push_back(make(480, 32, 300, IN_INT8, OUT_INT32, 0, 0));
        jobs.push_back(make(32, 480, 300, IN_INT8, OUT_INT32, 0, 0));
        jobs.push_back(make(480, 32, 520, IN_INT8, OUT_INT32, 0, 0));
      end
      "mxfp4_thin": begin
        jobs.push_back(make(32, 480, 256, IN_MXFP4, OUT_FP32, 0, 1));
        jobs.push_back(make(480, 32, 256, IN_MXFP4, OUT_FP32, 1, 0));
      end
      default: begin
        jobs.push_back(make(128, 128, 352, IN_MXFP4, OUT_FP32, 0, 0));
        jobs.push_back(make(128, 96, 256, IN_INT8, OUT_INT32, 1, 0));
      end
    endcase
    e.submit(jobs);
    e.wait_done();
  endtask
endclass
