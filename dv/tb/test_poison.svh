class test_poison extends test_base;
  typedef enum int {
    FROM_WRITE,
    FROM_READ,
    FROM_NEXT_READ
  } source_e;

  axi_memory::anchor_e anchors[$];
  source_e sources[$];
  int first_offset;
  int last_offset;
  int covered_first = 1;
  int covered_last = 0;
  int fills[$];
  bit fill_both[$];
  int point_cycles = 200_000;
  longint unsigned region_start;
  longint unsigned keep_regions;
  int points_run;
  int offsets_seen[int];

  // the sweep's points are dealt round robin to parts that run in
  // parallel; a point's response, shape and skip follow its place in the
  // whole sweep, so every split runs the same points
  int part;
  int parts = 1;

  // offsets from covered_first to covered_last are left to the regression
  function new(env e, string name, string anchor_names, string source_names, int first_offset,
               int last_offset, string fill_names, int covered_first = 1, int covered_last = 0,
               int part = 0, int parts = 1);
    super.new(e, name);
    this.part = part;
    this.parts = parts;
    this.covered_first = covered_first;
    this.covered_last  = covered_last;
    foreach (anchor_names[i]) begin
      if (anchor_names[i] == "a") anchors.push_back(axi_memory::ANCHOR_AW);
      if (anchor_names[i] == "w") anchors.push_back(axi_memory::ANCHOR_W);
    end
    foreach (source_names[i]) begin
      if (source_names[i] == "w") sources.push_back(FROM_WRITE);
      if (source_names[i] == "r") sources.push_back(FROM_READ);
      if (source_names[i] == "n") sources.push_back(FROM_NEXT_READ);
    end
    this.first_offset = first_offset;
    this.last_offset  = last_offset;

    // a window or fills from the command line replace those of the test
    void'($value$plusargs("POISON_FILLS=%s", fill_names));
    if ($value$plusargs("POISON_FIRST=%d", this.first_offset) |
        $value$plusargs("POISON_LAST=%d", this.last_offset)) begin
      covered_first = 1;
      covered_last  = 0;
    end
    foreach (fill_names[i]) begin
      if (fill_names[i] == "0") add_fill(0, 0);
      if (fill_names[i] == "f") add_fill(150, 1);
      if (fill_names[i] == "a") add_fill(150, 0);
    end
  endfunction

  // with both set, an AW anchor holds WREADY low as well
  function void add_fill(int cycles, bit both);
    fills.push_back(cycles);
    fill_both.push_back(both);
  endfunction

  virtual function void configure();
    int points;
    points = 0;
    for (int offset = first_offset; offset <= last_offset; offset++) if (!covered(offset)) points++;
    points = points * anchors.size() * sources.size() * fills.size();
    points = (points + parts - 1) / parts;
    e.memory.read_latency = 30;
    e.memory.read_jitter = 4;
    e.memory.write_latency = 16;
    e.memory.write_jitter = 8;
    e.memory.set_ready_stall(10);
    e.memory.count_reads = 0;
    watchdog_limit = longint'(points) * point_cycles + 100_000;
  endfunction

  // offsets that the regression tests already run
  function bit covered(int offset);
    return offset >= covered_first && offset <= covered_last;
  endfunction

  function job make(int unsigned m, int unsigned n, int unsigned k,
                    bit [2:0] out_format = OUT_INT32, bit c_input = 0);
    job j;
    j = e.builder.create(m, n, k, IN_INT8, out_format);
    j.c_input = c_input;
    e.builder.place(j);
    return j;
  endfunction

  // C rows of 16, 8 and 5 or 6, and 12 beats, in one block row or two
  function job make_storing(int shape, bit c_input, bit two_block_rows);
    job j;
    case (shape)
      0: j = e.builder.create(two_block_rows ? 136 : 40, 128, 64, IN_INT8, OUT_INT32);
      1: begin
        j = e.builder.create(two_block_rows ? 136 : 40, 200, 64, IN_INT8, OUT_BF16);
        j.c_stride = 448;
        j.c_base = e.builder.allocate((longint'(j.m) - 1) * 448 + 400, 6);
      end
      default: begin
        j = e.builder.create(two_block_rows ? 200 : 40, 96, 64, IN_INT8, OUT_FP32);
        j.relu = 1;
        j.column_scale = 1;
      end
    endcase
    j.c_input = c_input;
    e.builder.place(j);
    return j;
  endfunction

  // every point starts from the same addresses with clean write counts, once
  // the previous point has been checked in full
  task settle();
    int waited;
    waited = 0;
    while (e.memory.outstanding() != 0 && waited < 10_000) begin
      @(posedge e.sys.clk);
      waited++;
    end
    if (e.memory.outstanding() != 0) tb_error("AXI transactions outstanding after a sweep point");
    e.board.final_check();
    e.board.expected_writes.delete();
    e.board.may_write.delete();
    e.memory.write_count.delete();
    e.memory.read_log.delete();
    e.memory.write_log.delete();
    while (e.memory.regions.size() > keep_regions) void'(e.memory.regions.pop_back());
    e.builder.next_free = region_start;
  endtask

  task run_point(int index, axi_memory::anchor_e anchor, source_e source, int offset, int fill,
                 bit both);
    job jobs[$];
    job target;
    longint unsigned addr;
    bit is_write;
    bit [1:0] resp;
    bit c_input;
    int shape;
    int skip;
    int unsigned errors_before;
    int unsigned hits_before;
    int difference;
    string channel;
    string kind;
    string response;
    string fill_kind;

    resp = index % 2 ? 2'b11 : 2'b10;
    response = resp == 2'b10 ? "SLVERR" : "DECERR";
    channel = anchor == axi_memory::ANCHOR_AW ? "AW" : "W";
    c_input = (index / 2) % 2;
    shape = index % 3;
    // a held C input beat stops the drain within a few rows, so no C burst
    // is skipped for it
    skip = source == FROM_WRITE ? (index / 3) % 3 : (index / 3) % 4;
    if (source == FROM_READ && c_input) skip = 0;
    errors_before = e.errors_seen;
    hits_before = e.memory.error_hits;

    jobs.push_back(make(32, 32, 32));
    case (source)
      FROM_WRITE: begin
        target = make_storing(shape, c_input, 0);
        addr = target.c_address(6, 0);
        is_write = 1;
        kind = "write response of an earlier burst";
        target.expected_code = 8'h15;
      end
      FROM_READ: begin
        target = make_storing(shape, c_input, 1);
        is_write = 0;
        kind = c_input ? "C input read of the storing job" : "A read of the storing job";
        if (c_input) begin
          addr = target.c_address(target.m - 8, 3);
          target.expected_code = 8'h14;
        end else begin
          addr = target.a_base + longint'(target.m - 8) * target.a_stride + 5;
          target.expected_code = 8'h11;
        end
      end
      default: begin
        jobs.push_back(make_storing(shape, c_input, 0));
        target = make(64, 64, 64);
        addr = target.a_base + 20 * target.a_stride + 3;
        is_write = 0;
        kind = "A read of the next job";
        target.expected_code = 8'h11;
      end
    endcase
    jobs.push_back(target);
    jobs.push_back(make(48, 40, 40));
    jobs.push_back(make(33, 64, 32, OUT_INT32, 1));

    e.memory.add_error(addr, addr, is_write, resp);
    e.memory.arm_anchor(anchor, offset, skip, fill, anchor == axi_memory::ANCHOR_AW && both,
                        first_offset < 0 ? -first_offset : 0);
    e.submit(jobs);
    e.wait_done(point_cycles);

    if (e.errors_seen != errors_before + 1)
      tb_error($sformatf("%0d error records in the point, expected 1", e.errors_seen - errors_before
               ));
    if (e.last_error_code != target.expected_code)
      tb_error($sformatf("error code %h, expected %h", e.last_error_code, target.expected_code));
    if (e.last_error_resp != resp)
      tb_error($sformatf("ERROR_INFO response %0d, expected %0d", e.last_error_resp, resp));
    if (e.memory.error_hits == hits_before) tb_error("the injected error was never hit");
    if (e.memory.anchor_handshake < 0 || e.memory.error_handshake < 0)
      tb_error($sformatf(
               "the anchored %s transfer (cycle %0d) or the held error (cycle %0d) never happened",
               channel,
               e.memory.anchor_handshake,
               e.memory.error_handshake
               ));
    if (e.memory.anchor_burst < 0 || e.memory.anchor_burst >= e.memory.write_log.size())
      tb_error($sformatf("the anchored %s transfer has no write address", channel));
    else if (e.memory.phase_of(e.memory.write_log[e.memory.anchor_burst].first_byte, 1) !=
             PHASE_C_WRITE)
      tb_error($sformatf(
               "the anchored %s transfer belongs to the write at %h, which is not C",
               channel,
               e.memory.write_log[e.memory.anchor_burst].addr
               ));
    difference = int'(e.memory.error_handshake - e.memory.anchor_handshake);
    fill_kind = fill > 0 && !both && anchor == axi_memory::ANCHOR_AW ? " (address only)" : "";
    offsets_seen[difference] = 1;
    tb_info($sformatf(
            "point %0d: %s on the %s, %s anchor, offset %0d, fill %0d%s, skip %0d: error taken %0d cycles after the %s handshake, %0d beats of issued bursts waiting",
            index,
            response,
            kind,
            channel,
            offset,
            fill,
            fill_kind,
            skip,
            difference,
            channel,
            e.memory.held_buffered_beats
            ));
    e.memory.disarm_anchor();
    e.memory.clear_errors();

    // a clean job after the resume
    jobs.delete();
    jobs.push_back(make_storing(shape, !c_input, 0));
    e.submit(jobs);
    e.wait_done(point_cycles);
    points_run++;
    settle();
  endtask

  virtual task body();
    int index;
    index = 0;
    e.setup_ring(4);
    region_start = e.builder.next_free;
    keep_regions = e.memory.regions.size();
    foreach (anchors[a])
      foreach (sources[s])
        foreach (fills[f])
          for (int offset = first_offset; offset <= last_offset; offset++) begin
            if (covered(offset)) continue;
            index++;
            if ((index - 1) % parts != part) continue;
            run_point(index - 1, anchors[a], sources[s], offset, fills[f], fill_both[f]);
            if (error_count != 0) begin
              tb_error($sformatf("sweep stopped at point %0d", index - 1));
              return;
            end
          end
    tb_info($sformatf(
            "%0d sweep points, %0d distinct error-to-handshake differences",
            points_run,
            offsets_seen.size()
            ));
  endtask
endclass
