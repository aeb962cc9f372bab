// an AXI error response on one source, amid a queue of jobs
class att_test_errors extends att_test_base;
  localparam longint unsigned Top = 64'h1_0000_0000_0000;
  string source;

  function new(att_env e, string name, string source);
    super.new(e, name);
    this.source = source;
  endfunction

  function att_job plain(int unsigned length, bit partial = 0, bit append = 0);
    att_job j;
    kv_format_e format;
    int unsigned heads;
    int unsigned tokens;
    int unsigned lseq;
    format = kv_format_e'($urandom_range(2));
    heads = $urandom_range(1, 4);
    tokens = append ? 2 : $urandom_range(1, 2);
    lseq = append ? length : length + $urandom_range(8);
    j = e.builder.create(format, 0, heads, tokens, lseq, 0, length, 2'($urandom_range(1)),
                         3'($urandom_range(1)));
    j.out_bf16 = !partial && $urandom_range(1);
    j.partial = partial;
    j.append = append;
    e.builder.place(j);
    tb_info(j.describe());
    return j;
  endfunction

  // failing job
  function att_job target_job();
    att_job j;
    case (source)
      "table": begin
        // more than twice the pages that the walker's table queue holds, so
        // that the failing entry of the SLVERR round is fetched mid-job
        j = e.builder.create(KV_E4M3, 0, 2, 1, 16 * 300 + 5, 0, 16 * 300, 0, 0);
        e.builder.place(j);
        tb_info(j.describe());
      end
      "q": begin
        j = e.builder.create(kv_format_e'($urandom_range(2)), 0, 4, 2, 50, 0, 48);
        e.builder.place(j);
        tb_info(j.describe());
      end
      "stats": j = plain(48, 1);
      "append_read", "append_write": j = plain(40, 0, 1);
      "k", "v": j = plain(64);
      default: j = plain(48);
    endcase
    return j;
  endfunction

  // error range and expected code
  function bit [7:0] inject(att_job j, bit [1:0] resp);
    longint unsigned addr;
    bit [7:0] code;
    int unsigned row;
    row = j.rows() / 2;
    case (source)
      "descriptor": begin
        addr = e.ring_base + 128 * longint'(j.ring_index) + 32 * $urandom_range(3);
        code = 8'h10;
      end
      "table": begin
        addr = j.table_base + 4 * (resp == 2'b10 ? 290 : 3);
        code = 8'h11;
      end
      "q": begin
        addr = j.q_row_address(5) + 32;
        code = 8'h12;
      end
      "k", "v": begin
        addr = att_ref_model::kv_row_address(j, e.image, source == "v", 40) + 32;
        code = source == "k" ? 8'h13 : 8'h14;
      end
      "append_read": begin
        addr = j.new_row_address(resp == 2'b10, 1);
        code = 8'h15;
      end
      "o": begin
        addr = j.o_row_address(row) + 32;
        code = 8'h18;
      end
      "stats": begin
        addr = j.stats_address(row);
        code = 8'h19;
      end
      "append_write": begin
        addr = resp == 2'b10 ? j.append_k_rows[1] : j.append_v_rows[0];
        code = 8'h1A;
      end
      "record": begin
        addr = e.comp_base + 32 * longint'(j.ring_index) + 8;
        code = 8'hFF;
      end
      default: begin
        tb_error($sformatf("unknown error source %s", source));
        return 0;
      end
    endcase
    e.memory.add_error(addr, addr, source inside {"o", "stats", "append_write", "record"}, resp);
    tb_info($sformatf(
            "%s on %s of job %0d at %h, code %h",
            resp == 2'b10 ? "SLVERR" : "DECERR",
            source,
            j.number,
            addr,
            code
            ));
    return code;
  endfunction

  // the ring wraps between rounds, so old records are cleared as software
  // would before it reuses the entries
  function void clear_records(att_job jobs[$]);
    foreach (jobs[i])
    e.image.fill_value(e.comp_base + 32 * longint'(jobs[i].ring_index), 32, 8'h00);
  endfunction

  function int record_entry(att_job j);
    int entry;
    entry = -1;
    foreach (e.memory.write_log[i])
    if (e.memory.write_log[i].addr == e.comp_base + 32 * longint'(j.ring_index) &&
        e.memory.write_log[i].accept_cycle >= j.submit_cycle)
      entry = i;
    return entry;
  endfunction

  // K and V reads before a read log entry
  function int reads_of(att_job j, int last);
    longint unsigned ranges[$][2];
    int count;
    for (int unsigned t = j.start; t < j.start + j.length; t++)
    for (int is_v = 0; is_v < 2; is_v++) begin
      longint unsigned row;
      row = att_ref_model::kv_row_address(j, e.image, is_v, t);
      ranges.push_back('{row, row + j.row_bytes()});
    end
    count = 0;
    for (int i = 0; i < last; i++) begin
      if (e.memory.read_log[i].accept_cycle < j.submit_cycle) continue;
      foreach (ranges[r])
      if (att_scoreboard::overlaps(
              e.memory.read_log[i].addr, e.memory.read_log[i].beats, ranges[r][0], ranges[r][1]
          )) begin
        count++;
        break;
      end
    end
    return count;
  endfunction

  // bytes that a failed job was expected to write once are only allowed
  function void forgive(att_job j);
    longint unsigned ranges[$][2];
    e.board.write_ranges(j, ranges);
    foreach (ranges[r])
    for (longint unsigned a = ranges[r][0]; a < ranges[r][1]; a++) begin
      if (e.board.expected_writes.exists(a)) begin
        if (e.board.expected_writes[a] <= 1) e.board.expected_writes.delete(a);
        else e.board.expected_writes[a]--;
      end
      e.board.may_write[a] = 1;
    end
  endfunction

  // the state of a halted ring after the failed job's record
  task check_halted(att_job jobs[$], att_job target, bit [1:0] resp, bit [7:0] code,
                    int unsigned errors_before, bit fatal, bit check_resp = 1);
    longint unsigned allowed[$][2];
    longint unsigned ranges[$][2];
    bit [31:0] value;
    int entry;
    int reads_seen;
    int writes_seen;

    if (e.errors_seen != errors_before + 1)
      tb_error($sformatf("%0d error records, expected 1", e.errors_seen - errors_before));
    if (e.last_error_code != code || e.last_error_index != target.ring_index)
      tb_error($sformatf(
               "error code %h at index %0d, expected %h at %0d",
               e.last_error_code,
               e.last_error_index,
               code,
               target.ring_index
               ));
    if (e.head != (target.ring_index + 1) % e.ring_entries)
      tb_error($sformatf("RING_HEAD %0d after the failed job at %0d", e.head, target.ring_index));
    if (source != "page" && e.memory.error_hits == 0) tb_error("the injected error was never hit");

    foreach (e.memory.read_log[i]) begin
      int own_reads;
      if (e.memory.read_log[i].resp == 0 || e.memory.read_log[i].accept_cycle < target.submit_cycle)
        continue;
      own_reads = reads_of(target, i);
      tb_info($sformatf(
              "failing read at %h accepted at cycle %0d, after %0d K and V reads of the job",
              e.memory.read_log[i].addr,
              e.memory.read_log[i].accept_cycle,
              own_reads
              ));
    end
    foreach (e.memory.write_log[i])
      if (e.memory.write_log[i].resp != 0 && e.memory.write_log[i].accept_cycle >= target.submit_cycle)
        tb_info($sformatf(
                "failing write at %h accepted at cycle %0d",
                e.memory.write_log[i].addr,
                e.memory.write_log[i].accept_cycle
                ));

    // registers
    e.read_reg(REG_ERROR_INFO, value);
    if (value[15:0] != target.ring_index)
      tb_error($sformatf("ERROR_INFO %h, failed index %0d", value, target.ring_index));
    if (check_resp && value[17:16] != resp)
      tb_error($sformatf("ERROR_INFO %h, expected response %0d", value, resp));
    if (!check_resp) tb_info($sformatf("ERROR_INFO %h", value));
    e.expect_reg(REG_STATUS, {16'h0, code, 8'h02}, 32'h0000_FF02);
    e.expect_reg(REG_JOB_COUNT, e.job_count);
    e.expect_reg(REG_RING_HEAD, e.head, 32'hFFFF);

    // record order and timing
    entry = record_entry(target);
    if (entry < 0) begin
      tb_error("no record write of the failed job");
      return;
    end
    foreach (jobs[i])
      if (jobs[i].ring_index != target.ring_index && jobs[i].number < target.number) begin
        int earlier;
        earlier = record_entry(jobs[i]);
        if (earlier < 0 || earlier > entry)
          tb_error($sformatf("record of job %0d not written before the failed job's", jobs[i].number
                   ));
      end
    if (!fatal) begin
      foreach (e.memory.read_log[i])
      if (e.memory.read_log[i].accept_cycle < e.memory.write_log[entry].accept_cycle &&
          (e.memory.read_log[i].done_cycle < 0 ||
           e.memory.read_log[i].done_cycle > e.memory.write_log[entry].accept_cycle))
        tb_error($sformatf(
                 "error record issued at %0d before the read at %h finished",
                 e.memory.write_log[entry].accept_cycle,
                 e.memory.read_log[i].addr
                 ));
      foreach (e.memory.write_log[i])
      if (i < entry && (e.memory.write_log[i].done_cycle < 0 ||
                        e.memory.write_log[i].done_cycle > e.memory.write_log[entry].accept_cycle))
        tb_error($sformatf(
                 "error record issued before the write at %h had its response",
                 e.memory.write_log[i].addr
                 ));
      foreach (e.memory.read_log[i])
      if (e.memory.read_log[i].accept_cycle > e.memory.write_log[entry].accept_cycle)
        tb_error($sformatf("read at %h issued after the error record", e.memory.read_log[i].addr));
      foreach (e.memory.write_log[i])
      if (i > entry)
        tb_error($sformatf("write at %h after the error record", e.memory.write_log[i].addr));
    end

    // nothing moves while halted
    reads_seen  = e.memory.read_log.size();
    writes_seen = e.memory.write_log.size();
    repeat (1500) @(posedge e.sys.clk);
    if (e.memory.read_log.size() != reads_seen || e.memory.write_log.size() != writes_seen)
      tb_error("the halted engine issued requests");
    if (e.memory.outstanding() != 0) tb_error("transactions outstanding while halted");
    e.expect_reg(REG_STATUS, {16'h0, code, 8'h02}, 32'h0000_FF03);
    if (e.sys.irq) tb_error("irq high after IRQ_STATUS was cleared");

    // changed memory
    foreach (jobs[i]) begin
      if (jobs[i].number > target.number) continue;
      e.board.write_ranges(jobs[i], ranges);
      foreach (ranges[r]) allowed.push_back(ranges[r]);
      allowed.push_back('{e.comp_base + 32 * longint'(jobs[i].ring_index),
                        e.comp_base + 32 * longint'(jobs[i].ring_index) + 32});
    end
    e.board.check_changes(allowed, $sformatf("before the resume after the %s error", source));
    foreach (jobs[i]) begin
      if (jobs[i].number <= target.number) continue;
      e.board.write_ranges(jobs[i], ranges);
      foreach (e.memory.write_log[w])
      foreach (ranges[r])
      if (e.memory.write_log[w].accept_cycle >= jobs[i].submit_cycle && att_scoreboard::overlaps(
              e.memory.write_log[w].addr, e.memory.write_log[w].beats, ranges[r][0], ranges[r][1]
          ))
        tb_error(
            $sformatf(
            "later job %0d wrote %h before the resume", jobs[i].number, e.memory.write_log[w].addr
            ));
    end
  endtask

  task round(bit [1:0] resp);
    att_job jobs[$];
    att_job target;
    bit [7:0] code;
    int unsigned errors_before;
    jobs.push_back(plain(20));
    jobs.push_back(plain(80));
    target = target_job();
    jobs.push_back(target);
    jobs.push_back(plain(30));
    jobs.push_back(plain(40, 1));
    e.submit(jobs, 0);
    clear_records(jobs);
    code = inject(target, resp);
    target.expected_code = code;
    errors_before = e.errors_seen;
    e.memory.error_hits = 0;
    e.board.snapshot();
    e.ring_doorbell();
    e.wait_done(1_000_000, 1);

    // a failed good record leaves the job's results in place
    if (code == 8'hFF) begin
      e.board.claim_reads(target, e.sys.cycle);
      e.board.check_job(target);
      if (e.dump_dir != "") e.dump_output(target);
    end
    check_halted(jobs, target, resp, code, errors_before, code == 8'hFF);

    // resume and a fresh batch
    e.memory.clear_errors();
    e.write_reg(REG_CTRL, 32'h3);
    e.wait_done(1_000_000);
    jobs.delete();
    jobs.push_back(plain(33));
    jobs.push_back(plain(17, 1));
    e.submit(jobs);
    e.wait_done(1_000_000);
  endtask

  // the failed job's own error record fails as well, and a resume written
  // before that failure is dropped
  task double_fault();
    att_job jobs[$];
    att_job target;
    longint unsigned addr;
    bit [31:0] status;
    int unsigned errors_before;
    int polls;
    jobs.push_back(plain(24));
    target = plain(48);
    jobs.push_back(target);
    jobs.push_back(plain(24));
    e.submit(jobs, 0);
    clear_records(jobs);
    addr = target.q_row_address(0);
    e.memory.add_error(addr, addr, 0, 2'b10);
    addr = e.comp_base + 32 * longint'(target.ring_index);
    e.memory.add_error(addr, addr, 1, 2'b11);
    e.memory.add_delay(addr, addr, 1, 2000);
    target.expected_code = 8'hFF;
    errors_before = e.errors_seen;
    e.board.snapshot();
    e.ring_doorbell();

    // the halt shows the Q code until the record fails
    polls = 0;
    do begin
      e.read_reg(REG_STATUS, status);
      polls++;
    end while (!status[1] && polls < 20000);
    if (status[15:8] != 8'h12)
      tb_error($sformatf("STATUS %h before the error record failed", status));
    e.write_reg(REG_CTRL, 32'h3);
    e.wait_done(1_000_000, 1);
    forgive(target);
    check_halted(jobs, target, 2'b11, 8'hFF, errors_before, 1, 0);
    e.memory.clear_errors();
    e.write_reg(REG_CTRL, 32'h3);
    e.wait_done(1_000_000);
  endtask

  virtual task body();
    e.setup_ring(3);
    if (source == "page") page_rounds();
    else begin
      round(2'b10);
      round(2'b11);
      if (source == "record") double_fault();
    end
  endtask

  // a pool whose page number n ends its V page (or K page) exactly at 2^48
  function att_kv_cache high_pool(kv_format_e format, bit v_on_top, longint unsigned n);
    att_kv_cache cache;
    longint unsigned tail;
    longint unsigned top_pool;
    cache = new();
    cache.kv_format = format;
    cache.d_code = 1;
    cache.p_code = 0;
    cache.heads_in_page = 1;
    cache.token_stride = cache.row_bytes();
    cache.page_stride = 16 * cache.token_stride;
    cache.page_limit = 64;
    tail = 15 * longint'(cache.token_stride) + cache.row_bytes();
    top_pool = Top - tail - n * cache.page_stride;
    cache.k_pool = v_on_top ? top_pool - 64'h100_0000_0000 : top_pool;
    cache.v_pool = v_on_top ? top_pool : top_pool - 64'h100_0000_0000;
    return cache;
  endfunction

  // pages one page stride below 2^32 bytes apart, so that a large page
  // number wraps a 48-bit or a 64-bit sum back into ordinary memory
  function att_kv_cache wide_pool(kv_format_e format);
    att_kv_cache cache;
    cache = new();
    cache.kv_format = format;
    cache.d_code = 1;
    cache.p_code = 0;
    cache.heads_in_page = 1;
    cache.token_stride = cache.row_bytes();
    cache.page_stride = 32'hFFFF_FFE0;
    cache.page_limit = 8;
    cache.k_pool = 64'h1000_0000_0000 + 64'h100_0000 * $urandom_range(255);
    cache.v_pool = cache.k_pool + 64'h40_0000_0000;
    return cache;
  endfunction

  // a job of five pages on the given pool, page 2 set to the given number
  function att_job paged(att_kv_cache cache, longint unsigned page);
    att_job j;
    att_sequence kv_sequence;
    j = e.builder.create(cache.kv_format, 0, 4, 1, 80, 0, 80, cache.d_code, cache.p_code);
    kv_sequence = e.builder.allocator.new_sequence(cache, 0, 80);
    kv_sequence.pages[2] = 32'(page);
    e.image.set32(kv_sequence.table_base + 8, 32'(page));
    e.builder.place(j, kv_sequence);
    tb_info($sformatf(
            "%s, page 2 at number %h, K page at %h, V page at %h",
            j.describe(),
            page,
            j.k_base + page * j.page_stride,
            j.v_base + page * j.page_stride
            ));
    return j;
  endfunction

  // the page check in exact arithmetic, which a 64-bit sum can miss
  function bit page_fails(att_job j, longint unsigned page);
    bit [95:0] last;
    for (int is_v = 0; is_v < 2; is_v++) begin
      last = 96'(is_v ? j.v_base : j.k_base) + 96'(page) * 96'(j.page_stride) +
          96'(j.page_size() - 1) * 96'(j.token_stride) + 96'(j.row_bytes());
      if (last > 96'(Top)) return 1;
    end
    return 0;
  endfunction

  // the page check mid-job: a page ending exactly at 2^48 passes, one page
  // further fails, and page numbers whose sums wrap fail
  task page_rounds();
    att_kv_cache cache;
    longint unsigned n;
    longint unsigned pages[3];
    for (int variant = 0; variant < 4; variant++) begin
      att_job jobs[$];
      att_job target;
      att_job edge_job;
      int unsigned errors_before;
      kv_format_e format;
      format = kv_format_e'($urandom_range(2));
      jobs.push_back(plain(20));
      if (variant < 2) begin
        n = 64'hFFFF_F000 + $urandom_range(255);
        cache = high_pool(format, variant == 0, n);
        edge_job = paged(cache, n);
        if (page_fails(edge_job, n)) tb_error("the page at the top of memory is set up wrongly");
        jobs.push_back(edge_job);
        target = paged(cache, n + 1);
      end else begin
        cache = wide_pool(format);
        jobs.push_back(plain(60));
        target = paged(cache, variant == 2 ? 64'h1_0000 : 64'hFFFF_FFFF);
      end
      if (!page_fails(target, e.image.get32(target.table_base + 8)))
        tb_error("the failing page is set up wrongly");
      jobs.push_back(target);
      jobs.push_back(plain(30));
      jobs.push_back(plain(40, 1));
      e.submit(jobs, 0);
      if (target.expected_code != 8'h16)
        tb_error($sformatf("the model gave code %h for a page past 2^48", target.expected_code));
      errors_before = e.errors_seen;
      e.board.snapshot();
      e.ring_doorbell();
      e.wait_done(1_000_000, 1);
      check_halted(jobs, target, 2'b00, 8'h16, errors_before, 0, 0);
      e.write_reg(REG_CTRL, 32'h3);
      e.wait_done(1_000_000);
    end
  endtask
endclass
