class test_error_early_beat extends test_base;
  // cycles from the handshake of the error beat to the last new request of
  // the failed job or a later one, the bound of the Interface specification,
  // Errors
  localparam int REACTION_BOUND = 5;

  bit [1:0] resp;
  longint unsigned job_low[2][3];
  longint unsigned job_high[2][3];
  longint latest[2];

  function new(env e, string name, bit [1:0] resp);
    super.new(e, name);
    this.resp = resp;
  endfunction

  // bursts come back in issue order, one beat a cycle, so only the held
  // burst is late
  virtual function void configure();
    e.memory.read_latency = 60;
    e.memory.read_jitter = 0;
    e.memory.write_latency = 20;
    e.memory.write_jitter = 0;
    e.memory.reorder = 0;
    e.memory.interleave = 1;
    e.memory.log_offers = 1;
  endfunction

  function void note_ranges(int index, job j);
    job_low[index][0]  = j.a_base;
    job_high[index][0] = j.a_base + (j.a_rows() - 1) * j.a_stride + j.a_row_bytes() - 1;
    job_low[index][1]  = j.b_base;
    job_high[index][1] = j.b_base + (j.b_rows() - 1) * j.b_stride + j.b_row_bytes() - 1;
    job_low[index][2]  = j.c_base;
    job_high[index][2] = j.c_base + (longint'(j.m) - 1) * j.c_stride + j.c_row_bytes() - 1;
  endfunction

  // the job whose operands or C a burst touches, -1 for ring traffic
  function int owner(longint unsigned addr, int beats);
    for (int index = 0; index < 2; index++)
    for (int operand = 0; operand < 3; operand++)
    if (addr <= job_high[index][operand] && addr + 32 * beats - 1 >= job_low[index][operand])
      return index;
    return -1;
  endfunction

  function void note_request(int index, longint cycle, longint error_cycle);
    if (index >= 0 && cycle > error_cycle && cycle - error_cycle > latest[index])
      latest[index] = cycle - error_cycle;
  endfunction

  virtual task body();
    job jobs[$];
    job failed;
    job later;
    axi_memory::beat_error_t fault;
    longint error_cycle;
    int beat;
    int hold;
    bit first_read;
    string where;
    string figures[2];

    // two jobs behind one RING_TAIL write in a ring of 8
    e.setup_ring(3);
    failed = e.builder.create_placed(64, 64, 256);
    later  = e.builder.create_placed(64, 64, 256);
    note_ranges(0, failed);
    note_ranges(1, later);
    failed.expected_code = 8'h11;
    jobs.push_back(failed);
    jobs.push_back(later);

    // the first 16-beat read of the failed job, or the first in the last
    // quarter of its B, fails early and the rest of it comes late
    first_read = $urandom_range(1);
    where = first_read ? "first" : "late B";
    beat = $urandom_range(4);
    hold = $urandom_range(120, 300);
    if (first_read) e.memory.add_beat_error(job_low[0][0], job_high[0][1], 16, 0, beat, resp, hold);
    else
      e.memory.add_beat_error(failed.b_base + 192 * failed.b_stride, job_high[0][1], 16, 0, beat,
                              resp, hold);
    e.submit(jobs);
    e.wait_done(2_000_000, 1);

    fault = e.memory.beat_errors[0];
    if (fault.handshake < 0) begin
      tb_error(
          "the failed job made no 16-beat read in the chosen range, or its beat was not taken");
      return;
    end
    error_cycle = fault.handshake;
    tb_info($sformatf(
            "error %0d on beat %0d of the %s %0d-beat read at %h, ID %0d, taken in cycle %0d, rest held %0d cycles",
            resp,
            beat,
            where,
            e.memory.read_log[fault.log_index].beats,
            e.memory.read_log[fault.log_index].addr,
            fault.id,
            error_cycle,
            hold
            ));

    // new requests of either job after the error beat, offered or taken
    latest = '{-1, -1};
    foreach (e.memory.offer_log[i])
      note_request(owner(e.memory.offer_log[i].addr, e.memory.offer_log[i].beats),
                   e.memory.offer_log[i].cycle, error_cycle);
    foreach (e.memory.read_log[i])
      note_request(owner(e.memory.read_log[i].addr, e.memory.read_log[i].beats),
                   e.memory.read_log[i].accept_cycle, error_cycle);
    foreach (e.memory.write_log[i])
      note_request(owner(e.memory.write_log[i].addr, e.memory.write_log[i].beats),
                   e.memory.write_log[i].accept_cycle, error_cycle);
    foreach (latest[index])
      figures[index] = latest[index] < 0 ? "none" : $sformatf("%0d cycles", latest[index]);
    $display("REACTION job 0 %s, job 1 %s after the error beat, bound %0d", figures[0], figures[1],
             REACTION_BOUND);
    foreach (latest[index])
      if (latest[index] > REACTION_BOUND)
        tb_error($sformatf(
                 "job %0d made a new request %0d cycles after the error beat, bound %0d",
                 index,
                 latest[index],
                 REACTION_BOUND
                 ));

    // halted on the failed job, the later one discarded untouched
    if (e.last_error_resp != resp)
      tb_error($sformatf("ERROR_INFO response %0d, expected %0d", e.last_error_resp, resp));
    if (e.errors_seen != 1) tb_error($sformatf("%0d error records, expected 1", e.errors_seen));
    e.expect_reg(REG_RING_HEAD, 1, 32'hFFFF);
    e.expect_reg(REG_JOB_COUNT, 1);
    foreach (e.memory.write_log[i])
      if (owner(e.memory.write_log[i].addr, e.memory.write_log[i].beats) == 1)
        tb_error($sformatf("C write of the discarded job at %h", e.memory.write_log[i].addr));

    // resume runs the later job again, then a clean queue
    e.memory.log_offers = 0;
    e.write_reg(REG_CTRL, 32'h3);
    e.wait_done();
    jobs.delete();
    jobs.push_back(e.builder.create_placed(32, 32, 32));
    jobs.push_back(e.builder.create_placed(64, 64, 256));
    e.submit(jobs);
    e.wait_done();
  endtask
endclass
