class scoreboard;
  mem_image image;
  axi_memory memory;
  int unsigned expected_writes[longint unsigned];
  bit may_write[longint unsigned];
  int unsigned jobs_checked;
  int unsigned records_checked;
  int unsigned element_errors;
  longint last_record_done;

  function new(mem_image image, axi_memory memory);
    this.image = image;
    this.memory = memory;
    last_record_done = -1;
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

  // every owned byte of C, written once for a good job and at most once
  // for a failed one
  function void expect_c(job j, bit good);
    for (int unsigned row = 0; row < j.m; row++) begin
      for (int unsigned column = 0; column < j.n; column++) begin
        if (good) expect_bytes(j.c_address(row, column), j.out_bytes());
        else allow_bytes(j.c_address(row, column), j.out_bytes());
      end
    end
  endfunction

  function void check_c(job j);
    int unsigned errors;
    errors = 0;
    for (int unsigned row = 0; row < j.m; row++) begin
      for (int unsigned column = 0; column < j.n; column++) begin
        bit [31:0] actual;
        bit [31:0] expected;
        actual   = ref_model::read_element(image, j, row, column);
        expected = j.expected[row*j.n+column];
        if (j.out_format == 3'd4) expected = {{24{expected[7]}}, expected[7:0]};
        if (actual != expected) begin
          if (errors < 8)
            tb_error(
                $sformatf(
                "job %0d C(%0d, %0d) is %h, expected %h", j.number, row, column, actual, expected));
          errors++;
        end
      end
    end
    if (errors > 0) tb_error($sformatf("job %0d has %0d wrong elements", j.number, errors));
    element_errors += errors;
    jobs_checked++;
  endfunction

  function void check_record(job j, longint unsigned comp_base, int unsigned count);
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

  function void check_no_record(job j, longint unsigned comp_base);
    bit [255:0] actual;
    actual = image.get_beat(comp_base + 32 * longint'(j.ring_index));
    if (actual != 0)
      tb_error(
          $sformatf(
          "record %0d of job %0d is %h after its write failed", j.ring_index, j.number, actual[63:0]
          ));
    records_checked++;
  endfunction

  // the record follows every data write response of its job, and the job's
  // C traffic follows the previous record's response
  function void check_order(job j, longint unsigned record_addr);
    int record_entry;
    longint first_c_access;
    longint unsigned c_low;
    longint unsigned c_high;
    record_entry = -1;
    foreach (memory.write_log[i])
    if (memory.write_log[i].addr == record_addr && memory.write_log[i].accept_cycle >= j.submit_cycle)
      record_entry = i;
    if (record_entry < 0) begin
      tb_error($sformatf("no record write seen for job %0d", j.number));
      return;
    end
    c_low = j.c_base & ~64'd31;
    c_high = j.c_address(j.m - 1, j.n - 1) + j.out_bytes() - 1;
    first_c_access = -1;
    foreach (memory.write_log[i]) begin
      if (memory.write_log[i].accept_cycle < j.submit_cycle) continue;
      // a later job writing the same C follows this record
      if (!j.check_result &&
          memory.write_log[i].accept_cycle > memory.write_log[record_entry].accept_cycle)
        continue;
      if (memory.write_log[i].addr + 32 * memory.write_log[i].beats <= c_low ||
          memory.write_log[i].addr > c_high)
        continue;
      if (memory.write_log[i].done_cycle < 0 ||
          memory.write_log[i].done_cycle > memory.write_log[record_entry].accept_cycle)
        tb_error($sformatf(
                 "record of job %0d issued before the C write at %h had its response",
                 j.number,
                 memory.write_log[i].addr
                 ));
      if (first_c_access < 0) first_c_access = memory.write_log[i].accept_cycle;
    end
    if (j.c_input)
      foreach (memory.read_log[i]) begin
        if (memory.read_log[i].accept_cycle < j.submit_cycle) continue;
        if (memory.read_log[i].addr + 32 * memory.read_log[i].beats <= c_low ||
            memory.read_log[i].addr > c_high)
          continue;
        if (first_c_access < 0 || memory.read_log[i].accept_cycle < first_c_access)
          first_c_access = memory.read_log[i].accept_cycle;
      end
    if (j.fence && last_record_done >= 0) begin
      longint unsigned ranges[3][2];
      ranges[0] = '{j.a_base & ~64'd31, j.a_base + (j.a_rows() - 1) * j.a_stride + j.a_row_bytes()};
      ranges[1] = '{j.b_base & ~64'd31, j.b_base + (j.b_rows() - 1) * j.b_stride + j.b_row_bytes()};
      ranges[2] = '{c_low, c_high};
      foreach (memory.read_log[i]) begin
        if (memory.read_log[i].accept_cycle < j.submit_cycle) continue;
        if (memory.read_log[i].accept_cycle > last_record_done) continue;
        foreach (ranges[r])
        if (memory.read_log[i].addr < ranges[r][1] &&
            memory.read_log[i].addr + 32 * memory.read_log[i].beats > ranges[r][0])
          tb_error($sformatf(
                   "fenced job %0d read %h before the previous job completed",
                   j.number,
                   memory.read_log[i].addr
                   ));
      end
    end
    if (first_c_access >= 0 && last_record_done >= 0 && first_c_access <= last_record_done &&
        j.follows_record)
      tb_error($sformatf(
               "job %0d touched C at cycle %0d before the previous record's response at %0d",
               j.number,
               first_c_access,
               last_record_done
               ));
    last_record_done = memory.write_log[record_entry].done_cycle;
  endfunction

  // a malformed job touches no memory, so nothing near its bases is accessed
  function void check_untouched(job j);
    longint unsigned bases[3];
    bases[0] = j.a_base;
    bases[1] = j.b_base;
    bases[2] = j.c_base;
    foreach (bases[b]) begin
      longint unsigned low;
      low = bases[b] & ~64'd31;
      foreach (memory.read_log[i])
      if (memory.read_log[i].accept_cycle >= j.submit_cycle && memory.read_log[i].addr <= low &&
          memory.read_log[i].addr + 32 * memory.read_log[i].beats > low)
        tb_error($sformatf("malformed job %0d read %h", j.number, low));
      foreach (memory.write_log[i])
      if (memory.write_log[i].accept_cycle >= j.submit_cycle && memory.write_log[i].addr <= low &&
          memory.write_log[i].addr + 32 * memory.write_log[i].beats > low)
        tb_error($sformatf("malformed job %0d wrote %h", j.number, low));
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
        expected = submissions.exists(addr & ~64'd63) ? submissions[addr&~64'd63] : 0;
        actual   = memory.read_count.exists(addr) ? memory.read_count[addr] : 0;
        if (actual != expected && errors++ < 4)
          tb_error($sformatf(
                   "descriptor byte %h read %0d times, submitted %0d times", addr, actual, expected
                   ));
      end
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
