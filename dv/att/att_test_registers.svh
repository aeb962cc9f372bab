// reset values, read-only bits, strobes, unmapped offsets, writes while
// busy, and a ring set up again without a reset
class att_test_registers extends att_test_base;
  localparam bit [11:0] Unmapped = 12'h0F0;

  function new(att_env e, string name);
    super.new(e, name);
  endfunction

  virtual task body();
    att_job jobs[$];
    bit [11:0] offsets[$] = '{
        REG_CTRL,
        REG_STATUS,
        REG_IRQ_STATUS,
        REG_IRQ_ENABLE,
        REG_RING_BASE_LO,
        REG_RING_BASE_HI,
        REG_RING_SIZE,
        REG_RING_TAIL,
        REG_RING_HEAD,
        REG_COMP_BASE_LO,
        REG_COMP_BASE_HI,
        REG_ERROR_INFO,
        REG_JOB_COUNT,
        Unmapped
    };
    bit [1:0] resp;
    foreach (offsets[i]) e.expect_reg(offsets[i], 0);

    // low bits of the bases read as zero, strobes are honoured per byte
    e.write_reg(REG_RING_BASE_LO, 32'hFFFF_FFFF);
    e.expect_reg(REG_RING_BASE_LO, 32'hFFFF_FF80);
    e.write_reg(REG_COMP_BASE_LO, 32'hFFFF_FFFF);
    e.expect_reg(REG_COMP_BASE_LO, 32'hFFFF_FFE0);
    e.write_reg(REG_RING_BASE_HI, 32'h0000_ABCD);
    e.expect_reg(REG_RING_BASE_HI, 32'h0000_ABCD, 32'h0000_FFFF);
    e.write_reg(REG_RING_SIZE, 32'h5);
    e.expect_reg(REG_RING_SIZE, 32'h5, 32'h1F);
    e.host.write(REG_RING_BASE_LO, 32'h1234_5600, resp, 4'b0010);
    e.expect_reg(REG_RING_BASE_LO, 32'hFFFF_5680);
    e.write_reg(REG_IRQ_ENABLE, 32'h3);
    e.host.write(REG_IRQ_ENABLE, 32'h0, resp, 4'b0000);
    e.expect_reg(REG_IRQ_ENABLE, 32'h3, 32'h3);
    e.write_reg(REG_IRQ_ENABLE, 32'h0);
    e.write_reg(Unmapped, 32'hFFFF_FFFF);
    e.expect_reg(Unmapped, 0);
    e.write_reg(REG_ID, 32'h0);
    e.expect_reg(REG_ID, ID_VALUE);
    e.write_reg(REG_CTRL, 32'h2);
    e.expect_reg(REG_CTRL, 32'h0, 32'h3);

    // a write that is allowed only while idle is refused while a job runs
    e.setup_ring(3);
    jobs.push_back(e.builder.create(KV_BF16, 0, 8, 1, 400, 0, 400));
    e.builder.place(jobs[0]);
    e.submit(jobs);
    repeat (60) @(posedge e.sys.clk);
    e.write_reg(REG_RING_SIZE, 32'h2, 2'b10);
    e.expect_reg(REG_RING_SIZE, 32'h3, 32'h1F);
    e.wait_done();

    // a ring set up again starts at entry 0
    repeat (3) begin
      jobs.delete();
      jobs.push_back(random_job(40, 0));
      e.submit(jobs);
      e.wait_done();
    end
    e.expect_reg(REG_RING_HEAD, 4, 32'hFFFF);
    e.write_reg(REG_RING_SIZE, 32'h3);
    e.expect_reg(REG_RING_HEAD, 0, 32'hFFFF);
    e.expect_reg(REG_RING_TAIL, 0, 32'hFFFF);
    e.setup_ring(3);
    jobs.delete();
    for (int i = 0; i < 2; i++) jobs.push_back(random_job(40, 0));
    e.submit(jobs);
    e.wait_done();
  endtask
endclass
