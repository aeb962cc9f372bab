// reset at chosen points of the traffic
class att_test_reset_states extends att_test_base;
  att_test_reset_first_cycle first_cycle;

  function new(att_env e, string name);
    super.new(e, name);
  endfunction

  virtual function void configure();
    super.configure();
    e.memory.ready_in_reset = 1;
    e.memory.arready_stall_percent = 0;
  endfunction

  function bit in_completion_ring(longint unsigned addr);
    return addr >= e.comp_base && addr < e.comp_base + 32 * e.ring_entries;
  endfunction

  // true in the cycle whose transfer the reset should cut off
  function bit reached(string point);
    case (point)
      "read burst": return e.axi.rvalid && e.axi.rready && !e.axi.rlast;
      "write burst": return e.axi.wvalid && e.axi.wready && !e.axi.wlast;
      "record": return e.axi.awvalid && e.axi.awready && in_completion_ring(e.axi.awaddr);
      "read address": return e.axi.arvalid && !e.axi.arready;
      default: return 0;
    endcase
  endfunction

  task traffic_until(string point);
    att_job jobs[$];
    longint start;
    bit [31:0] status;
    e.setup_ring(3);
    for (int i = 0; i < 4; i++) jobs.push_back(random_job(100, 0));
    if (point == "halted") begin
      longint unsigned addr;
      addr = jobs[1].q_row_address(0);
      e.memory.add_error(addr, addr, 0, 2'b10);
    end
    e.submit(jobs);
    if (point == "read address") begin
      repeat ($urandom_range(50, 400)) @(posedge e.sys.clk);
      e.memory.arready_stall_percent = 100;
    end

    start = e.sys.cycle;
    if (point == "halted")
      do begin
        e.read_reg(REG_STATUS, status);
        if (e.sys.cycle - start > 200_000) break;
      end while (!status[1]);
    else
      do begin
        @(posedge e.sys.clk);
        if (e.sys.cycle - start > 200_000) break;
      end while (!reached(
          point
      ));
    if (e.sys.cycle - start > 200_000)
      tb_error($sformatf("traffic never reached the %s point", point));
    tb_info($sformatf(
            "reset at the %s point, cycle %0d, %0d reads and %0d writes outstanding",
            point,
            e.sys.cycle,
            e.memory.reads_outstanding,
            e.memory.writes_outstanding
            ));

    // whatever the interrupted jobs wrote may stay
    foreach (jobs[i]) e.board.expect_job(jobs[i], 0);
    e.board.allow_bytes(e.comp_base, 32 * e.ring_entries);
    e.memory.arready_stall_percent = 0;
    e.memory.clear_errors();
  endtask

  virtual task body();
    string points[$];
    first_cycle = new(e, name);
    points = '{"read burst", "write burst", "record", "read address", "halted"};
    foreach (points[i]) begin
      att_job jobs[$];
      traffic_until(points[i]);
      first_cycle.reset_with_requests(REG_IRQ_ENABLE, 32'h3, $urandom_range(1, 4));
      e.pending.delete();
      e.expect_reg(REG_STATUS, 0);
      e.expect_reg(REG_CTRL, 0);
      e.expect_reg(REG_IRQ_STATUS, 0);
      e.expect_reg(REG_RING_HEAD, 0);
      e.expect_reg(REG_RING_TAIL, 0);
      e.expect_reg(REG_ERROR_INFO, 0);
      e.expect_reg(REG_JOB_COUNT, 0);
      e.write_reg(REG_IRQ_ENABLE, 0);
      repeat (100) @(posedge e.sys.clk);
      if (e.memory.outstanding() != 0) tb_error("AXI traffic after reset with the engine disabled");
      if (e.sys.irq) tb_error("irq high after reset");

      e.setup_ring(3);
      jobs.push_back(random_job(60, 0));
      jobs.push_back(random_job(60, 0));
      e.submit(jobs);
      e.wait_done();
    end
  endtask
endclass
