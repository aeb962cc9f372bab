class test_full_queues extends test_base;
  int kind;

  function new(env e, string name, int kind);
    super.new(e, name);
    this.kind = kind;
  endfunction

  virtual function void configure();
    case (kind)
      0: begin
        e.memory.read_latency  = 30;
        e.memory.write_latency = 300;
        e.memory.write_jitter  = 40;
      end
      1: begin
        e.memory.read_latency  = 30;
        e.memory.write_latency = 40;
      end
      default: begin
        e.memory.read_latency = 600;
        e.memory.read_jitter = 50;
        e.memory.write_latency = 40;
        watchdog_limit = 3_000_000;
      end
    endcase
  endfunction

  function job make(int unsigned m, int unsigned n, int unsigned k,
                    bit [2:0] out_format = OUT_INT32, bit c_input = 0);
    return e.builder.create_placed(m, n, k, IN_INT8, out_format, c_input ? 4'b0010 : 4'b0000);
  endfunction

  // peak beats in flight of the read bursts that touch one range
  function int unsigned peak_read_beats(longint unsigned low, longint unsigned high);
    int delta[longint];
    int level;
    int unsigned peak;
    foreach (e.memory.read_log[i]) begin
      if (e.memory.read_log[i].addr > high ||
          e.memory.read_log[i].addr + 32 * e.memory.read_log[i].beats <= low)
        continue;
      if (delta.exists(e.memory.read_log[i].accept_cycle))
        delta[e.memory.read_log[i].accept_cycle] += e.memory.read_log[i].beats;
      else delta[e.memory.read_log[i].accept_cycle] = e.memory.read_log[i].beats;
      if (delta.exists(e.memory.read_log[i].done_cycle))
        delta[e.memory.read_log[i].done_cycle] -= e.memory.read_log[i].beats;
      else delta[e.memory.read_log[i].done_cycle] = -e.memory.read_log[i].beats;
    end
    level = 0;
    peak  = 0;
    foreach (delta[cycle]) begin
      level += delta[cycle];
      if (level > int'(peak)) peak = level;
    end
    return peak;
  endfunction

  // many stored bursts wait behind AWREADY held low, then drain into slow
  // write responses that keep eight bursts in flight
  task write_buffer_full();
    job jobs[$];
    int unsigned w_beats_early;
    int unsigned aw_during_hold;
    bit aw_waited;
    e.setup_ring(3);
    jobs.push_back(make(128, 128, 64));
    jobs.push_back(make(64, 512, 32, OUT_FP32));
    jobs.push_back(make(96, 64, 40, OUT_BF16));
    e.submit(jobs);

    // hold AWREADY once the first C burst is offered
    while (!e.axi.awvalid) @(posedge e.sys.clk);
    e.memory.hold_awready = 1;
    w_beats_early = 0;
    aw_during_hold = 0;
    aw_waited = 0;
    repeat (3000) begin
      @(posedge e.sys.clk);
      if (e.axi.awvalid && e.axi.awready) aw_during_hold++;
      if (e.axi.wvalid && e.axi.wready) w_beats_early++;
      if (e.axi.awvalid) aw_waited = 1;
    end
    e.memory.hold_awready = 0;
    if (aw_during_hold > 1)
      tb_error($sformatf("%0d write addresses accepted while AWREADY was low", aw_during_hold));
    if (!aw_waited) tb_error("no write address waited on AWREADY");
    if (e.memory.outstanding() == 0) tb_error("nothing outstanding at the end of the AWREADY hold");
    tb_info($sformatf("W beats taken during the AWREADY hold: %0d", w_beats_early));
    e.wait_done();
    if (e.memory.peak_writes != 8)
      tb_error($sformatf("peak %0d write bursts in flight, expected 8", e.memory.peak_writes));
  endtask

  // C input of 2 KiB rows read slowly, so the C-input ring is the limit
  task c_input_ring_full();
    job jobs[$];
    int unsigned peak;
    e.setup_ring(3);
    jobs.push_back(make(32, 512, 64, OUT_FP32, 1));
    jobs.push_back(make(64, 512, 32, OUT_INT32, 1));
    jobs.push_back(make(40, 200, 33, OUT_BF16, 1));
    foreach (jobs[i])
      e.memory.add_slow(jobs[i].c_base, jobs[i].c_address(jobs[i].m - 1, jobs[i].n - 1
                        ) + jobs[i].out_bytes(), 400);
    e.submit(jobs);
    e.wait_done();
    foreach (jobs[i]) begin
      peak = peak_read_beats(jobs[i].c_base,
                             jobs[i].c_address(jobs[i].m - 1, jobs[i].n - 1) + jobs[i].out_bytes());
      tb_info($sformatf("job %0d: peak %0d C-input beats in flight", jobs[i].number, peak));
      if (peak > 256)
        tb_error($sformatf(
                 "job %0d had %0d C-input beats in flight, more than the 256-beat ring",
                 jobs[i].number,
                 peak
                 ));
      if (i < 2 && peak < 128)
        tb_error($sformatf(
                 "job %0d had at most %0d C-input beats in flight with 400-cycle C reads",
                 jobs[i].number,
                 peak
                 ));
    end
  endtask

  // a long job under 600-cycle reads fills all 64 read contexts while
  // four descriptors wait behind it
  task read_contexts_full();
    job jobs[$];
    int unsigned full_cycles;
    int scanned;
    bit fetched[int unsigned];
    longint first_record;
    e.setup_ring(4);
    jobs.push_back(make(256, 256, 256));
    for (int i = 0; i < 8; i++) jobs.push_back(make(32 + 8 * i, 32, 32 + 16 * i));
    e.submit(jobs);

    full_cycles = 0;
    first_record = -1;
    scanned = 0;
    while (first_record < 0) begin
      int unsigned total;
      @(posedge e.sys.clk);
      total = 0;
      for (int id = 0; id < 16; id++) total += e.memory.read_queue[id].size();
      if (total == 64) full_cycles++;
      for (; scanned < e.memory.write_log.size(); scanned++)
      if (e.memory.write_log[scanned].addr >= e.comp_base &&
          e.memory.write_log[scanned].addr < e.comp_base + 32 * e.ring_entries)
        first_record = e.memory.write_log[scanned].accept_cycle;
      if (e.sys.cycle - e.doorbell_cycle > 1_000_000) begin
        tb_error("no record within 1,000,000 cycles");
        break;
      end
    end
    foreach (e.memory.read_log[i]) begin
      longint unsigned addr;
      addr = e.memory.read_log[i].addr;
      if (e.memory.read_log[i].accept_cycle > first_record) continue;
      if (addr >= e.ring_base && addr < e.ring_base + 64 * e.ring_entries)
        fetched[int'((addr-e.ring_base)/64)] = 1;
    end
    tb_info($sformatf(
            "%0d cycles with 64 reads in flight, %0d descriptors read before the first record",
            full_cycles,
            fetched.size()
            ));
    if (e.memory.peak_reads != 64)
      tb_error($sformatf("peak %0d read bursts in flight, expected 64", e.memory.peak_reads));
    if (full_cycles == 0) tb_error("never 4 reads in flight on every one of the 16 IDs");
    if (fetched.size() < 5)
      tb_error($sformatf(
               "%0d descriptors read before the first record, expected the running job and four",
               fetched.size()
               ));
    if (fetched.size() > 8)
      tb_error($sformatf(
               "%0d descriptors read before the first record, at most 8 allowed", fetched.size()));
    e.wait_done(3_000_000);
  endtask

  virtual task body();
    case (kind)
      0: write_buffer_full();
      1: c_input_ring_full();
      default: read_contexts_full();
    endcase
  endtask
endclass
