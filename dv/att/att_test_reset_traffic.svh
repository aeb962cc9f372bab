// reset lands while reads, writes and records are in flight; the registers
// come back at their reset values and the engine works afterwards
class att_test_reset_traffic extends att_test_base;
  function new(att_env e, string name);
    super.new(e, name);
  endfunction

  virtual function void configure();
    super.configure();
    e.memory.ready_in_reset = 1;
  endfunction

  virtual task body();
    att_job jobs[$];
    int unsigned delays[3] = '{150, 900, 2500};
    foreach (delays[round]) begin
      e.setup_ring(3);
      jobs.delete();
      for (int i = 0; i < 4; i++) jobs.push_back(random_job(120, 0));
      e.submit(jobs);
      repeat (delays[round] + $urandom_range(100)) @(posedge e.sys.clk);

      // whatever the interrupted jobs wrote may stay
      foreach (jobs[i]) e.board.expect_job(jobs[i], 0);
      e.board.allow_bytes(e.comp_base, 32 * e.ring_entries);
      e.reset_dut($urandom_range(1, 4));

      // the first access after reset is a write in odd rounds, a read otherwise
      if (round % 2 == 1) begin
        e.write_reg(REG_IRQ_ENABLE, 32'h3);
        e.expect_reg(REG_IRQ_ENABLE, 32'h3);
        e.write_reg(REG_IRQ_ENABLE, 32'h0);
      end
      e.expect_reg(REG_ID, ID_VALUE);
      e.expect_reg(REG_STATUS, 0);
      e.expect_reg(REG_RING_HEAD, 0);
      e.expect_reg(REG_RING_TAIL, 0);
      e.expect_reg(REG_JOB_COUNT, 0);
      e.expect_reg(REG_CTRL, 0);
      e.expect_reg(REG_IRQ_STATUS, 0);
      if (e.sys.irq) tb_error("irq high after reset");
      repeat (200) @(posedge e.sys.clk);
      if (e.memory.outstanding() != 0)
        tb_error("engine issued AXI traffic while disabled after reset");
      e.pending.delete();
    end

    e.setup_ring(3);
    jobs.delete();
    for (int i = 0; i < 3; i++) jobs.push_back(random_job(80, 0));
    e.submit(jobs);
    e.wait_done();
  endtask
endclass
