class test_base;
  env e;
  string name;

  function new(env e, string name);
    this.e = e;
    this.name = name;
  endfunction

  virtual function void configure();
  endfunction

  virtual task body();
  endtask

  task run();
    configure();
    e.start();
    e.reset_dut();
    e.expect_reg(REG_ID, ID_VALUE);
    e.expect_reg(REG_STATUS, 0);
    e.expect_reg(REG_RING_HEAD, 0);
    body();
    e.finish();
  endtask

  // shapes, strides and flags drawn for mixed queues
  function job random_int8_job(int unsigned max_dim, bit allow_transpose);
    job j;
    int unsigned m;
    int unsigned n;
    int unsigned k;
    m = pick_dimension(max_dim);
    n = pick_dimension(max_dim);
    k = pick_dimension(max_dim);
    j = e.builder.create(m, n, k, IN_INT8, $urandom_range(1) ? OUT_INT32 : OUT_INT8);
    if (allow_transpose) begin
      j.transpose_a = $urandom_range(1);
      j.transpose_b = $urandom_range(1);
    end
    if ($urandom_range(2) == 0) j.a_stride = 32'(j.a_row_bytes() + $urandom_range(70));
    if ($urandom_range(2) == 0) j.b_stride = 32'(j.b_row_bytes() + $urandom_range(70));
    if ($urandom_range(2) == 0) j.c_stride = 32'(j.c_row_bytes() + $urandom_range(70));
    j.fence = $urandom_range(7) == 0;
    e.builder.place(j);
    return j;
  endfunction

  function int unsigned pick_dimension(int unsigned max_dim);
    case ($urandom_range(
        5
    ))
      0: return 1;
      1: return 31 + $urandom_range(2);
      2: return 32 * $urandom_range(1, (max_dim + 31) / 32);
      default: return $urandom_range(1, max_dim);
    endcase
  endfunction
endclass
