// the ordering model's counterexamples as directed sequences at the top level
class att_test_order extends att_test_base;
  string kind;

  function new(att_env e, string name, string kind);
    super.new(e, name);
    this.kind = kind;
  endfunction

  // 200-cycle reads in any order and light stalls; each case sets its own
  // write response time
  virtual function void configure();
    e.memory.read_latency = 200;
    e.memory.read_jitter = 8;
    e.memory.write_latency = 50;
    e.memory.write_jitter = 0;
    e.memory.reorder = 1;
    e.memory.interleave = 1;
    e.memory.set_ready_stall(5);
    watchdog_limit = 1_000_000;
  endfunction

  function att_job make(kv_format_e format, bit out_bf16, int unsigned heads, int unsigned tokens,
                        int unsigned lseq, int unsigned start, int unsigned length, bit append,
                        att_sequence share = null, bit [1:0] d_code = 1,
                        int unsigned token_pad = 0);
    att_job j;
    j = e.builder.create(format, out_bf16, heads, tokens, lseq, start, length, d_code);
    j.append = append;
    j.token_pad = token_pad;
    e.builder.place(j, share);
    tb_info(j.describe());
    return j;
  endfunction

  function att_sequence sequence_of(att_job j);
    return e.builder.sequence_of[j.number];
  endfunction

  function void copy_bytes(longint unsigned from, longint unsigned to, int unsigned count);
    for (int unsigned i = 0; i < count; i++) e.image.set(to + i, e.image.get(from + i));
  endfunction

  task run_jobs(att_job jobs[$]);
    e.submit(jobs);
    e.wait_done(300_000);
  endtask

  virtual task body();
    e.setup_ring(3);
    case (kind)
      "a2": a2();
      "rollback": rollback(0);
      "a5": rollback(1);
      "own_append": own_append();
      "earlier_append": earlier_append();
      "fence": fence();
      "held_read": held_read();
      default: tb_error($sformatf("unknown ordering case %s", kind));
    endcase
  endtask

  // review A2: job j + 1 rolled back onto the pages of job j, with K one
  // block ahead across the jobs
  task a2();
    att_job jobs[$];
    e.memory.write_latency = 100;
    jobs.push_back(make(KV_BF16, 0, 8, 1, 64, 0, 64, 0));
    jobs.push_back(make(KV_BF16, 0, 8, 1, 5, 0, 5, 1, sequence_of(jobs[0])));
    run_jobs(jobs);
  endtask

  // job j reads positions 32 to 35, which job j + 1 appends over; the reads
  // of those rows are slow, so an early append would land before them
  task rollback(bit fail_output);
    att_job jobs[$];
    att_job first;
    att_job second;
    byte unsigned cache_before[longint unsigned];
    longint unsigned ranges[$][2];
    bit [31:0] info;
    e.memory.write_latency = 150;
    first = make(KV_E4M3, 0, 4, 1, 48, 0, 48, 0);
    second = make(KV_E4M3, 0, 2, 4, 36, 0, 36, 1, sequence_of(first));
    second.causal = 1;
    for (int unsigned t = 32; t < 36; t++)
    for (int is_v = 0; is_v < 2; is_v++) begin
      longint unsigned row;
      row = sequence_of(first).row_address(is_v, t);
      e.memory.add_slow(row, row + first.row_bytes() - 1, 600);
    end
    foreach (second.append_k_rows[token]) begin
      longint unsigned rows[2];
      rows = '{second.append_k_rows[token], second.append_v_rows[token]};
      foreach (rows[k])
      for (int unsigned i = 0; i < second.row_bytes(); i++)
      cache_before[rows[k]+i] = e.image.get(rows[k] + i);
    end

    // SLVERR on the burst that holds the first byte of O row 0, with a long
    // response so that an early append would have time to land
    if (fail_output) begin
      longint unsigned addr;
      addr = first.o_row_address(0);
      e.memory.add_error(addr, addr, 1, 2'b10);
      e.memory.add_delay(addr, addr, 1, 400);
      first.expected_code = 8'h18;
    end
    jobs.push_back(first);
    jobs.push_back(second);
    if (!fail_output) begin
      run_jobs(jobs);
      return;
    end

    e.submit(jobs);
    e.add_regions(first);
    e.wait_done(300_000, 1);
    if (e.errors_seen != 1 || e.head != 1)
      tb_error($sformatf("%0d error records and head %0d after the O error, expected 1 and 1",
                         e.errors_seen, e.head));
    if (e.memory.error_hits == 0) tb_error("the injected error was never hit");
    e.read_reg(REG_ERROR_INFO, info);
    if (info[17:16] != 2'b10) tb_error($sformatf("ERROR_INFO %h, expected SLVERR", info));

    // nothing of job j + 1 while the ring is halted
    repeat (2000) @(posedge e.sys.clk);
    e.expect_reg(REG_STATUS, 32'h0000_1802, 32'h0000_FF02);
    e.board.write_ranges(second, ranges);
    foreach (e.memory.write_log[i])
    foreach (ranges[r])
    if (e.memory.write_log[i].accept_cycle >= second.submit_cycle &&
        att_scoreboard::overlaps(e.memory.write_log[i].addr, e.memory.write_log[i].beats,
                                 ranges[r][0], ranges[r][1]))
      tb_error($sformatf("job %0d wrote %h after the earlier job failed", second.number,
                         e.memory.write_log[i].addr));
    foreach (cache_before[addr])
    if (e.image.get(addr) != cache_before[addr]) begin
      tb_error($sformatf("cache byte %h changed after the earlier job failed", addr));
      break;
    end

    // job j + 1 again from the resume
    e.memory.clear_errors();
    e.write_reg(REG_CTRL, 32'h3);
    e.wait_done(300_000);
  endtask

  // job j's last read, V of position 63, waits in the request register while job j + 1, which
  // appends position 63, starts in the walker. Every K and V row is a 16-beat read of its own,
  // 3,000 cycles late, so they fill the 128 reads in flight, and the table and Q reads come
  // back 150 cycles apart, so the walker's last read of job j waits out one of those gaps.
  task held_read();
    att_job jobs[$];
    att_job first;
    att_job second;
    e.memory.read_latency = 1000;
    e.memory.read_jitter = 0;
    e.memory.interleave = 0;
    e.memory.write_latency = 150;
    e.memory.set_ready_stall(0);
    first = make(KV_BF16, 0, 8, 1, 64, 0, 64, 0, null, 2, 1);
    second = make(KV_BF16, 0, 2, 1, 64, 0, 64, 1, sequence_of(first), 2);
    second.causal = 1;
    for (int unsigned r = 0; r < first.rows(); r++) begin
      longint unsigned row;
      row = first.q_row_address(r);
      e.memory.add_slow(row, row + 2 * first.dim() - 1, 150 * r);
    end
    for (int unsigned t = 0; t < 64; t++)
    for (int is_v = 0; is_v < 2; is_v++) begin
      longint unsigned row;
      row = sequence_of(first).row_address(is_v, t);
      e.memory.add_slow(row, row + first.row_bytes() - 1, 3000);
    end
    jobs.push_back(first);
    jobs.push_back(second);
    run_jobs(jobs);
  endtask

  // one job appends inside its only block and must read the row back only
  // after the append's response
  task own_append();
    att_job jobs[$];
    e.memory.write_latency = 300;
    jobs.push_back(make(KV_BF16, 0, 4, 1, 12, 0, 12, 1));
    run_jobs(jobs);
    jobs.delete();
    jobs.push_back(make(KV_E5M2, 1, 16, 1, 16, 0, 16, 1));
    run_jobs(jobs);
  endtask

  // job 0 appends position 19 past its slice and job 1 reads it; the model
  // of job 1 sees the appended row
  task earlier_append();
    att_job first;
    att_job second;
    byte unsigned saved[2][];
    longint unsigned rows[2];
    e.memory.write_latency = 300;
    first  = make(KV_BF16, 0, 4, 1, 20, 0, 16, 1);
    second = make(KV_BF16, 0, 4, 1, 32, 0, 32, 0, sequence_of(first));
    rows   = '{first.append_k_rows[0], first.append_v_rows[0]};
    e.queue_job(first);
    foreach (rows[k]) begin
      saved[k] = new[first.row_bytes()];
      foreach (saved[k][i]) saved[k][i] = e.image.get(rows[k] + i);
      copy_bytes(first.new_row_address(k, 0), rows[k], first.row_bytes());
    end
    e.queue_job(second);
    foreach (rows[k]) foreach (saved[k][i]) e.image.set(rows[k] + i, saved[k][i]);
    e.ring_doorbell();
    e.wait_done(300_000);
  endtask

  // job 1 has the fence bit and takes job 0's BF16 O rows as its Q rows;
  // its model sees job 0's expected O
  task fence();
    att_job first;
    att_job second;
    byte unsigned saved[longint unsigned];
    e.memory.write_latency = 300;
    first = make(KV_BF16, 1, 4, 1, 40, 0, 40, 0);
    second = make(KV_BF16, 0, 4, 1, 20, 0, 20, 0);
    second.fence = 1;
    second.q_base = first.o_base;
    second.q_head_stride = first.o_head_stride;
    second.q_token_stride = first.o_token_stride;
    e.queue_job(first);
    for (int unsigned r = 0; r < first.rows(); r++)
    for (int unsigned d = 0; d < first.dim(); d++) begin
      longint unsigned addr;
      bit [31:0] value;
      addr  = first.o_row_address(r) + 2 * d;
      value = first.expected_o[r*first.dim()+d];
      for (int i = 0; i < 2; i++) begin
        if (!saved.exists(addr + i)) saved[addr+i] = e.image.get(addr + i);
        e.image.set(addr + i, value[8*i+:8]);
      end
    end
    e.queue_job(second);
    foreach (saved[addr]) e.image.set(addr, saved[addr]);
    e.ring_doorbell();
    e.wait_done(300_000);
  endtask
endclass
