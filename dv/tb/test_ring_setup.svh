class test_ring_setup extends test_base;
  function new(env e, string name);
    super.new(e, name);
  endfunction

  function job make(int unsigned size);
    return e.builder.create_placed(size, size, size);
  endfunction

  virtual task body();
    job jobs[$];
    bit [31:0] status;
    bit [31:0] base_before;

    // first ring, left at a nonzero head
    e.setup_ring(3);
    for (int i = 0; i < 3; i++) jobs.push_back(make(32));
    e.submit(jobs);
    e.wait_done();

    // idle-only registers refuse writes while a job runs
    jobs.delete();
    jobs.push_back(make(96));
    e.submit(jobs);
    e.read_reg(REG_RING_BASE_LO, base_before);
    for (int poll = 0; poll < 20; poll++) begin
      e.read_reg(REG_STATUS, status);
      if (status[0]) break;
    end
    if (status[0]) begin
      e.write_reg(REG_RING_SIZE, 32'd5, 2'b10);
      e.write_reg(REG_RING_BASE_LO, base_before + 32'h1000, 2'b10);
      e.expect_reg(REG_RING_SIZE, 32'd3, 32'h1F);
      e.expect_reg(REG_RING_BASE_LO, base_before);
    end else tb_error("engine never busy after RING_TAIL");
    e.wait_done();
    e.expect_reg(REG_RING_HEAD, 4);

    // second ring without reset starts at entry 0
    e.setup_ring(2);
    e.expect_reg(REG_RING_HEAD, 0);
    e.expect_reg(REG_RING_TAIL, 0);
    jobs.delete();
    for (int i = 0; i < 3; i++) jobs.push_back(make(33));
    e.submit(jobs);
    e.wait_done();

    // size only, same base
    e.write_reg(REG_RING_SIZE, 32'd1);
    e.ring_entries = 2;
    e.head = 0;
    e.tail = 0;
    e.expect_reg(REG_RING_HEAD, 0);
    jobs.delete();
    jobs.push_back(make(31));
    e.submit(jobs);
    e.wait_done();
    jobs.delete();
    jobs.push_back(make(1));
    e.submit(jobs);
    e.wait_done();

    // out-of-range sizes are clamped
    e.write_reg(REG_RING_SIZE, 32'd0);
    e.expect_reg(REG_RING_HEAD, 0);
    e.write_reg(REG_RING_SIZE, 32'd1);
  endtask
endclass
