class test_epilogue_error extends test_base;
  bit c_input_error;
  bit [1:0] resp;

  function new(env e, string name, bit c_input_error, bit [1:0] resp);
    super.new(e, name);
    this.c_input_error = c_input_error;
    this.resp = resp;
  endfunction

  virtual function void configure();
    e.memory.read_latency  = 40;
    e.memory.write_latency = 20;
  endfunction

  function job make(int unsigned m, int unsigned n, int unsigned k, bit [3:0] options,
                    bit [2:0] out_format = OUT_INT32);
    return e.builder.create_placed(m, n, k, IN_INT8, out_format, options);
  endfunction

  // cycle of the first C write burst of a job accepted before the given cycle
  function longint first_c_write(job j, longint limit);
    longint unsigned low;
    longint unsigned high;
    low  = j.c_base & ~64'd31;
    high = j.c_address(j.m - 1, j.n - 1) + j.out_bytes() - 1;
    foreach (e.memory.write_log[i]) begin
      if (e.memory.write_log[i].accept_cycle >= limit) continue;
      if (e.memory.write_log[i].addr + 32 * e.memory.write_log[i].beats <= low ||
          e.memory.write_log[i].addr > high)
        continue;
      return e.memory.write_log[i].accept_cycle;
    end
    return -1;
  endfunction

  // the second job fails on a read of its second block, after the first
  // block's C is out; the jobs behind it use the vector and C input paths
  // again after the resume
  virtual task body();
    job jobs[$];
    job target;
    longint unsigned addr;
    longint error_cycle;
    e.setup_ring(3);
    jobs.push_back(make(64, 64, 64, 4'b1110));
    if (c_input_error) begin
      target = make(256, 256, 64, 4'b0010);
      addr = target.c_address(200, 10);
      target.expected_code = 8'h14;
    end else begin
      target = make(256, 256, 64, 4'b1100, OUT_FP32);
      addr = target.bias_base + 4 * 200;
      target.expected_code = 8'h13;
    end
    jobs.push_back(target);
    jobs.push_back(make(64, 96, 64, 4'b1101, OUT_BF16));
    jobs.push_back(make(33, 64, 40, 4'b0011));
    jobs.push_back(make(32, 40, 33, 4'b1110, OUT_FP32));
    e.memory.add_error(addr, addr, 0, resp);
    e.submit(jobs);
    e.wait_done();
    if (e.errors_seen != 1) tb_error($sformatf("%0d error records, expected 1", e.errors_seen));
    if (e.last_error_code != target.expected_code)
      tb_error($sformatf("error code %h, expected %h", e.last_error_code, target.expected_code));
    if (e.last_error_resp != resp)
      tb_error($sformatf("ERROR_INFO response %0d, expected %0d", e.last_error_resp, resp));
    if (e.memory.error_hits == 0) tb_error("the injected error was never hit");

    // the failing beat must come after some C of the job was written
    error_cycle = -1;
    foreach (e.memory.read_log[i])
      if (e.memory.read_log[i].resp != 0 && error_cycle < 0)
        error_cycle = e.memory.read_log[i].done_cycle;
    if (first_c_write(target, error_cycle) < 0)
      tb_error($sformatf("error returned at cycle %0d before any C write of the job", error_cycle));
    e.memory.clear_errors();

    // a clean queue after the restart
    jobs.delete();
    jobs.push_back(make(64, 64, 96, 4'b1111, OUT_E4M3));
    jobs.push_back(make(32, 33, 32, 4'b0010));
    jobs.push_back(make(40, 32, 64, 4'b1100, OUT_INT8));
    e.submit(jobs);
    e.wait_done();
  endtask
endclass
