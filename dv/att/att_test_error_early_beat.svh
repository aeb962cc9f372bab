// a read error on the first beat of a long burst whose other beats come
// late, with a second job queued behind the failing one
class att_test_error_early_beat extends att_test_errors;
  // reaction bound of the Attention engine interface, Errors: cycles from
  // the error beat's handshake to the last new request of a poisoned job
  localparam int ReactionCycles = 5;

  typedef struct {
    longint cycle;
    longint unsigned addr;
    bit is_write;
  } request_t;
  request_t requests[$];
  longint error_cycle;
  bit watching;
  int failures;

  function new(att_env e, string name);
    super.new(e, name, "early_beat");
  endfunction

  // reads take 20 to 250 cycles with every ID interleaved; AR and AW are
  // never stalled, so a request is taken in the cycle it is raised
  virtual function void configure();
    e.memory.read_latency = 20;
    e.memory.read_jitter = 230;
    e.memory.write_latency = $urandom_range(10, 60);
    e.memory.write_jitter = $urandom_range(20);
    e.memory.reorder = 1;
    e.memory.interleave = 1;
    e.memory.arready_stall_percent = 0;
    e.memory.awready_stall_percent = 0;
    e.memory.rvalid_stall_percent = $urandom_range(10);
    e.memory.wready_stall_percent = $urandom_range(10);
    e.memory.bvalid_stall_percent = $urandom_range(10);
    watchdog_limit = 2_000_000;
  endfunction

  // every raised AR or AW valid and every handshake
  task watch_requests();
    bit ar_waiting;
    bit aw_waiting;
    ar_waiting = 0;
    aw_waiting = 0;
    forever begin
      @(posedge e.sys.clk);
      if (!e.sys.rst_n) begin
        ar_waiting = 0;
        aw_waiting = 0;
        continue;
      end
      if (watching) begin
        if (e.axi.arvalid && (!ar_waiting || e.axi.arready))
          requests.push_back('{e.sys.cycle, 64'(e.axi.araddr), 0});
        if (e.axi.awvalid && (!aw_waiting || e.axi.awready))
          requests.push_back('{e.sys.cycle, 64'(e.axi.awaddr), 1});
        if (error_cycle < 0 && e.axi.rvalid && e.axi.rready && e.axi.rresp != 0)
          error_cycle = e.sys.cycle;
      end
      ar_waiting = e.axi.arvalid && !e.axi.arready;
      aw_waiting = e.axi.awvalid && !e.axi.awready;
    end
  endtask

  function att_job shaped_job();
    att_job j;
    j = e.builder.create(KV_BF16, 1'($urandom_range(1)), 2, 1, 256, 0, 256, 1, 1);
    e.builder.place(j);
    tb_info(j.describe());
    return j;
  endfunction

  // every address a job can touch: its Q, O and table, and its own pools
  function void job_ranges(att_job j, ref longint unsigned ranges[$][2]);
    att_kv_cache cache;
    longint unsigned q_end;
    longint unsigned o_end;
    cache = e.builder.sequence_of[j.number].cache;
    q_end = j.q_base + longint'(j.heads - 1) * j.q_head_stride +
        longint'(j.tokens - 1) * j.q_token_stride + 2 * j.dim();
    o_end = j.o_base + longint'(j.heads - 1) * j.o_head_stride +
        longint'(j.tokens - 1) * j.o_token_stride + j.o_row_bytes();
    ranges.delete();
    ranges.push_back('{j.q_base, q_end});
    ranges.push_back('{j.o_base, o_end});
    ranges.push_back('{j.table_base, j.table_base + 4 * longint'(j.last_page() + 1)});
    ranges.push_back('{cache.k_pool, cache.k_pool + longint'(cache.page_limit) * cache.page_stride
                     });
    ranges.push_back('{cache.v_pool, cache.v_pool + longint'(cache.page_limit) * cache.page_stride
                     });
  endfunction

  // no request of either job later than the bound after the error beat
  function void check_reaction(att_job jobs[$], string round_name);
    if (error_cycle < 0) begin
      tb_error($sformatf("%s: no error beat seen at the port", round_name));
      failures++;
      return;
    end
    foreach (jobs[k]) begin
      longint unsigned ranges[$][2];
      longint last;
      int late;
      int earlier;
      string seen;
      job_ranges(jobs[k], ranges);
      last = -1;
      late = 0;
      earlier = 0;
      foreach (requests[i]) begin
        bit owned;
        owned = 0;
        foreach (ranges[r])
        if (requests[i].addr >= ranges[r][0] && requests[i].addr < ranges[r][1]) owned = 1;
        if (!owned) continue;
        if (requests[i].cycle <= error_cycle) begin
          earlier++;
          continue;
        end
        last = requests[i].cycle;
        if (requests[i].cycle - error_cycle > ReactionCycles) begin
          if (late == 0)
            tb_error($sformatf(
                     "%s: job %0d raised %s at %h %0d cycles after the error beat, bound %0d",
                     round_name,
                     jobs[k].number,
                     requests[i].is_write ? "AW" : "AR",
                     requests[i].addr,
                     requests[i].cycle - error_cycle,
                     ReactionCycles
                     ));
          late++;
        end
      end
      if (late > 0) failures++;
      if (last < 0) seen = "no request after it";
      else seen = $sformatf("last request %0d cycles after it", last - error_cycle);
      tb_info($sformatf(
              "REACTION %s: %s job %0d, %0d requests before the error beat at cycle %0d, %s, %0d past the bound of %0d",
              round_name,
              k == 0 ? "failed" : "later",
              jobs[k].number,
              earlier,
              error_cycle,
              seen,
              late,
              ReactionCycles
              ));
    end
  endfunction

  // the failing burst: an 8-beat or longer Q read, or a 16-beat K or V run
  // of the given block
  function bit [7:0] arm(att_job j, string kind, bit [1:0] resp, int hold, int unsigned block);
    longint unsigned low;
    longint unsigned high;
    int min_beats;
    bit [7:0] code;
    if (kind == "q") begin
      low = j.q_base;
      high = j.q_row_address(j.rows() - 1) + 2 * j.dim() - 1;
      min_beats = 8;
      code = 8'h12;
    end else begin
      int unsigned first;
      first = 16 * block;
      low = att_ref_model::kv_row_address(j, e.image, kind == "v", first);
      high = att_ref_model::kv_row_address(j, e.image, kind == "v", first + 15) + j.row_bytes() - 1;
      min_beats = 16;
      code = kind == "k" ? 8'h13 : 8'h14;
    end
    e.memory.add_beat_error(low, high, min_beats, 0, 0, resp, hold);
    tb_info($sformatf(
            "%s on beat 0 of a %s read of job %0d (block %0d) from %h to %h, later beats held %0d cycles, code %h",
            resp == 2'b10 ? "SLVERR" : "DECERR",
            kind,
            j.number,
            kind == "q" ? 0 : block,
            low,
            high,
            hold,
            code
            ));
    return code;
  endfunction

  task early_round(string kind, bit [1:0] resp, int unsigned block = 0);
    att_job jobs[$];
    att_job target;
    bit [7:0] code;
    int unsigned errors_before;
    string round_name;
    round_name = $sformatf("%s %s", kind, resp == 2'b10 ? "SLVERR" : "DECERR");
    target = shaped_job();
    jobs.push_back(target);
    jobs.push_back(shaped_job());
    e.submit(jobs, 0);
    clear_records(jobs);
    code = arm(target, kind, resp, $urandom_range(120, 300), block);
    target.expected_code = code;
    errors_before = e.errors_seen;
    e.memory.error_hits = 0;
    e.board.snapshot();
    requests.delete();
    error_cycle = -1;
    watching = 1;
    e.ring_doorbell();
    e.wait_done(1_000_000, 1);
    if (e.memory.beat_errors[0].handshake < 0)
      tb_error($sformatf("%s: no burst took the error", round_name));
    else begin
      longint held_until;
      held_until = e.memory.read_log[e.memory.beat_errors[0].log_index].done_cycle;
      if (held_until >= 0 && held_until - e.memory.beat_errors[0].handshake <= 100)
        tb_error($sformatf(
                 "%s: the failing burst ended %0d cycles after its error beat",
                 round_name,
                 held_until - e.memory.beat_errors[0].handshake
                 ));
      tb_info($sformatf(
              "%s: error beat at cycle %0d, last beat of its %0d-beat burst at %0d",
              round_name,
              e.memory.beat_errors[0].handshake,
              e.memory.read_log[e.memory.beat_errors[0].log_index].beats,
              held_until
              ));
    end
    check_halted(jobs, target, resp, code, errors_before, 0);
    watching = 0;
    check_reaction(jobs, round_name);

    // resume, the later job again and a fresh batch
    e.memory.beat_errors.delete();
    e.write_reg(REG_CTRL, 32'h3);
    e.wait_done(1_000_000);
    jobs.delete();
    jobs.push_back(plain(33));
    jobs.push_back(plain(17, 1));
    e.submit(jobs);
    e.wait_done(1_000_000);
  endtask

  virtual task body();
    bit v_first;
    v_first = $urandom_range(1);
    e.setup_ring(3);
    fork
      watch_requests();
    join_none
    early_round("q", 2'b10);
    early_round("q", 2'b11);
    // the last block, while the later job may be reading, and one mid-slice
    early_round(v_first ? "v" : "k", 2'b10, 15);
    early_round(v_first ? "k" : "v", 2'b11, $urandom_range(4, 12));
    tb_info($sformatf("%0d of 4 rounds past the reaction bound", failures));
  endtask
endclass
