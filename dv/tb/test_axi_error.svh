class test_axi_error extends test_base;
  int kind;

  function new(env e, string name, int kind);
    super.new(e, name);
    this.kind = kind;
  endfunction

  virtual function void configure();
    e.memory.read_latency  = 40;
    e.memory.write_latency = 20;
  endfunction

  // the second job fails part way, the two behind it are discarded and
  // fetched again after the resume
  virtual task body();
    job jobs[$];
    job target;
    longint unsigned addr;
    bit [1:0] resp;
    e.setup_ring(3);
    jobs.push_back(e.builder.create_placed(64, 64, 64));
    jobs.push_back(e.builder.create_placed(64, 64, 512));
    jobs.push_back(e.builder.create_placed(64, 32, 96));
    jobs.push_back(e.builder.create_placed(32, 64, 33));
    if (kind == 3) jobs[1] = e.builder.create_placed(64, 64, 512, IN_MXFP4, OUT_FP32);
    target = jobs[1];
    resp   = $urandom_range(1) ? 2'b10 : 2'b11;
    case (kind)
      0: begin
        addr = target.a_base + 40 * target.a_stride + 300;
        e.memory.add_error(addr, addr, 0, resp);
        target.expected_code = 8'h11;
      end
      1: begin
        addr = target.c_address(40, 5);
        e.memory.add_error(addr, addr, 1, resp);
        target.expected_code = 8'h15;
      end
      3: begin
        addr = target.b_scale_base + 9 * target.n + 17;
        e.memory.add_error(addr, addr, 0, resp);
        target.expected_code = 8'h12;
      end
      5: begin
        // the failing burst is the job's last, so its response is the last
        // one the job waits for
        addr = target.c_address(63, 63);
        e.memory.add_error(addr, addr, 1, resp);
        target.expected_code = 8'h15;
      end
      4: begin
        addr = e.comp_base + 32 * 1 + 8;
        e.memory.add_error(addr, addr, 1, resp);
        target.expected_code = 8'hFF;
      end
      default: begin
        addr = e.ring_base + 64 * 1 + 40;
        e.memory.add_error(addr, addr, 0, resp);
        target.expected_code = 8'h10;
      end
    endcase
    e.submit(jobs);
    e.wait_done();
    if (e.errors_seen != 1) tb_error($sformatf("%0d error records, expected 1", e.errors_seen));
    if (e.last_error_resp != resp)
      tb_error($sformatf("ERROR_INFO response %0d, expected %0d", e.last_error_resp, resp));
    if (e.memory.error_hits == 0) tb_error("the injected error was never hit");
    e.memory.clear_errors();

    // a clean queue after the restart
    jobs.delete();
    jobs.push_back(e.builder.create_placed(32, 32, 32));
    jobs.push_back(e.builder.create_placed(33, 31, 65));
    e.submit(jobs);
    e.wait_done();
  endtask
endclass
