class env;
  virtual bmx_axil_if sys;
  virtual bmx_axi_if axi;
  mem_image image;
  axi_memory memory;
  order_monitor order;
  axil_driver host;
  job_builder builder;
  scoreboard board;
  job_coverage coverage;

  // software view of the rings
  longint unsigned ring_base;
  longint unsigned comp_base;
  int unsigned ring_entries;
  int unsigned tail;
  int unsigned head;
  job pending[int unsigned];
  int unsigned job_count;
  bit auto_resume = 1;
  bit check_halted = 1;
  int unsigned errors_seen;
  bit [7:0] last_error_code;
  int unsigned last_error_index;
  bit [1:0] last_error_resp;
  string dump_dir;
  longint irq_cycle;
  longint doorbell_cycle;
  longint unsigned ring_regions[$][2];
  int unsigned descriptor_submissions[longint unsigned];
  bit descriptors_discarded;

  function new(virtual bmx_axil_if sys, virtual bmx_axi_if axi);
    this.sys = sys;
    this.axi = axi;
    image = new($urandom);
    memory = new(axi, sys, image);
    order = new(axi, sys);
    host = new(sys);
    builder = new(image, 64'h0000_A000_0000_0000 + 64'($urandom_range(255)) * 64'h1_0000_0000);
    board = new(image, memory);
    coverage = new();
    void'($value$plusargs("DUMP=%s", dump_dir));
  endfunction

  task start();
    host.idle();
    fork
      memory.run();
      order.run();
    join_none
  endtask

  task reset_dut(int cycles = 8);
    sys.rst_n <= 0;
    host.idle();
    repeat (cycles) @(posedge sys.clk);
    sys.rst_n <= 1;
    if (ring_regions.size() > 0) descriptors_discarded = 1;
    head = 0;
    tail = 0;
    job_count = 0;
    board.last_record_done = -1;
  endtask

  task write_reg(bit [11:0] addr, bit [31:0] data, bit [1:0] expected_resp = 2'b00);
    bit [1:0] resp;
    host.write(addr, data, resp);
    if (resp != expected_resp)
      tb_error($sformatf(
               "register write %h <= %h answered %0d, expected %0d", addr, data, resp, expected_resp
               ));
  endtask

  task read_reg(bit [11:0] addr, output bit [31:0] data);
    bit [1:0] resp;
    host.read(addr, data, resp);
    if (resp != 0) tb_error($sformatf("register read %h answered %0d", addr, resp));
  endtask

  task expect_reg(bit [11:0] addr, bit [31:0] expected, bit [31:0] mask = 32'hFFFF_FFFF);
    bit [31:0] data;
    read_reg(addr, data);
    if ((data & mask) != (expected & mask))
      tb_error($sformatf("register %h reads %h, expected %h (mask %h)", addr, data, expected, mask
               ));
  endtask

  // rings are placed in their own area, the completion ring cleared
  task setup_ring(int log2_entries, longint unsigned base = 0, longint unsigned completions = 0);
    ring_entries = 1 << log2_entries;
    ring_base = base != 0 ? base : builder.allocate(64 * ring_entries + 64, 0) & ~64'd63;
    comp_base = completions != 0 ? completions : builder.allocate(32 * ring_entries, 0);
    image.fill_value(comp_base, 32 * ring_entries, 8'h00);
    ring_regions.push_back('{ring_base, ring_base + 64 * ring_entries});
    memory.add_region(ring_base, 64 * ring_entries, PHASE_DESCRIPTOR_READ, PHASE_UNKNOWN);
    memory.add_region(comp_base, 32 * ring_entries, PHASE_UNKNOWN, PHASE_RECORD_WRITE);
    write_reg(REG_RING_BASE_LO, ring_base[31:0]);
    write_reg(REG_RING_BASE_HI, {16'h0, ring_base[47:32]});
    write_reg(REG_RING_SIZE, log2_entries);
    write_reg(REG_COMP_BASE_LO, comp_base[31:0]);
    write_reg(REG_COMP_BASE_HI, {16'h0, comp_base[47:32]});
    write_reg(REG_IRQ_ENABLE, 32'h3);
    write_reg(REG_CTRL, 32'h1);
    head = 0;
    tail = 0;
    pending.delete();
  endtask

  // descriptors go into the ring, expectations into the scoreboard, then
  // one RING_TAIL write hands them over
  task submit(job jobs[$], bit write_tail = 1);
    foreach (jobs[i]) queue_job(jobs[i]);
    if (write_tail) ring_doorbell();
  endtask

  function void queue_job(job j);
    bit [7:0] code;
    if ((tail + 1) % ring_entries == head) tb_error("test queued more jobs than the ring holds");
    j.ring_index   = tail;
    j.submit_cycle = sys.cycle;
    j.write_descriptor(image, ring_base + 64 * longint'(tail));
    if (descriptor_submissions.exists(ring_base + 64 * longint'(tail)))
      descriptor_submissions[ring_base+64*longint'(tail)]++;
    else descriptor_submissions[ring_base+64*longint'(tail)] = 1;
    code = ref_model::validate(j);
    if (code != 0) j.expected_code = code;
    if (code == 0) begin
      coverage.sample(j);
      add_regions(j);
    end
    // a job whose record fails still writes its whole C
    if (j.expected_code == 0 || j.expected_code == 8'hFF) ref_model::compute(j, image, j.expected);
    if (dump_dir != "" && j.expected_code == 0) dump_inputs(j);
    pending[tail] = j;
    tail = (tail + 1) % ring_entries;
  endfunction

  // the second job is modelled on the first job's expected C, which is put
  // in memory only while the second job's result is computed
  function void queue_chained(job first, job second);
    byte unsigned saved[longint unsigned];
    queue_job(first);
    for (int unsigned row = 0; row < first.m; row++) begin
      for (int unsigned column = 0; column < first.n; column++) begin
        bit [31:0] value;
        longint unsigned addr;
        value = first.expected[row*first.n+column];
        addr  = first.c_address(row, column);
        for (int i = 0; i < first.out_bytes(); i++) begin
          saved[addr+i] = image.get(addr + i);
          image.set(addr + i, value[8*i+:8]);
        end
      end
    end
    queue_job(second);
    foreach (saved[addr]) image.set(addr, saved[addr]);
  endfunction

  function void add_regions(job j);
    memory.add_region(j.a_base, (j.a_rows() - 1) * j.a_stride + j.a_row_bytes(), PHASE_OPERAND_READ,
                      PHASE_UNKNOWN);
    memory.add_region(j.b_base, (j.b_rows() - 1) * j.b_stride + j.b_row_bytes(), PHASE_OPERAND_READ,
                      PHASE_UNKNOWN);
    memory.add_region(j.c_base, (longint'(j.m) - 1) * j.c_stride + j.c_row_bytes(),
                      PHASE_C_INPUT_READ, PHASE_C_WRITE);
    if (j.in_format == 3'd3) begin
      memory.add_region(j.a_scale_base, j.groups() * j.m, PHASE_SCALE_READ, PHASE_UNKNOWN);
      memory.add_region(j.b_scale_base, j.groups() * j.n, PHASE_SCALE_READ, PHASE_UNKNOWN);
    end
    if (j.column_scale)
      memory.add_region(j.column_scale_base, 4 * longint'(j.n), PHASE_VECTOR_READ, PHASE_UNKNOWN);
    if (j.bias) memory.add_region(j.bias_base, 4 * longint'(j.n), PHASE_VECTOR_READ, PHASE_UNKNOWN);
  endfunction

  task ring_doorbell();
    write_reg(REG_RING_TAIL, tail);
    doorbell_cycle = host.last_write_cycle;
  endtask

  // completions are taken in ring order as RING_HEAD moves
  task wait_done(longint timeout = 2_000_000, bit stop_on_error = 0);
    longint start;
    start = sys.cycle;
    while (head != tail) begin
      bit [31:0] status;
      bit [31:0] hw_head;
      bit error_seen;
      while (!sys.irq) begin
        @(posedge sys.clk);
        if (sys.cycle - start > timeout) begin
          tb_error($sformatf(
                   "no completion within %0d cycles, head %0d tail %0d", timeout, head, tail));
          return;
        end
      end
      irq_cycle = sys.cycle;
      read_reg(REG_IRQ_STATUS, status);
      if (status[1:0] == 0) tb_error("irq high with IRQ_STATUS clear");
      write_reg(REG_IRQ_STATUS, status);
      read_reg(REG_RING_HEAD, hw_head);
      error_seen = 0;
      while (head != hw_head[15:0]) begin
        if (!pending.exists(head)) begin
          tb_error($sformatf("RING_HEAD moved past %0d, which holds no job", head));
          head = hw_head[15:0];
          break;
        end
        complete(pending[head]);
        if (pending[head].expected_code != 0) error_seen = 1;
        pending.delete(head);
        head = (head + 1) % ring_entries;
      end
      if (status[1] && !error_seen) tb_error("IRQ_STATUS.error without an error record");
      if (error_seen && !status[1]) begin
        bit [31:0] again;
        read_reg(REG_IRQ_STATUS, again);
        if (!again[1]) tb_error("error record without IRQ_STATUS.error");
        else write_reg(REG_IRQ_STATUS, 32'h2);
      end
      if (error_seen) begin
        if (check_halted) check_halt();
        if (stop_on_error) return;
        if (auto_resume) write_reg(REG_CTRL, 32'h3);
      end
    end
  endtask

  function void complete(job j);
    // a failed record leaves its slot as it was and is not counted
    if (j.expected_code == 8'hFF) begin
      board.check_no_record(j, comp_base);
      board.expect_bytes(comp_base + 32 * longint'(j.ring_index), 32);
      board.check_c(j);
      board.expect_c(j, 1);
      errors_seen++;
      descriptors_discarded = 1;
      last_error_code = j.expected_code;
      last_error_index = j.ring_index;
      return;
    end
    job_count++;
    board.check_record(j, comp_base, job_count);
    board.expect_bytes(comp_base + 32 * longint'(j.ring_index), 32);
    if (j.expected_code == 0) begin
      if (j.check_result) board.check_c(j);
      board.expect_c(j, 1);
      if (dump_dir != "" && j.check_result) dump_output(j);
    end else begin
      errors_seen++;
      descriptors_discarded = 1;
      last_error_code = j.expected_code;
      last_error_index = j.ring_index;
      if (j.expected_code < 8'h10) board.check_untouched(j);
      else board.expect_c(j, 0);
    end
  endfunction

  task check_halt();
    bit [31:0] status;
    bit [31:0] info;
    read_reg(REG_STATUS, status);
    read_reg(REG_ERROR_INFO, info);
    if (!status[1] || status[15:8] != last_error_code)
      tb_error($sformatf("STATUS %h after error code %h", status, last_error_code));
    if (info[15:0] != last_error_index)
      tb_error($sformatf("ERROR_INFO %h, failed index %0d", info, last_error_index));
    last_error_resp = info[17:16];
    if (last_error_code < 8'h10 && info[17:16] != 0)
      tb_error($sformatf("ERROR_INFO %h names an AXI response for a malformed descriptor", info));
  endtask

  // the end of every test: idle, counters agree, interrupt low
  task finish();
    bit [31:0] value;
    repeat (20) @(posedge sys.clk);
    read_reg(REG_STATUS, value);
    if (value[0]) tb_error($sformatf("STATUS %h, engine still busy at the end", value));
    expect_reg(REG_RING_HEAD, head, 32'hFFFF);
    expect_reg(REG_JOB_COUNT, job_count);
    read_reg(REG_IRQ_STATUS, value);
    if (value != 0) begin
      write_reg(REG_IRQ_STATUS, value);
      repeat (2) @(posedge sys.clk);
    end
    if (sys.irq) tb_error("irq high after IRQ_STATUS was cleared");
    if (memory.outstanding() != 0) tb_error("AXI transactions outstanding at the end");
    if (!descriptors_discarded && memory.count_reads)
      board.check_descriptor_reads(ring_regions, descriptor_submissions);
    board.final_check();
    order.report();
    tb_info($sformatf(
            "peak outstanding: %0d reads, %0d writes", memory.peak_reads, memory.peak_writes));
  endtask

  // inputs and results for the float64 check
  function void dump_region(int file, string name, longint unsigned base, longint unsigned bytes);
    $fdisplay(file, "region %s %h %0d", name, base, bytes);
    for (longint unsigned offset = 0; offset < bytes; offset += 64) begin
      string line;
      line = "";
      for (longint unsigned i = offset; i < offset + 64 && i < bytes; i++)
      line = {line, $sformatf("%02h", image.get(base + i))};
      $fdisplay(file, "%s", line);
    end
  endfunction

  function void dump_inputs(job j);
    int file;
    file = $fopen($sformatf("%s/job_%0d.txt", dump_dir, j.number), "w");
    if (file == 0) begin
      tb_error($sformatf("cannot write to %s", dump_dir));
      return;
    end
    $fwrite(file, "desc");
    for (int w = 0; w < 16; w++) $fwrite(file, " %h", j.word(w));
    $fwrite(file, "\n");
    dump_region(file, "A", j.a_base, (j.a_rows() - 1) * j.a_stride + j.a_row_bytes());
    dump_region(file, "B", j.b_base, (j.b_rows() - 1) * j.b_stride + j.b_row_bytes());
    dump_region(file, "CIN", j.c_base, (longint'(j.m) - 1) * j.c_stride + j.c_row_bytes());
    if (j.in_format == 3) begin
      dump_region(file, "SA", j.a_scale_base, j.groups() * j.m);
      dump_region(file, "SB", j.b_scale_base, j.groups() * j.n);
    end
    if (j.column_scale) dump_region(file, "CS", j.column_scale_base, 4 * longint'(j.n));
    if (j.bias) dump_region(file, "BIAS", j.bias_base, 4 * longint'(j.n));
    $fclose(file);
  endfunction

  function void dump_output(job j);
    int file;
    file = $fopen($sformatf("%s/job_%0d.txt", dump_dir, j.number), "a");
    if (file == 0) return;
    dump_region(file, "COUT", j.c_base, (longint'(j.m) - 1) * j.c_stride + j.c_row_bytes());
    $fclose(file);
  endfunction
endclass
