// full queues, each reached and shown at the ports
class att_test_full extends att_test_base;
  string kind;

  // read contexts per ID, sampled at the ports
  int unsigned busy[16];
  int unsigned peak_total;
  int unsigned cycles_all_busy;
  bit sampling;

  function new(att_env e, string name, string kind);
    super.new(e, name);
    this.kind = kind;
  endfunction

  virtual function void configure();
    e.memory.read_latency = kind == "reads" ? 1200 : 30;
    e.memory.read_jitter = 4;
    e.memory.write_latency = 40;
    e.memory.write_jitter = 0;
    e.memory.reorder = 1;
    e.memory.interleave = 1;
    e.memory.set_ready_stall(0);
    if (kind == "write_buffer") e.memory.wready_stall_percent = 100;
    watchdog_limit = 1_000_000;
  endfunction

  // rows of two heads interleaved in every token slot, so that every K or
  // V row is a read of its own
  function att_job spread_job(int unsigned length);
    att_job j;
    j = e.builder.create(KV_E4M3, 0, 8, 1, length, 0, length, 0, 0);
    j.heads_in_page = 2;
    j.head_index = 1;
    e.builder.place(j);
    tb_info(j.describe());
    return j;
  endfunction

  task sample_reads();
    int unsigned total;
    while (sampling) begin
      @(posedge e.sys.clk);
      if (!e.sys.rst_n) continue;
      if (e.axi.arvalid && e.axi.arready) busy[e.axi.arid]++;
      if (e.axi.rvalid && e.axi.rready && e.axi.rlast) busy[e.axi.rid]--;
      total = 0;
      foreach (busy[id]) total += busy[id];
      if (total > peak_total) peak_total = total;
      if (total == 128) cycles_all_busy++;
    end
  endtask

  task reads();
    att_job jobs[$];
    sampling = 1;
    fork
      sample_reads();
    join_none
    jobs.push_back(spread_job(16 * 24));
    e.submit(jobs);
    e.wait_done(500_000);
    sampling = 0;
    tb_info($sformatf(
            "read bursts in flight: peak %0d, %0d cycles with all 16 IDs at 8",
            peak_total,
            cycles_all_busy
            ));
    if (peak_total != 128 || cycles_all_busy == 0)
      tb_error("the engine never had 128 read bursts in flight");
  endtask

  // which ring and block a read burst belongs to, or -1
  function int block_of(att_job j, longint unsigned addr, output bit is_v);
    for (int unsigned t = 0; t < j.length; t++)
    for (int v = 0; v < 2; v++)
    if (att_ref_model::kv_row_address(j, e.image, v, t) == addr) begin
      is_v = v;
      return t / 16;
    end
    is_v = 0;
    return -1;
  endfunction

  // the first row of block 0 of one ring comes back late, on one read ID;
  // every block the walker may hold is issued, and then nothing until that
  // row arrives
  task ring(bit late_v);
    att_job jobs[$];
    att_job j;
    longint release_cycle;
    longint last_before;
    int first_after;
    int blocks_issued[2];
    int after_block;
    bit after_v;
    int unsigned outstanding;
    longint unsigned late_row;
    longint middle;
    j = spread_job(16 * 20);
    late_row = att_ref_model::kv_row_address(j, e.image, late_v, 0);
    e.memory.add_slow(late_row, late_row + j.row_bytes() - 1, 4000);
    jobs.push_back(j);
    e.submit(jobs);
    e.wait_done(500_000);

    // the late row's last beat, and the reads on either side of it
    release_cycle = -1;
    foreach (e.memory.read_log[i])
      if (e.memory.read_log[i].addr == late_row) release_cycle = e.memory.read_log[i].done_cycle;
    last_before   = -1;
    first_after   = -1;
    blocks_issued = '{0, 0};
    foreach (e.memory.read_log[i]) begin
      bit is_v;
      int block;
      if (e.memory.read_log[i].accept_cycle < j.submit_cycle) continue;
      block = block_of(j, e.memory.read_log[i].addr, is_v);
      if (e.memory.read_log[i].accept_cycle <= release_cycle) begin
        if (e.memory.read_log[i].accept_cycle > last_before)
          last_before = e.memory.read_log[i].accept_cycle;
        if (block >= blocks_issued[is_v]) blocks_issued[is_v] = block + 1;
      end else if (first_after < 0 && block >= 0) begin
        first_after = i;
        after_block = block;
        after_v = is_v;
      end
    end
    middle = (last_before + release_cycle) / 2;
    outstanding = 0;
    foreach (e.memory.read_log[i])
      if (e.memory.read_log[i].accept_cycle <= middle && e.memory.read_log[i].done_cycle > middle)
        outstanding++;
    tb_info($sformatf(
            "%s row 0 back at %0d; K blocks 0 to %0d and V blocks 0 to %0d issued before it, the last at %0d, %0d bursts out at %0d; the next read is %s block %0d",
            late_v ? "V" : "K",
            release_cycle,
            blocks_issued[0] - 1,
            blocks_issued[1] - 1,
            last_before,
            outstanding,
            middle,
            after_v ? "V" : "K",
            after_block
            ));
    if (release_cycle - last_before < 2000)
      tb_error("the walker did not stop while row 0 was late");
    if (outstanding > 8) tb_error("the walker stopped with more than the late row's ID out");
    if (first_after < 0) tb_error("no read after the late row");
    if (late_v ? blocks_issued[1] != 8 : blocks_issued[0] != 8)
      tb_error($sformatf(
               "%s ring stopped at %0d blocks, it holds 8",
               late_v ? "V" : "K",
               late_v ? blocks_issued[1] : blocks_issued[0]
               ));
    if (after_v != late_v || after_block != 8)
      tb_error("the first read after the late row is not the next block of the full ring");
  endtask

  // W held from the start: data addresses go out only for bursts already
  // inside the engine, so the issued beats stop at the buffer's size
  task write_buffer();
    att_job jobs[$];
    att_job j;
    int seen;
    longint changed;
    int unsigned beats;
    j = e.builder.create(KV_BF16, 0, 16, 1, 40, 0, 40, 2, 0);
    e.builder.place(j);
    tb_info(j.describe());
    jobs.push_back(j);
    e.submit(jobs);
    seen = 0;
    changed = e.sys.cycle;
    while (seen == 0 || e.sys.cycle - changed < 3000) begin
      @(posedge e.sys.clk);
      if (e.memory.write_log.size() != seen) begin
        seen = e.memory.write_log.size();
        changed = e.sys.cycle;
      end
      if (e.sys.cycle - j.submit_cycle > 200_000) break;
    end
    beats = 0;
    foreach (e.memory.write_log[i]) beats += e.memory.write_log[i].beats;
    tb_info($sformatf(
            "W held: %0d write bursts of %0d beats in all issued, none for %0d cycles, wvalid %b, %0d O beats in the job",
            seen,
            beats,
            e.sys.cycle - changed,
            e.axi.wvalid,
            j.rows() * j.o_row_bytes() / 32
            ));
    if (seen == 0 || seen >= 8) tb_error("the write buffer was not the limit while W was held");
    if (!e.axi.wvalid) tb_error("no write beat waiting while W was held");
    e.memory.wready_stall_percent = 0;
    e.wait_done(500_000);
  endtask

  virtual task body();
    e.setup_ring(3);
    case (kind)
      "reads": reads();
      "k_ring": ring(0);
      "v_ring": ring(1);
      "write_buffer": write_buffer();
      default: tb_error($sformatf("unknown case %s", kind));
    endcase
  endtask
endclass
