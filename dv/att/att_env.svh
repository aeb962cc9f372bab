class att_env;
  virtual bmx_axil_if sys;
  virtual bmx_axi_if axi;
  mem_image image;
  axi_memory memory;
  order_monitor order;
  axil_driver host;
  att_job_builder builder;
  att_scoreboard board;
  att_job_coverage coverage;

  // software view of the rings
  longint unsigned ring_base;
  longint unsigned comp_base;
  int unsigned ring_entries;
  int unsigned tail;
  int unsigned head;
  att_job pending[int unsigned];
  int unsigned job_count;
  bit auto_resume = 1;
  bit check_halted = 1;
  int unsigned errors_seen;
  bit [7:0] last_error_code;
  int unsigned last_error_index;
  string dump_dir;
  bit dump_jobs = 1;
  longint irq_cycle;
  longint doorbell_cycle;
  longint unsigned ring_regions[$][2];
  int unsigned descriptor_submissions[longint unsigned];
  bit descriptors_discarded;

  // read beats on the bus, for the port figures
  longint read_beat_cycles[$];
  bit count_read_beats;
  longint irq_edges[$];
  bit trace_bursts;

  function new(virtual bmx_axil_if sys, virtual bmx_axi_if axi);
    this.sys = sys;
    this.axi = axi;
    image = new($urandom);
    memory = new(axi, sys, image);
    memory.max_reads_per_id = 8;
    memory.max_reads = 128;
    order = new(axi, sys);
    host = new(sys);
    builder = new(image, 64'h0000_4000_0000_0000 + 64'($urandom_range(255)) * 64'h1_0000_0000);
    board = new(image, memory);
    coverage = new();
    void'($value$plusargs("DUMP=%s", dump_dir));
    trace_bursts = $test$plusargs("TRACE_BURSTS");
  endfunction

  task start();
    host.idle();
    fork
      memory.run();
      order.run();
      watch_read_port();
    join_none
  endtask

  task watch_read_port();
    logic irq_before;
    irq_before = 0;
    forever begin
      @(posedge sys.clk);
      if (count_read_beats && sys.rst_n && axi.rvalid && axi.rready)
        read_beat_cycles.push_back(sys.cycle);
      if (sys.irq !== irq_before) irq_edges.push_back(sys.cycle);
      if (trace_bursts && sys.rst_n && axi.arvalid && axi.arready)
        tb_info($sformatf("%0d: AR id %0d at %h, %0d beats", sys.cycle, axi.arid, axi.araddr,
                          axi.arlen + 1));
      if (trace_bursts && sys.rst_n && axi.awvalid && axi.awready)
        tb_info($sformatf("%0d: AW at %h, %0d beats", sys.cycle, axi.awaddr, axi.awlen + 1));
      irq_before = sys.irq;
    end
  endtask

  // the first cycle from the given one on with irq high; edges alternate
  // from low, so even entries are rises
  function longint interrupt_from(longint cycle);
    foreach (irq_edges[i]) begin
      if (i % 2 == 0 && irq_edges[i] >= cycle) return irq_edges[i];
      if (i % 2 == 0 && (i + 1 >= irq_edges.size() || irq_edges[i+1] > cycle)) return cycle;
    end
    return -1;
  endfunction

  // the write response of a job's completion record
  function longint record_done(att_job j);
    longint done;
    done = -1;
    foreach (memory.write_log[i])
    if (memory.write_log[i].addr == comp_base + 32 * longint'(j.ring_index) &&
        memory.write_log[i].accept_cycle >= j.submit_cycle)
      done = memory.write_log[i].done_cycle;
    return done;
  endfunction

  function int unsigned read_beats_between(longint first, longint last);
    int unsigned beats;
    beats = 0;
    foreach (read_beat_cycles[i])
    if (read_beat_cycles[i] > first && read_beat_cycles[i] <= last) beats++;
    return beats;
  endfunction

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
    board.last_append_done = -1;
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

  // descriptors take 128 bytes, the completion ring is cleared
  task setup_ring(int log2_entries);
    ring_entries = 1 << log2_entries;
    ring_base = builder.allocator.allocate(128 * ring_entries + 128) + 127 & ~64'd127;
    comp_base = builder.allocator.allocate(32 * ring_entries);
    image.fill_value(comp_base, 32 * ring_entries, 8'h00);
    ring_regions.push_back('{ring_base, ring_base + 128 * ring_entries});
    memory.add_region(ring_base, 128 * ring_entries, PHASE_DESCRIPTOR_READ, PHASE_UNKNOWN);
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

  task submit(att_job jobs[$], bit write_tail = 1);
    foreach (jobs[i]) queue_job(jobs[i]);
    if (write_tail) ring_doorbell();
  endtask

  // the descriptor goes into the ring and the model's results into the job
  function void queue_job(att_job j);
    bit [7:0] code;
    if ((tail + 1) % ring_entries == head) tb_error("test queued more jobs than the ring holds");
    j.ring_index   = tail;
    j.submit_cycle = sys.cycle;
    j.write_descriptor(image, ring_base + 128 * longint'(tail));
    if (descriptor_submissions.exists(ring_base + 128 * longint'(tail)))
      descriptor_submissions[ring_base+128*longint'(tail)]++;
    else descriptor_submissions[ring_base+128*longint'(tail)] = 1;
    code = att_ref_model::validate_job(j);
    if (code == 0) code = att_ref_model::check_pages(j, image);
    if (code != 0) j.expected_code = code;
    if (j.expected_code == 0) begin
      foreach (j.append_k_rows[token])
      tb_info($sformatf(
              "job %0d appends token %0d from %h and %h to K row %h and V row %h",
              j.number,
              token,
              j.new_row_address(0, token),
              j.new_row_address(1, token),
              j.append_k_rows[token],
              j.append_v_rows[token]
              ));
      att_ref_model::compute(j, image);
      coverage.sample(j);
      add_regions(j);
      if (dump_dir != "" && dump_jobs && j.check_result) dump_inputs(j);
    end
    pending[tail] = j;
    tail = (tail + 1) % ring_entries;
  endfunction

  function void add_regions(att_job j);
    longint unsigned ranges[$][2];
    for (int unsigned r = 0; r < j.rows(); r++) begin
      memory.add_region(j.q_row_address(r), 2 * j.dim(), PHASE_Q_READ, PHASE_UNKNOWN);
      memory.add_region(j.o_row_address(r), j.o_row_bytes(), PHASE_UNKNOWN, PHASE_O_WRITE);
    end
    memory.add_region(j.table_base + 4 * j.first_page(), 4 * (j.last_page() - j.first_page() + 1),
                      PHASE_TABLE_READ, PHASE_UNKNOWN);
    if (j.partial) memory.add_region(j.stats_base, 8 * j.rows(), PHASE_UNKNOWN, PHASE_STATS_WRITE);
    foreach (j.append_k_rows[token]) begin
      memory.add_region(j.new_row_address(0, token), j.row_bytes(), PHASE_APPEND_READ,
                        PHASE_UNKNOWN);
      memory.add_region(j.new_row_address(1, token), j.row_bytes(), PHASE_APPEND_READ,
                        PHASE_UNKNOWN);
      memory.add_region(j.append_k_rows[token], j.row_bytes(), PHASE_K_READ, PHASE_APPEND_WRITE);
      memory.add_region(j.append_v_rows[token], j.row_bytes(), PHASE_V_READ, PHASE_APPEND_WRITE);
    end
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

  function void complete(att_job j);
    if (j.expected_code == 8'hFF) begin
      board.check_no_record(j, comp_base);
      board.expect_bytes(comp_base + 32 * longint'(j.ring_index), 32);
      board.expect_job(j, 1);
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
      if (j.check_result) board.check_job(j);
      board.expect_job(j, 1);
      if (dump_dir != "" && dump_jobs && j.check_result) dump_output(j);
    end else begin
      errors_seen++;
      descriptors_discarded = 1;
      last_error_code = j.expected_code;
      last_error_index = j.ring_index;
      if (j.expected_code < 8'h10) board.check_untouched(j);
      else board.expect_job(j, 0);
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

  // inputs and results for the float64 check, one region per row
  function void dump_region(int file, string kind, longint unsigned base, longint unsigned bytes);
    string line;
    line = "";
    for (longint unsigned i = 0; i < bytes; i++) line = {line, $sformatf("%02h", image.get(base + i))};
    $fdisplay(file, "region %s %h %0d %s", kind, base, bytes, line);
  endfunction

  function void dump_inputs(att_job j);
    int file;
    file = $fopen($sformatf("%s/job_%0d.txt", dump_dir, j.number), "w");
    if (file == 0) begin
      tb_error($sformatf("cannot write to %s", dump_dir));
      return;
    end
    $fwrite(file, "desc");
    for (int w = 0; w < 32; w++) $fwrite(file, " %h", j.word(w));
    $fwrite(file, "\n");
    dump_region(file, "in", j.table_base + 4 * j.first_page(),
                4 * (j.last_page() - j.first_page() + 1));
    for (int unsigned r = 0; r < j.rows(); r++) dump_region(file, "in", j.q_row_address(r), 2 * j.dim());
    for (int unsigned t = j.start; t < j.start + j.length; t++) begin
      if (j.is_appended(t)) continue;
      dump_region(file, "in", att_ref_model::kv_row_address(j, image, 0, t), j.row_bytes());
      dump_region(file, "in", att_ref_model::kv_row_address(j, image, 1, t), j.row_bytes());
    end
    for (int unsigned token = 0; token < j.tokens && j.append; token++) begin
      dump_region(file, "in", j.new_row_address(0, token), j.row_bytes());
      dump_region(file, "in", j.new_row_address(1, token), j.row_bytes());
    end
    $fclose(file);
  endfunction

  function void dump_output(att_job j);
    int file;
    file = $fopen($sformatf("%s/job_%0d.txt", dump_dir, j.number), "a");
    if (file == 0) return;
    for (int unsigned r = 0; r < j.rows(); r++) dump_region(file, "out", j.o_row_address(r), j.o_row_bytes());
    if (j.partial) dump_region(file, "out", j.stats_base, 8 * j.rows());
    $fclose(file);
  endfunction

  // the model's results written where the engine would put them, for the
  // model's own check against the float64 script
  function void emulate(att_job j);
    for (int unsigned r = 0; r < j.rows(); r++) begin
      for (int unsigned d = 0; d < j.dim(); d++) begin
        longint unsigned addr;
        bit [31:0] value;
        addr  = j.o_row_address(r) + longint'(d) * j.out_bytes();
        value = j.expected_o[r*j.dim()+d];
        for (int i = 0; i < j.out_bytes(); i++) image.set(addr + i, value[8*i+:8]);
      end
      if (j.partial) begin
        image.set32(j.stats_address(r), j.expected_m[r]);
        image.set32(j.stats_address(r) + 4, j.expected_l[r]);
      end
    end
    if (dump_dir != "") dump_output(j);
  endfunction
endclass
