class att_scoreboard;
  mem_image image;
  axi_memory memory;
  int unsigned expected_writes[longint unsigned];
  bit may_write[longint unsigned];
  int unsigned jobs_checked;
  int unsigned records_checked;
  int unsigned element_errors;
  longint last_record_done;
  longint last_append_done;
  byte unsigned snapshot_bytes[longint unsigned];
  int read_owner[int];

  function new(mem_image image, axi_memory memory);
    this.image = image;
    this.memory = memory;
    last_record_done = -1;
    last_append_done = -1;
  endfunction

  function void expect_bytes(longint unsigned addr, int unsigned count);
    for (int unsigned i = 0; i < count; i++) begin
      if (expected_writes.exists(addr + i)) expected_writes[addr+i]++;
      else expected_writes[addr+i] = 1;
    end
  endfunction

  function void allow_bytes(longint unsigned addr, int unsigned count);
    for (int unsigned i = 0; i < count; i++) may_write[addr+i] = 1;
  endfunction

  // the byte ranges a job writes: O rows, statistics and appended rows
  function void write_ranges(att_job j, ref longint unsigned ranges[$][2]);
    ranges.delete();
    for (int unsigned r = 0; r < j.rows(); r++)
    ranges.push_back('{j.o_row_address(r), j.o_row_address(r) + j.o_row_bytes()});
    if (j.partial) ranges.push_back('{j.stats_base, j.stats_base + 8 * j.rows()});
    foreach (j.append_k_rows[i]) begin
      ranges.push_back('{j.append_k_rows[i], j.append_k_rows[i] + j.row_bytes()});
      ranges.push_back('{j.append_v_rows[i], j.append_v_rows[i] + j.row_bytes()});
    end
  endfunction

  // every byte of a good job once, of a failed one at most once
  function void expect_job(att_job j, bit good);
    longint unsigned ranges[$][2];
    write_ranges(j, ranges);
    foreach (ranges[i]) begin
      if (good) expect_bytes(ranges[i][0], int'(ranges[i][1] - ranges[i][0]));
      else allow_bytes(ranges[i][0], int'(ranges[i][1] - ranges[i][0]));
    end
  endfunction

  function bit [31:0] read_output(att_job j, int unsigned row, int unsigned d);
    longint unsigned addr;
    addr = j.o_row_address(row) + longint'(d) * j.out_bytes();
    if (j.out_bf16) return {16'h0, image.get(addr + 1), image.get(addr)};
    return image.get32(addr);
  endfunction

  // every O element, and m and l of every row in partial mode
  function void check_job(att_job j);
    int unsigned errors;
    errors = 0;
    for (int unsigned r = 0; r < j.rows(); r++) begin
      for (int unsigned d = 0; d < j.dim(); d++) begin
        bit [31:0] actual;
        bit [31:0] expected;
        actual   = read_output(j, r, d);
        expected = j.expected_o[r*j.dim()+d];
        if (actual != expected) begin
          if (errors < 8)
            tb_error($sformatf(
                     "job %0d O(%0d, %0d) is %h, expected %h", j.number, r, d, actual, expected));
          errors++;
        end
      end
      if (j.partial) begin
        bit [31:0] m;
        bit [31:0] l;
        m = image.get32(j.stats_address(r));
        l = image.get32(j.stats_address(r) + 4);
        if (m != j.expected_m[r] || l != j.expected_l[r]) begin
          if (errors < 8)
            tb_error($sformatf(
                     "job %0d statistics of row %0d are (%h, %h), expected (%h, %h)",
                     j.number,
                     r,
                     m,
                     l,
                     j.expected_m[r],
                     j.expected_l[r]
                     ));
          errors++;
        end
      end
    end
    foreach (j.append_k_rows[token]) begin
      for (int unsigned i = 0; i < j.row_bytes(); i++) begin
        if (image.get(j.append_k_rows[token] + i) != image.get(j.new_row_address(0, token) + i) ||
            image.get(j.append_v_rows[token] + i) != image.get(j.new_row_address(1, token) + i)) begin
          if (errors < 8)
            tb_error($sformatf("job %0d appended row of token %0d differs at byte %0d", j.number,
                               token, i));
          errors++;
          break;
        end
      end
    end
    if (errors > 0) tb_error($sformatf("%s has %0d wrong elements", j.describe(), errors));
    element_errors += errors;
    jobs_checked++;
  endfunction

  function void check_record(att_job j, longint unsigned comp_base, int unsigned count);
    longint unsigned addr;
    bit [255:0] actual;
    bit [255:0] expected;
    addr = comp_base + 32 * longint'(j.ring_index);
    actual = image.get_beat(addr);
    expected = 0;
    expected[15:0] = j.ring_index[15:0];
    expected[23:16] = j.expected_code;
    expected[31:24] = 8'h80;
    expected[63:32] = count;
    if (actual != expected)
      tb_error($sformatf(
               "record %0d of job %0d is %h, expected %h",
               j.ring_index,
               j.number,
               actual[63:0],
               expected[63:0]
               ));
    check_order(j, addr);
    records_checked++;
  endfunction

  function void check_no_record(att_job j, longint unsigned comp_base);
    bit [255:0] actual;
    actual = image.get_beat(comp_base + 32 * longint'(j.ring_index));
    if (actual != 0)
      tb_error(
          $sformatf(
          "record %0d of job %0d is %h after its write failed", j.ring_index, j.number, actual[63:0]
          ));
    records_checked++;
  endfunction

  static function bit overlaps(longint unsigned addr, int beats, longint unsigned low,
                               longint unsigned high);
    return addr < high && addr + 32 * beats > low;
  endfunction

  // reads leave in ring order and jobs are checked in ring order, so the
  // first reads of a range since the submission that no earlier job took
  // are the job's own; a later job on shared pages is checked on the rest
  function void claim_range(int number, longint since, longint limit, longint unsigned low,
                            longint unsigned high);
    bit covered[];
    longint unsigned left;
    covered = new[high - low];
    left = high - low;
    foreach (memory.read_log[i]) begin
      longint unsigned first;
      longint unsigned last;
      if (left == 0) break;
      if (memory.read_log[i].accept_cycle < since || memory.read_log[i].accept_cycle > limit)
        continue;
      if (read_owner.exists(i) && read_owner[i] != number) continue;
      if (!overlaps(memory.read_log[i].addr, memory.read_log[i].beats, low, high)) continue;
      read_owner[i] = number;
      first = memory.read_log[i].addr > low ? memory.read_log[i].addr : low;
      last = memory.read_log[i].addr + 32 * memory.read_log[i].beats;
      if (last > high) last = high;
      for (longint unsigned b = first; b < last; b++)
      if (!covered[b-low]) begin
        covered[b-low] = 1;
        left--;
      end
    end
  endfunction

  function void claim_reads(att_job j, longint limit);
    for (int unsigned r = 0; r < j.rows(); r++)
    claim_range(j.number, j.submit_cycle, limit, j.q_row_address(r),
                j.q_row_address(r) + 2 * j.dim());
    claim_range(j.number, j.submit_cycle, limit, j.table_base + 4 * j.first_page(),
                j.table_base + 4 * j.last_page() + 4);
    for (int unsigned t = j.start; t < j.start + j.length; t++) begin
      if (j.is_appended(t)) continue;
      for (int is_v = 0; is_v < 2; is_v++) begin
        longint unsigned row;
        row = att_ref_model::kv_row_address(j, image, is_v, t);
        claim_range(j.number, j.submit_cycle, limit, row, row + j.row_bytes());
      end
    end
    foreach (j.append_k_rows[token]) begin
      longint unsigned rows[4];
      rows = '{j.new_row_address(0, token), j.new_row_address(1, token), j.append_k_rows[token],
               j.append_v_rows[token]};
      foreach (rows[k]) claim_range(j.number, j.submit_cycle, limit, rows[k], rows[k] + j.row_bytes());
    end
  endfunction

  function bit other_job(att_job j, int entry);
    return read_owner.exists(entry) && read_owner[entry] != j.number;
  endfunction

  // the record follows every write response of its job, the job's writes
  // follow the previous record's response, a fenced job reads nothing
  // before it, and appended rows are read only after their write responses
  function void check_order(att_job j, longint unsigned record_addr);
    int record_entry;
    longint first_write;
    longint unsigned ranges[$][2];
    record_entry = -1;
    foreach (memory.write_log[i])
    if (memory.write_log[i].addr == record_addr && memory.write_log[i].accept_cycle >= j.submit_cycle)
      record_entry = i;
    if (record_entry < 0) begin
      tb_error($sformatf("no record write seen for job %0d", j.number));
      return;
    end
    claim_reads(j, memory.write_log[record_entry].accept_cycle);
    write_ranges(j, ranges);
    first_write = -1;
    foreach (memory.write_log[i]) begin
      if (memory.write_log[i].accept_cycle < j.submit_cycle) continue;
      if (i > record_entry) break;
      foreach (ranges[r]) begin
        if (!overlaps(memory.write_log[i].addr, memory.write_log[i].beats, ranges[r][0], ranges[r][1]
            ))
          continue;
        if (memory.write_log[i].done_cycle < 0 ||
            memory.write_log[i].done_cycle > memory.write_log[record_entry].accept_cycle)
          tb_error($sformatf(
                   "record of job %0d issued before the write at %h had its response",
                   j.number,
                   memory.write_log[i].addr
                   ));
        if (first_write < 0) first_write = memory.write_log[i].accept_cycle;
        break;
      end
    end
    if (first_write >= 0 && last_record_done >= 0 && first_write <= last_record_done)
      tb_error($sformatf(
               "job %0d wrote at cycle %0d before the previous record's response at %0d",
               j.number,
               first_write,
               last_record_done
               ));
    if (j.fence && last_record_done >= 0) begin
      longint unsigned reads[$][2];
      for (int unsigned r = 0; r < j.rows(); r++)
      reads.push_back('{j.q_row_address(r), j.q_row_address(r) + 2 * j.dim()});
      reads.push_back('{j.table_base + 4 * j.first_page(), j.table_base + 4 * j.last_page() + 4});
      foreach (j.append_k_rows[token]) begin
        reads.push_back('{j.new_row_address(0, token), j.new_row_address(0, token) + j.row_bytes()});
        reads.push_back('{j.new_row_address(1, token), j.new_row_address(1, token) + j.row_bytes()});
      end
      foreach (memory.read_log[i]) begin
        if (memory.read_log[i].accept_cycle < j.submit_cycle) continue;
        if (memory.read_log[i].accept_cycle > last_record_done || other_job(j, i)) continue;
        foreach (reads[r])
        if (overlaps(memory.read_log[i].addr, memory.read_log[i].beats, reads[r][0], reads[r][1]))
          tb_error($sformatf(
                   "fenced job %0d read %h before the previous job completed",
                   j.number,
                   memory.read_log[i].addr
                   ));
      end
    end

    // append sources are read only once the write gate is open
    if (last_record_done >= 0)
      foreach (j.append_k_rows[token]) begin
        longint unsigned sources[2];
        sources = '{j.new_row_address(0, token), j.new_row_address(1, token)};
        foreach (sources[k])
        foreach (memory.read_log[i])
        if (memory.read_log[i].accept_cycle >= j.submit_cycle &&
            memory.read_log[i].accept_cycle <= last_record_done && !other_job(j, i) &&
            overlaps(memory.read_log[i].addr, memory.read_log[i].beats, sources[k],
                     sources[k] + j.row_bytes()))
          tb_error($sformatf(
                   "job %0d read append source %h at cycle %0d before the previous record's response at %0d",
                   j.number,
                   memory.read_log[i].addr,
                   memory.read_log[i].accept_cycle,
                   last_record_done
                   ));
      end

    // K and V reads follow every append write of earlier jobs
    if (last_append_done >= 0)
      for (int unsigned t = j.start; t < j.start + j.length; t++) begin
        if (j.is_appended(t)) continue;
        for (int is_v = 0; is_v < 2; is_v++) begin
          longint unsigned row;
          row = att_ref_model::kv_row_address(j, image, is_v, t);
          foreach (memory.read_log[i])
          if (memory.read_log[i].accept_cycle >= j.submit_cycle &&
              memory.read_log[i].accept_cycle <= last_append_done && !other_job(j, i) &&
              overlaps(memory.read_log[i].addr, memory.read_log[i].beats, row, row + j.row_bytes()))
            tb_error($sformatf(
                     "job %0d read %h at cycle %0d before an earlier job's append response at %0d",
                     j.number,
                     memory.read_log[i].addr,
                     memory.read_log[i].accept_cycle,
                     last_append_done
                     ));
        end
      end

    foreach (j.append_k_rows[token]) begin
      longint unsigned rows[2];
      rows = '{j.append_k_rows[token], j.append_v_rows[token]};
      foreach (rows[k]) begin
        longint written;
        written = -1;
        foreach (memory.write_log[i])
        if (memory.write_log[i].accept_cycle >= j.submit_cycle && i < record_entry &&
            overlaps(memory.write_log[i].addr, memory.write_log[i].beats, rows[k],
                     rows[k] + j.row_bytes()) && memory.write_log[i].done_cycle > written)
          written = memory.write_log[i].done_cycle;
        foreach (memory.read_log[i])
        if (memory.read_log[i].accept_cycle >= j.submit_cycle &&
            memory.read_log[i].accept_cycle <= written && !other_job(j, i) &&
            overlaps(memory.read_log[i].addr, memory.read_log[i].beats, rows[k],
                     rows[k] + j.row_bytes()))
          tb_error($sformatf(
                   "job %0d read appended row %h at cycle %0d before its write response at %0d",
                   j.number,
                   rows[k],
                   memory.read_log[i].accept_cycle,
                   written
                   ));
        if (written > last_append_done) last_append_done = written;
      end
    end
    last_record_done = memory.write_log[record_entry].done_cycle;
  endfunction

  // a malformed job reads and writes nothing of its own
  function void check_untouched(att_job j);
    longint unsigned ranges[$][2];
    write_ranges(j, ranges);
    for (int unsigned r = 0; r < j.rows(); r++)
    ranges.push_back('{j.q_row_address(r), j.q_row_address(r) + 2 * j.dim()});
    ranges.push_back('{j.table_base, j.table_base + 4});
    check_no_access(ranges, j.submit_cycle, $sformatf("malformed job %0d", j.number));
  endfunction

  function void check_no_access(longint unsigned ranges[$][2], longint since, string who);
    foreach (ranges[r]) begin
      foreach (memory.read_log[i])
      if (memory.read_log[i].accept_cycle >= since &&
          overlaps(memory.read_log[i].addr, memory.read_log[i].beats, ranges[r][0], ranges[r][1]))
        tb_error($sformatf("%s read %h", who, memory.read_log[i].addr));
      foreach (memory.write_log[i])
      if (memory.write_log[i].accept_cycle >= since &&
          overlaps(memory.write_log[i].addr, memory.write_log[i].beats, ranges[r][0], ranges[r][1]))
        tb_error($sformatf("%s wrote %h", who, memory.write_log[i].addr));
    end
  endfunction

  // descriptors are read exactly once per submission when nothing is discarded
  function void check_descriptor_reads(longint unsigned regions[$][2],
                                       int unsigned submissions[longint unsigned]);
    int unsigned errors;
    errors = 0;
    foreach (regions[r]) begin
      for (longint unsigned addr = regions[r][0]; addr < regions[r][1]; addr++) begin
        int unsigned expected;
        int unsigned actual;
        expected = submissions.exists(addr & ~64'd127) ? submissions[addr&~64'd127] : 0;
        actual   = memory.read_count.exists(addr) ? memory.read_count[addr] : 0;
        if (actual != expected && errors++ < 4)
          tb_error($sformatf(
                   "descriptor byte %h read %0d times, submitted %0d times", addr, actual, expected
                   ));
      end
    end
  endfunction

  // memory contents before a run, and the bytes that differ after it
  function void snapshot();
    snapshot_bytes = image.bytes;
  endfunction

  function void changed_bytes(ref longint unsigned changed[$]);
    changed.delete();
    foreach (image.bytes[addr]) begin
      byte unsigned original;
      original = snapshot_bytes.exists(addr) ? snapshot_bytes[addr] : image.background(addr);
      if (image.bytes[addr] != original) changed.push_back(addr);
    end
  endfunction

  // bytes changed since the snapshot lie in the given ranges
  function void check_changes(longint unsigned allowed[$][2], string when);
    longint unsigned changed[$];
    int unsigned errors;
    changed_bytes(changed);
    errors = 0;
    foreach (changed[i]) begin
      bit inside_range;
      inside_range = 0;
      foreach (allowed[r])
      if (changed[i] >= allowed[r][0] && changed[i] < allowed[r][1]) inside_range = 1;
      if (!inside_range && errors++ < 4)
        tb_error($sformatf("byte %h changed %s", changed[i], when));
    end
  endfunction

  function void final_check();
    int unsigned errors;
    errors = 0;
    foreach (memory.write_count[addr]) begin
      int unsigned expected;
      expected = expected_writes.exists(addr) ? expected_writes[addr] : 0;
      if (memory.write_count[addr] == expected) continue;
      if (may_write.exists(addr) && memory.write_count[addr] <= expected + 1) continue;
      if (errors < 8)
        tb_error($sformatf(
                 "byte %h written %0d times, expected %0d", addr, memory.write_count[addr], expected
                 ));
      errors++;
    end
    foreach (expected_writes[addr]) begin
      if (memory.write_count.exists(addr)) continue;
      if (errors < 8)
        tb_error($sformatf("byte %h never written, expected %0d writes", addr, expected_writes[addr]
                 ));
      errors++;
    end
    if (errors > 0) tb_error($sformatf("%0d bytes written a wrong number of times", errors));
    tb_info($sformatf(
            "scoreboard: %0d jobs checked, %0d records, %0d bytes written",
            jobs_checked,
            records_checked,
            memory.write_count.size()
            ));
  endfunction
endclass
