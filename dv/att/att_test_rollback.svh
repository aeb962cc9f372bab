// job j + 1 appends over positions 32 to 35, which job j reads late
class att_test_rollback extends att_test_base;
  string kind;
  att_job first;
  att_job second;
  byte unsigned cache_before[longint unsigned];
  longint resume_cycle;

  function new(att_env e, string name, string kind);
    super.new(e, name);
    this.kind = kind;
  endfunction

  virtual function void configure();
    e.memory.read_latency = 200;
    e.memory.read_jitter = 8;
    e.memory.write_latency = 150;
    e.memory.write_jitter = 0;
    e.memory.reorder = 1;
    e.memory.interleave = 1;
    e.memory.set_ready_stall(5);
    watchdog_limit = 1_000_000;
  endfunction

  function void build();
    att_sequence kv_sequence;
    first = e.builder.create(KV_E4M3, 0, 4, 1, 48, 0, 48);
    e.builder.place(first);
    kv_sequence = e.builder.sequence_of[first.number];
    second = e.builder.create(KV_E4M3, 0, 2, 4, 36, 0, 36);
    second.append = 1;
    second.causal = 1;
    e.builder.place(second, kv_sequence);
    tb_info(first.describe());
    tb_info(second.describe());
    for (int unsigned t = 32; t < 36; t++)
    for (int is_v = 0; is_v < 2; is_v++) begin
      longint unsigned row;
      row = kv_sequence.row_address(is_v, t);
      e.memory.add_slow(row, row + first.row_bytes() - 1, 600);
    end
    foreach (second.append_k_rows[token]) begin
      longint unsigned rows[2];
      rows = '{second.append_k_rows[token], second.append_v_rows[token]};
      foreach (rows[k])
      for (int unsigned i = 0; i < second.row_bytes(); i++)
      cache_before[rows[k]+i] = e.image.get(rows[k] + i);
    end
  endfunction

  function bit touches(longint unsigned addr, int beats, longint unsigned row, int unsigned bytes);
    return att_scoreboard::overlaps(addr, beats, row, row + bytes);
  endfunction

  function bit is_append_row(longint unsigned addr, int beats);
    foreach (second.append_k_rows[token]) begin
      if (touches(addr, beats, second.append_k_rows[token], second.row_bytes())) return 1;
      if (touches(addr, beats, second.append_v_rows[token], second.row_bytes())) return 1;
    end
    return 0;
  endfunction

  function bit is_append_source(longint unsigned addr, int beats);
    for (int unsigned token = 0; token < second.tokens; token++)
    for (int is_v = 0; is_v < 2; is_v++)
    if (touches(addr, beats, second.new_row_address(is_v, token), second.row_bytes())) return 1;
    return 0;
  endfunction

  function longint first_record(output longint done);
    longint accepted;
    accepted = -1;
    done = -1;
    foreach (e.memory.write_log[i])
    if (e.memory.write_log[i].addr == e.comp_base + 32 * longint'(first.ring_index)) begin
      accepted = e.memory.write_log[i].accept_cycle;
      done = e.memory.write_log[i].done_cycle;
      break;
    end
    return accepted;
  endfunction

  // job j's late reads of the rows were still out when job j + 1 had
  // started, and nothing of the append moved before job j's record returned
  function void check_gate(bit good);
    longint record_issued;
    longint record_done;
    longint late_read_done;
    longint second_started;
    longint append_written;
    longint source_read;
    record_issued = first_record(record_done);
    late_read_done = -1;
    second_started = -1;
    append_written = -1;
    source_read = -1;
    foreach (e.memory.read_log[i]) begin
      longint unsigned addr;
      int beats;
      bit old_row;
      addr = e.memory.read_log[i].addr;
      beats = e.memory.read_log[i].beats;
      old_row = e.memory.read_log[i].accept_cycle < record_issued && is_append_row(addr, beats);
      if (old_row && e.memory.read_log[i].done_cycle > late_read_done)
        late_read_done = e.memory.read_log[i].done_cycle;
      if (second_started < 0 && touches(addr, beats, second.q_row_address(0), 2 * second.dim()))
        second_started = e.memory.read_log[i].accept_cycle;
      if (source_read < 0 && is_append_source(addr, beats))
        source_read = e.memory.read_log[i].accept_cycle;
    end
    foreach (e.memory.write_log[i]) begin
      if (append_written >= 0) break;
      if (is_append_row(e.memory.write_log[i].addr, e.memory.write_log[i].beats))
        append_written = e.memory.write_log[i].accept_cycle;
    end
    tb_info($sformatf(
            "job %0d Q read at %0d, job %0d rows 32 to 35 back at %0d, record issued at %0d and answered at %0d, append source read at %0d, append written at %0d",
            second.number,
            second_started,
            first.number,
            late_read_done,
            record_issued,
            record_done,
            source_read,
            append_written
            ));
    if (second_started < 0 || late_read_done < 0 || second_started >= late_read_done)
      tb_error("job j + 1 did not start while job j's late reads were out");
    if (good) begin
      if (append_written < 0 || source_read < 0) tb_error("job j + 1 appended nothing");
      if (append_written >= 0 && append_written <= record_done)
        tb_error("append written before job j's record had its response");
      if (source_read >= 0 && source_read <= record_done)
        tb_error("append source read before job j's record had its response");
    end else begin
      if (append_written >= 0 && append_written < resume_cycle)
        tb_error("job j + 1 appended after job j failed");
      if (source_read >= 0 && source_read < resume_cycle)
        tb_error("job j + 1 read its append source after job j failed");
    end
  endfunction

  virtual task body();
    att_job jobs[$];
    longint unsigned addr;
    longint unsigned allowed[$][2];
    bit [1:0] resp;
    bit [7:0] code;
    bit [31:0] info;
    e.setup_ring(3);
    build();
    jobs = '{first, second};
    if (kind == "gate") begin
      e.submit(jobs);
      e.wait_done(300_000);
      check_gate(1);
      return;
    end

    // the failure of job j
    resp = 2'b10;
    case (kind)
      "o_decerr": begin
        addr = first.o_row_address(0);
        resp = 2'b11;
        e.memory.add_error(addr, addr, 1, resp);
        e.memory.add_delay(addr, addr, 1, 400);
        code = 8'h18;
      end
      "read_error": begin
        addr = e.builder.sequence_of[first.number].row_address(1, 33);
        e.memory.add_error(addr, addr, 0, resp);
        code = 8'h14;
      end
      default: begin
        // the record's response comes late, so a gate opened when the
        // record is issued would let the append through
        addr = e.comp_base + 32 * longint'(e.tail);
        e.memory.add_error(addr, addr, 1, resp);
        e.memory.add_delay(addr, addr, 1, 600);
        code = 8'hFF;
      end
    endcase
    e.submit(jobs, 0);
    first.expected_code = code;
    e.board.snapshot();
    e.ring_doorbell();
    resume_cycle = 64'h7FFF_FFFF_FFFF_FFFF;
    e.wait_done(300_000, 1);
    if (code == 8'hFF) begin
      e.board.claim_reads(first, e.sys.cycle);
      e.board.check_job(first);
      if (e.dump_dir != "") e.dump_output(first);
    end
    if (e.errors_seen != 1 || e.head != 1)
      tb_error($sformatf("%0d error records and head %0d, expected 1 and 1", e.errors_seen, e.head
               ));
    e.read_reg(REG_ERROR_INFO, info);
    if (info != {14'h0, resp, 16'h0})
      tb_error($sformatf("ERROR_INFO %h, expected response %0d at index 0", info, resp));

    // nothing of job j + 1 while halted
    repeat (2000) @(posedge e.sys.clk);
    e.expect_reg(REG_STATUS, {16'h0, code, 8'h02}, 32'h0000_FF03);
    e.board.write_ranges(first, allowed);
    allowed.push_back('{e.comp_base, e.comp_base + 32});
    e.board.check_changes(allowed, "while job j + 1 waits behind the failed job");
    foreach (cache_before[a])
      if (e.image.get(a) != cache_before[a]) begin
        tb_error($sformatf("cache byte %h changed after job j failed", a));
        break;
      end
    check_gate(0);

    e.memory.clear_errors();
    e.write_reg(REG_CTRL, 32'h3);
    resume_cycle = e.sys.cycle;
    e.wait_done(300_000);
  endtask
endclass
