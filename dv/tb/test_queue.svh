class test_queue extends test_base;
  bit control;

  function new(env e, string name, bit control);
    super.new(e, name);
    this.control = control;
  endfunction

  virtual function void configure();
    e.memory.read_latency  = 50;
    e.memory.read_jitter   = 30;
    e.memory.write_latency = 40;
  endfunction

  function job make(int unsigned m, int unsigned n, int unsigned k,
                    bit [2:0] out_format = OUT_INT32);
    return e.builder.create_placed(m, n, k, IN_INT8, out_format);
  endfunction

  // distinct descriptors read so far, by ring index
  function int unsigned descriptors_read(longint since, ref bit seen[int unsigned]);
    foreach (e.memory.read_log[i]) begin
      longint unsigned addr;
      addr = e.memory.read_log[i].addr;
      if (e.memory.read_log[i].accept_cycle < since) continue;
      if (addr >= e.ring_base && addr < e.ring_base + 64 * e.ring_entries)
        seen[int'((addr-e.ring_base)/64)] = 1;
    end
    return seen.size();
  endfunction

  function longint first_record_cycle();
    foreach (e.memory.write_log[i])
    if (e.memory.write_log[i].addr >= e.comp_base &&
        e.memory.write_log[i].addr < e.comp_base + 32 * e.ring_entries)
      return e.memory.write_log[i].accept_cycle;
    return -1;
  endfunction

  // polls RING_HEAD while the interrupt is masked
  task wait_head(int unsigned target, longint timeout = 200_000);
    longint start;
    bit [31:0] value;
    start = e.sys.cycle;
    forever begin
      e.read_reg(REG_RING_HEAD, value);
      if (value[15:0] == target) return;
      if (e.sys.irq) tb_error("irq high while masked");
      if (e.sys.cycle - start > timeout) begin
        tb_error($sformatf("RING_HEAD %0d, expected %0d", value[15:0], target));
        return;
      end
      repeat (20) @(posedge e.sys.clk);
    end
  endtask

  // records up to the hardware head are checked without waiting for the tail
  task take_completions();
    bit [31:0] value;
    e.read_reg(REG_IRQ_STATUS, value);
    e.write_reg(REG_IRQ_STATUS, value);
    e.read_reg(REG_RING_HEAD, value);
    while (e.head != value[15:0]) begin
      e.complete(e.pending[e.head]);
      e.pending.delete(e.head);
      e.head = (e.head + 1) % e.ring_entries;
    end
  endtask

  task run_queue();
    job jobs[$];
    bit seen[int unsigned];
    int unsigned count;
    longint first_record;

    // seven mixed shapes at once, then seven more across the ring end
    for (int round = 0; round < 2; round++) begin
      jobs.delete();
      jobs.push_back(make(64, 64, 256));
      jobs.push_back(make(33, 97, 45, OUT_INT8));
      jobs.push_back(make(128, 32, 300));
      jobs.push_back(make(1, 1, 1));
      jobs.push_back(make(32, 200, 31, OUT_INT8));
      jobs.push_back(make(96, 96, 96));
      jobs.push_back(make(31, 33, 65));
      e.submit(jobs);
      if (round == 0) begin
        // at least four descriptors are taken before the first record
        repeat (20) @(posedge e.sys.clk);
        while (first_record_cycle() < 0) @(posedge e.sys.clk);
        foreach (e.memory.read_log[i]) begin
          longint unsigned addr;
          addr = e.memory.read_log[i].addr;
          if (e.memory.read_log[i].accept_cycle <= first_record_cycle() && addr >= e.ring_base &&
              addr < e.ring_base + 64 * e.ring_entries)
            seen[int'((addr-e.ring_base)/64)] = 1;
        end
        tb_info($sformatf("%0d descriptors read before the first record", seen.size()));
        if (seen.size() < 4)
          tb_error($sformatf("only %0d descriptors read before the first record", seen.size()));
      end
      e.wait_done();
    end
  endtask

  task run_control();
    job jobs[$];
    bit [31:0] value;
    bit seen[int unsigned];
    int unsigned stopped_head;
    longint since;

    // done masked, then unmasked with the status still set
    e.write_reg(REG_IRQ_ENABLE, 32'h0);
    jobs.push_back(make(32, 32, 32));
    jobs.push_back(make(64, 33, 40));
    e.submit(jobs);
    wait_head(e.tail);
    e.expect_reg(REG_IRQ_STATUS, 32'h1);
    if (e.sys.irq) tb_error("irq high with IRQ_ENABLE clear");
    e.write_reg(REG_IRQ_ENABLE, 32'h2);
    repeat (3) @(posedge e.sys.clk);
    if (e.sys.irq) tb_error("irq high with only the error interrupt enabled");
    e.write_reg(REG_IRQ_ENABLE, 32'h1);
    repeat (3) @(posedge e.sys.clk);
    if (!e.sys.irq) tb_error("irq low with done set and enabled");
    e.wait_done();
    e.write_reg(REG_IRQ_ENABLE, 32'h3);

    // enable cleared while the ring is busy: fetched jobs finish, the rest
    // wait; at most eight descriptors past the head are fetched, so fourteen
    // jobs leave some unfetched
    jobs.delete();
    for (int i = 0; i < 14; i++) jobs.push_back(make(64, 64, 256));
    since = e.sys.cycle;
    e.submit(jobs);
    repeat (300) @(posedge e.sys.clk);
    e.write_reg(REG_CTRL, 32'h0);
    for (int poll = 0; poll < 10000; poll++) begin
      e.read_reg(REG_STATUS, value);
      if (!value[0]) break;
      repeat (20) @(posedge e.sys.clk);
    end
    if (value[0]) tb_error("engine still busy long after CTRL.enable was cleared");
    repeat (500) @(posedge e.sys.clk);
    e.read_reg(REG_RING_HEAD, value);
    stopped_head = value[15:0];
    void'(descriptors_read(since, seen));
    tb_info($sformatf(
            "stopped at head %0d of %0d, %0d descriptors read", stopped_head, e.tail, seen.size()));
    if (stopped_head == e.tail) tb_error("every job ran although CTRL.enable was cleared");
    foreach (seen[index]) begin
      int unsigned distance;
      distance = (index + e.ring_entries - e.head) % e.ring_entries;
      if (distance >= (stopped_head + e.ring_entries - e.head) % e.ring_entries)
        tb_error($sformatf("descriptor %0d was read but never completed while disabled", index));
    end
    take_completions();
    e.write_reg(REG_CTRL, 32'h1);
    e.wait_done();
  endtask

  virtual task body();
    e.setup_ring(control ? 4 : 3);
    if (control) run_control();
    else run_queue();
  endtask
endclass
