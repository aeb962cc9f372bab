package bmx_axi_tb_pkg;

  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] EXOKAY = 2'b01;
  localparam logic [1:0] SLVERR = 2'b10;
  localparam logic [1:0] DECERR = 2'b11;
  localparam int DEST_DESC = 0;

  function automatic bit is_error(logic [1:0] resp);
    return resp == SLVERR || resp == DECERR;
  endfunction

  class tb_rng;
    longint unsigned state;

    function new(longint unsigned seed);
      state = seed * 64'h9E37_79B9_7F4A_7C15 + 64'h2545_F491_4F6C_DD1D;
      if (state == 0) state = 1;
    endfunction

    function longint unsigned next64();
      state ^= state << 13;
      state ^= state >> 7;
      state ^= state << 17;
      return state;
    endfunction

    // inclusive range
    function int range(int low, int high);
      longint unsigned span;
      span = longint'(high - low) + 1;
      return low + int'(next64() % span);
    endfunction

    function bit chance(int percent);
      return range(0, 99) < percent;
    endfunction

    function logic [255:0] word256();
      logic [255:0] w;
      for (int i = 0; i < 4; i++) w[i*64+:64] = next64();
      return w;
    endfunction
  endclass

  // knobs of one run
  class tb_cfg;
    longint unsigned seed = 1;
    int read_lat_min = 1;
    int read_lat_max = 300;
    int r_gap_pct = 10;
    int ar_stall_pct = 10;
    int ar_pause_permille = 0;
    int ar_pause_min = 50;
    int ar_pause_max = 300;
    int read_err_permille = 0;
    int aw_stall_pct = 10;
    int w_stall_pct = 10;
    int b_lat_min = 1;
    int b_lat_max = 100;
    int b_err_pct = 0;
    int rq_pct = 60;
    int dq_pct = 10;
    int large_pct = 15;
    int pitch_pct = 30;
    int page_end_pct = 30;
    int fixed_bytes = 0;
    int reads = 0;
    int host_reads = 0;
    int bursts = 0;
    int records = 0;
    int rec_pct = 5;
    int wq_pct = 50;
    int drop_pct = 5;
    int late_pct = 40;
    bit offer_in_reset = 0;
  endclass

  // memory contents are a hash of the address
  function automatic logic [7:0] mem_byte(longint unsigned addr);
    longint unsigned x;
    x = (addr + 64'h1234_5678) * 64'h9E37_79B9_7F4A_7C15;
    return x[47:40] ^ x[23:16] ^ x[62:55];
  endfunction

  function automatic logic [255:0] mem_beat(longint unsigned addr);
    logic [255:0] beat;
    for (int i = 0; i < 32; i++) beat[i*8+:8] = mem_byte(addr + longint'(i));
    return beat;
  endfunction

  // read response of a beat, fixed per address so the scoreboard can predict it
  function automatic logic [1:0] beat_resp(longint unsigned addr, int err_permille);
    longint unsigned x;
    int h;
    x = (addr ^ 64'h0000_5555_AAAA_0000) * 64'hD6E8_FEB8_6659_FD93;
    h = int'(x[53:40] % 1000);
    if (h < err_permille / 2) return SLVERR;
    if (h < err_permille) return DECERR;
    if (h >= 990) return EXOKAY;
    return OKAY;
  endfunction

  class axi_mem_model;
    virtual bmx_axi_unit_if vif;
    tb_cfg cfg;
    tb_rng rng;
    longint cycle;

    typedef struct {
      longint unsigned addr;
      int beats;
      int sent;
      longint ready;
    } rd_burst_t;

    typedef struct {
      longint unsigned addr;
      int beats;
    } wr_burst_t;

    typedef struct {
      longint due;
      logic [`BMX_RESP_W-1:0] resp;
      longint unsigned addr;
    } b_entry_t;

    rd_burst_t rd_q[16][$];
    int r_id;
    int ar_pause;
    longint r_beats;
    longint ar_count;
    longint first_ar;
    longint window_start;
    longint window_end;
    longint window_beats;
    longint window_from;
    longint window_to;

    wr_burst_t aw_q[$];
    logic [255:0] w_data[$];
    logic [31:0] w_strb[$];
    int w_complete;
    b_entry_t b_q[$];
    longint last_b_due;
    b_entry_t b_log[$];
    logic [7:0] wmem[longint unsigned];
    int errors;

    function new(virtual bmx_axi_unit_if vif, tb_cfg cfg);
      this.vif = vif;
      this.cfg = cfg;
      rng = new(cfg.seed * 3 + 11);
      window_from = -1;
      window_to = -1;
      clear();
    endfunction

    function void clear();
      foreach (rd_q[i]) rd_q[i].delete();
      aw_q.delete();
      w_data.delete();
      w_strb.delete();
      w_complete = 0;
      b_q.delete();
      b_log.delete();
      last_b_due = 0;
      r_beats = 0;
      ar_count = 0;
    endfunction

    function void drive_idle();
      vif.m_axi_arready <= 1'b0;
      vif.m_axi_rvalid <= 1'b0;
      vif.m_axi_awready <= 1'b0;
      vif.m_axi_wready <= 1'b0;
      vif.m_axi_bvalid <= 1'b0;
      vif.m_axi_bid <= '0;
    endfunction

    task run();
      drive_idle();
      forever begin
        @(posedge vif.clk);
        cycle++;
        if (!vif.rst_n) begin
          clear();
          drive_idle();
        end else begin
          step();
        end
      end
    endtask

    function void step();
      bit r_held;
      bit b_held;
      int eligible[$];

      // address channel
      if (vif.m_axi_arvalid && vif.m_axi_arready) begin
        rd_burst_t burst;
        burst.addr  = vif.m_axi_araddr;
        burst.beats = int'(vif.m_axi_arlen) + 1;
        burst.sent  = 0;
        burst.ready = cycle + rng.range(cfg.read_lat_min, cfg.read_lat_max);
        rd_q[vif.m_axi_arid].push_back(burst);
        if (ar_count == 0) first_ar = cycle;
        ar_count++;
      end

      // read data channel
      r_held = vif.m_axi_rvalid && !vif.m_axi_rready;
      if (vif.m_axi_rvalid && vif.m_axi_rready) begin
        rd_q[r_id][0].sent++;
        if (rd_q[r_id][0].sent == rd_q[r_id][0].beats) void'(rd_q[r_id].pop_front());
        r_beats++;
        if (r_beats == window_from) window_start = cycle;
        if (r_beats == window_to) window_end = cycle;
      end
      // long address pauses let every burst in flight drain
      if (ar_pause > 0) begin
        ar_pause--;
      end else if (rng.range(0, 999) < cfg.ar_pause_permille) begin
        ar_pause = rng.range(cfg.ar_pause_min, cfg.ar_pause_max);
      end
      vif.m_axi_arready <= (ar_pause == 0) && !rng.chance(cfg.ar_stall_pct);
      if (!r_held) begin
        foreach (rd_q[i]) begin
          if (rd_q[i].size() > 0 && rd_q[i][0].ready <= cycle) eligible.push_back(i);
        end
        if (eligible.size() > 0 && !rng.chance(cfg.r_gap_pct)) begin
          longint unsigned beat_addr;
          r_id = eligible[rng.range(0, eligible.size()-1)];
          beat_addr = rd_q[r_id][0].addr + 32 * longint'(rd_q[r_id][0].sent);
          vif.m_axi_rvalid <= 1'b1;
          vif.m_axi_rid <= r_id[3:0];
          vif.m_axi_rdata <= mem_beat(beat_addr);
          vif.m_axi_rresp <= beat_resp(beat_addr, cfg.read_err_permille);
          vif.m_axi_rlast <= (rd_q[r_id][0].sent == rd_q[r_id][0].beats - 1);
        end else begin
          vif.m_axi_rvalid <= 1'b0;
        end
      end

      // write address and data
      if (vif.m_axi_awvalid && vif.m_axi_awready) begin
        wr_burst_t burst;
        burst.addr  = vif.m_axi_awaddr;
        burst.beats = int'(vif.m_axi_awlen) + 1;
        aw_q.push_back(burst);
      end
      if (vif.m_axi_wvalid && vif.m_axi_wready) begin
        w_data.push_back(vif.m_axi_wdata);
        w_strb.push_back(vif.m_axi_wstrb);
        if (vif.m_axi_wlast) w_complete++;
      end
      while (aw_q.size() > 0 && w_complete > 0) begin
        wr_burst_t burst;
        b_entry_t entry;
        int beats;
        burst = aw_q.pop_front();
        beats = 0;
        while (w_data.size() > 0) begin
          logic [255:0] data;
          logic [ 31:0] strb;
          data = w_data.pop_front();
          strb = w_strb.pop_front();
          for (int i = 0; i < 32; i++) begin
            if (strb[i]) wmem[burst.addr+32*beats+i] = data[i*8+:8];
          end
          beats++;
          if (beats == burst.beats) break;
        end
        w_complete--;
        entry.addr = burst.addr;
        entry.due  = cycle + rng.range(cfg.b_lat_min, cfg.b_lat_max);
        if (entry.due <= last_b_due) entry.due = last_b_due + 1;
        last_b_due = entry.due;
        entry.resp = rng.chance(cfg.b_err_pct) ?
            (rng.chance(50) ? SLVERR : DECERR) : (rng.chance(5) ? EXOKAY : OKAY);
        b_q.push_back(entry);
      end
      vif.m_axi_awready <= !rng.chance(cfg.aw_stall_pct);
      vif.m_axi_wready  <= !rng.chance(cfg.w_stall_pct);

      // write response
      b_held = vif.m_axi_bvalid && !vif.m_axi_bready;
      if (vif.m_axi_bvalid && vif.m_axi_bready) begin
        b_log.push_back(b_q.pop_front());
      end
      if (!b_held) begin
        if (b_q.size() > 0 && b_q[0].due <= cycle) begin
          vif.m_axi_bvalid <= 1'b1;
          vif.m_axi_bresp  <= b_q[0].resp;
        end else begin
          vif.m_axi_bvalid <= 1'b0;
        end
      end
    endfunction

    function bit read_quiet();
      foreach (rd_q[i]) if (rd_q[i].size() > 0) return 0;
      return 1;
    endfunction
  endclass

  class rd_req;
    int index;
    bit host;
    longint unsigned addr;
    int bytes;
    int job;
    int dest;
    int dest_addr;
    int pitch;
    int wrap_bank;
    int words;
    int targets[$];
    int received;
    logic [1:0] expect_resp;
    int error_beats;
    bit poisoned;
    bit finished;
  endclass

  // read requests on both ports, checked word by word
  class axi_read_env;
    virtual bmx_axi_unit_if vif;
    tb_cfg cfg;
    tb_rng rng;
    rd_req owner[int];
    rd_req live[$];
    rd_req rq_offer;
    rd_req dq_offer;
    int made;
    int host_made;
    int accepted;
    int finished;
    int dropped;
    int words_checked;
    int errors_seen;
    int doubles;
    int error_reports;
    int reports[int];
    int lost;
    int first_cycle_taken;
    int errors;
    int next_index;
    int dq_passed;

    function new(virtual bmx_axi_unit_if vif, tb_cfg cfg);
      this.vif = vif;
      this.cfg = cfg;
      rng = new(cfg.seed * 5 + 7);
      clear();
    endfunction

    function void clear();
      owner.delete();
      live.delete();
      reports.delete();
      rq_offer = null;
      dq_offer = null;
      dq_passed = 0;
    endfunction

    function int key(int dest, int dest_addr);
      return dest * 4096 + dest_addr;
    endfunction

    // destination of every word, from the cursor rule
    function void place(rd_req r);
      int half;
      int bank;
      int base;
      int col;
      r.targets.delete();
      half = (r.dest_addr >> 11) & 1;
      bank = (r.dest_addr >> 8) & 7;
      base = r.dest_addr & 255;
      col  = 0;
      for (int n = 0; n < r.words; n++) begin
        if (r.pitch == 0) begin
          r.targets.push_back((r.dest_addr + n) & 4095);
        end else begin
          r.targets.push_back(half * 2048 + bank * 256 + ((base + col) & 255));
          col++;
          if (col == r.pitch) begin
            col  = 0;
            bank = (bank + 1) % 8;
            if (bank == r.wrap_bank) base += r.pitch;
          end
        end
      end
    endfunction

    function void predict_resp(rd_req r);
      longint unsigned first;
      int beats;
      r.expect_resp = OKAY;
      r.error_beats = 0;
      first = r.addr & ~64'd31;
      beats = (int'(r.addr & 31) + r.bytes + 31) / 32;
      for (int i = 0; i < beats; i++) begin
        logic [`BMX_RESP_W-1:0] resp;
        resp = beat_resp(first + 32 * longint'(i), cfg.read_err_permille);
        if (is_error(resp)) begin
          if (!is_error(r.expect_resp)) r.expect_resp = resp;
          r.error_beats++;
        end
      end
    endfunction

    function longint unsigned pick_addr();
      longint unsigned page;
      page = (longint'(rng.range(0, 65534)) << 32) + (longint'(rng.range(1, (1 << 20) - 1)) << 12);
      if (rng.chance(cfg.page_end_pct)) return page + 4096 - longint'(rng.range(1, 700));
      return page + longint'(rng.range(0, 4095));
    endfunction

    function rd_req make(bit host);
      rd_req r;
      r = new();
      r.index = next_index++;
      r.host = host;
      r.addr = pick_addr();
      r.pitch = 0;
      r.wrap_bank = 0;
      if (host) begin
        r.job = 0;
        r.dest = DEST_DESC;
        r.bytes = rng.chance(70) ? 64 : rng.range(1, 256);
        r.dest_addr = rng.range(0, 4095);
      end else begin
        r.job  = rng.range(0, 3);
        r.dest = rng.range(1, 6);
        if (cfg.fixed_bytes != 0) begin
          r.bytes = cfg.fixed_bytes;
          r.addr = r.addr & ~64'd31;
          r.dest_addr = rng.range(0, 4095);
        end else if (rng.chance(cfg.pitch_pct)) begin
          int rows;
          int base;
          r.pitch = rng.range(1, 16);
          if (rng.chance(50)) begin
            rows = 1;
            r.bytes = rng.range((r.pitch - 1) * 32 + 1, r.pitch * 32);
          end else begin
            rows = rng.range(1, 4096 / (r.pitch * 32));
            r.bytes = rows * r.pitch * 32;
          end
          r.wrap_bank = rng.range(0, 7);
          base = rng.range(0, 255 - r.pitch * (rows / 8 + 2));
          if (base < 0) base = 0;
          r.dest_addr = rng.range(0, 1) * 2048 + rng.range(0, 7) * 256 + base;
        end else begin
          r.bytes = rng.chance(cfg.large_pct) ? rng.range(1, 4096) : rng.range(1, 300);
          r.dest_addr = rng.range(0, 4095);
        end
      end
      r.words = (r.bytes + 31) / 32;
      place(r);
      foreach (r.targets[n]) begin
        if (owner.exists(key(r.dest, r.targets[n]))) return null;
        for (int m = 0; m < n; m++) if (r.targets[m] == r.targets[n]) return null;
      end
      foreach (r.targets[n]) owner[key(r.dest, r.targets[n])] = r;
      predict_resp(r);
      return r;
    endfunction

    function void release_req(rd_req r);
      foreach (r.targets[n]) owner.delete(key(r.dest, r.targets[n]));
      foreach (live[i]) begin
        if (live[i] == r) begin
          live.delete(i);
          break;
        end
      end
    endfunction

    function void fail(string msg);
      errors++;
      if (errors <= 20) $display("[%0t] read error: %s", $time, msg);
    endfunction

    function void check_word();
      rd_req r;
      int k;
      k = key(int'(vif.rw_dest), int'(vif.rw_addr));
      if (!owner.exists(k)) begin
        fail($sformatf("word to unowned dest %0d addr %03x", vif.rw_dest, vif.rw_addr));
        return;
      end
      r = owner[k];
      if (r.received >= r.words || r.targets[r.received] != int'(vif.rw_addr)) begin
        fail($sformatf(
             "request %0d word %0d out of order at addr %03x", r.index, r.received, vif.rw_addr));
        return;
      end
      if (int'(vif.rw_job) != r.job) fail($sformatf("request %0d job %0d", r.index, vif.rw_job));
      for (int b = 0; b < 32; b++) begin
        int offset;
        offset = 32 * r.received + b;
        if (offset < r.bytes && vif.rw_data[b*8+:8] !== mem_byte(r.addr + longint'(offset))) begin
          fail($sformatf(
               "request %0d word %0d byte %0d: %02x, expected %02x",
               r.index,
               r.received,
               b,
               vif.rw_data[b*8+:8],
               mem_byte(
                   r.addr + longint'(offset)
               )
               ));
          break;
        end
      end
      r.received++;
      words_checked++;
    endfunction

    function void check_done();
      rd_req r;
      int k;
      k = key(int'(vif.rdone_dest), int'(vif.rdone_addr));
      if (!owner.exists(k)) begin
        fail($sformatf("rdone for unowned dest %0d addr %03x", vif.rdone_dest, vif.rdone_addr));
        return;
      end
      r = owner[k];
      if (r.targets[0] != int'(vif.rdone_addr)) fail($sformatf("rdone addr of %0d", r.index));
      if (r.received != r.words) begin
        fail($sformatf("rdone of request %0d after %0d of %0d words", r.index, r.received, r.words
             ));
      end
      if (int'(vif.rdone_job) != r.job) fail($sformatf("rdone job of %0d", r.index));
      if (vif.rdone_resp != r.expect_resp) begin
        fail($sformatf("request %0d resp %0d, expected %0d", r.index, vif.rdone_resp, r.expect_resp
             ));
      end
      if (is_error(r.expect_resp)) errors_seen++;
      // every error beat of a request is reported before its completion
      if (!r.poisoned && r.error_beats > 0) begin
        int k2;
        k2 = key(r.dest, r.job);
        if (!reports.exists(k2) || reports[k2] < r.error_beats) begin
          fail($sformatf("request %0d completed before its error beats were reported", r.index));
        end else begin
          reports[k2] -= r.error_beats;
        end
      end
      r.finished = 1;
      finished++;
      release_req(r);
    endfunction

    // poison marks every open request of the tag, since it may be cut short
    function void mark_poison(logic [3:0] poison);
      foreach (live[i]) begin
        if (!live[i].host && poison[live[i].job]) live[i].poisoned = 1;
      end
      if (rq_offer != null && poison[rq_offer.job]) rq_offer.poisoned = 1;
    endfunction

    // after idle, forget poisoned requests that did not finish
    function void drop_poisoned();
      rd_req keep[$];
      foreach (live[i]) begin
        if (live[i].poisoned) begin
          foreach (live[i].targets[n]) owner.delete(key(live[i].dest, live[i].targets[n]));
          dropped++;
        end else begin
          keep.push_back(live[i]);
        end
      end
      live = keep;
    endfunction

    // an offer made during reset must be taken in the first cycle after it
    task run();
      bit running;
      running = 0;
      vif.rq_valid <= 1'b0;
      vif.dq_valid <= 1'b0;
      forever begin
        @(posedge vif.clk);
        if (!vif.rst_n) begin
          if (running) begin
            foreach (live[i]) if (!live[i].finished) lost++;
          end
          running = 0;
          clear();
          vif.rq_valid <= 1'b0;
          vif.dq_valid <= 1'b0;
          if (cfg.offer_in_reset && made < cfg.reads) begin
            rq_offer = make(0);
            if (rq_offer != null) begin
              made++;
              drive_rq();
            end
          end
          continue;
        end
        if (!running && rq_offer != null) begin
          if (!vif.rq_ready) fail("request offered in reset not taken in the first cycle");
          first_cycle_taken++;
        end
        running = 1;
        step();
      end
    endtask

    function void drive_rq();
      vif.rq_valid <= 1'b1;
      vif.rq_addr <= rq_offer.addr[47:0];
      vif.rq_bytes <= rq_offer.bytes[12:0];
      vif.rq_job <= rq_offer.job[1:0];
      vif.rq_dest <= rq_offer.dest[2:0];
      vif.rq_dest_addr <= rq_offer.dest_addr[11:0];
      vif.rq_pitch <= rq_offer.pitch[4:0];
      vif.rq_wrap_bank <= rq_offer.wrap_bank[2:0];
    endfunction

    // an error beat is reported for a request of its destination and job
    function void check_error();
      bit owed;
      owed = 0;
      error_reports++;
      foreach (live[i]) begin
        if (live[i].dest == int'(vif.rerr_dest) && live[i].job == int'(vif.rerr_job) &&
            (live[i].error_beats > 0 || live[i].poisoned)) begin
          owed = 1;
        end
      end
      if (!owed) fail($sformatf("error beat for dest %0d job %0d", vif.rerr_dest, vif.rerr_job));
      if (!is_error(vif.rerr_resp)) fail("error beat reported with OKAY");
      reports[key(int'(vif.rerr_dest), int'(vif.rerr_job))]++;
    endfunction

    function void step();
      if (vif.rerr_valid) check_error();
      if (vif.rw_valid) check_word();
      if (vif.rdone_valid) check_done();
      if (!vif.m_axi_rready) doubles++;
      // the two ports alternate, so a waiting descriptor read lets one run-queue request by
      if (vif.rq_valid && vif.rq_ready && vif.dq_valid) begin
        dq_passed++;
        if (dq_passed > 1) fail("descriptor read passed over by a second run-queue request");
      end
      if (vif.dq_valid && vif.dq_ready) dq_passed = 0;
      if (vif.rq_valid && vif.rq_ready) begin
        if (vif.poison[rq_offer.job]) rq_offer.poisoned = 1;
        live.push_back(rq_offer);
        accepted++;
        rq_offer = null;
      end
      if (vif.dq_valid && vif.dq_ready) begin
        live.push_back(dq_offer);
        accepted++;
        dq_offer = null;
      end
      mark_poison(vif.poison);

      if (rq_offer == null && made < cfg.reads && rng.chance(cfg.rq_pct)) begin
        rq_offer = make(0);
        if (rq_offer != null) made++;
      end
      if (rq_offer != null) begin
        drive_rq();
      end else begin
        vif.rq_valid <= 1'b0;
      end

      if (dq_offer == null && host_made < cfg.host_reads && rng.chance(cfg.dq_pct)) begin
        dq_offer = make(1);
        if (dq_offer != null) host_made++;
      end
      if (dq_offer != null) begin
        vif.dq_valid <= 1'b1;
        vif.dq_addr <= dq_offer.addr[47:0];
        vif.dq_bytes <= dq_offer.bytes[12:0];
        vif.dq_dest_addr <= dq_offer.dest_addr[11:0];
      end else begin
        vif.dq_valid <= 1'b0;
      end
    endfunction

    function bit done();
      return made == cfg.reads && host_made == cfg.host_reads && rq_offer == null &&
          dq_offer == null && live.size() == 0;
    endfunction
  endclass

  class wr_burst;
    int index;
    int through;
    bit abandoned;
    bit drop;
    bit late;
    bit poisoned;
    bit issued;
    longint unsigned addr;
    int len;
    int job;
    logic [255:0] data[$];
    logic [31:0] strb[$];
  endclass

  // data bursts, completion records and the pending flags
  class axi_write_env;
    virtual bmx_axi_unit_if vif;
    tb_cfg cfg;
    tb_rng rng;
    axi_mem_model mem;
    wr_burst all[$];
    wr_burst hdr_wait[$];
    wr_burst beat_wait[$];
    wr_burst done_wait[$];
    wr_burst by_addr[longint unsigned];
    longint unsigned rec_addrs[$];
    logic [255:0] rec_datas[$];
    longint unsigned rec_wait[$];
    longint unsigned rec_offer_addr;
    bit rec_offer;
    bit rec_lost[longint unsigned];
    bit hdr_offer;
    bit wd_on;
    int beat_index;
    longint unsigned next_addr;
    int made;
    int recs_made;
    int recs_done;
    int wdones;
    int beats_in;
    int beats_needed;
    int pend[4];
    int poison_drops;
    bit aw_held;
    logic [3:0] poison_seen[3];
    int data_aw_since_rec;
    bit rec_open;
    int worst_rec_ahead;
    int first_cycle_taken;
    int errors;

    function new(virtual bmx_axi_unit_if vif, tb_cfg cfg, axi_mem_model mem);
      this.vif = vif;
      this.cfg = cfg;
      this.mem = mem;
      rng = new(cfg.seed * 7 + 3);
      next_addr = 64'h10_0000_0000;
      clear();
    endfunction

    // a reset abandons every burst and record that has not had its response
    function void clear();
      foreach (hdr_wait[i]) hdr_wait[i].abandoned = 1;
      foreach (beat_wait[i]) beat_wait[i].abandoned = 1;
      foreach (done_wait[i]) done_wait[i].abandoned = 1;
      foreach (rec_wait[i]) rec_lost[rec_wait[i]] = 1;
      if (rec_offer) rec_lost[rec_offer_addr] = 1;
      wd_on = 0;
      hdr_wait.delete();
      beat_wait.delete();
      done_wait.delete();
      rec_wait.delete();
      rec_offer = 0;
      hdr_offer = 0;
      beat_index = 0;
      beats_in = 0;
      beats_needed = 0;
      foreach (pend[i]) pend[i] = 0;
      foreach (poison_seen[i]) poison_seen[i] = '0;
      aw_held = 0;
      data_aw_since_rec = 0;
      rec_open = 0;
    endfunction

    function void fail(string msg);
      errors++;
      if (errors <= 20) $display("[%0t] write error: %s", $time, msg);
    endfunction

    function wr_burst make();
      wr_burst b;
      b = new();
      b.index = made;
      b.len = rng.range(0, 15);
      b.job = rng.range(0, 3);
      b.drop = rng.chance(cfg.drop_pct);
      b.late = rng.chance(cfg.late_pct);
      if (((next_addr & 4095) >> 5) + longint'(b.len) >= 128) next_addr = (next_addr | 4095) + 1;
      b.addr = next_addr;
      next_addr += 32 * longint'(b.len + 1) + 32 * longint'(rng.range(0, 2));
      for (int i = 0; i <= b.len; i++) begin
        b.data.push_back(rng.word256());
        b.strb.push_back(rng.chance(60) ? 32'hFFFF_FFFF : rng.next64());
      end
      beats_needed += b.len + 1;
      b.through = beats_needed;
      by_addr[b.addr] = b;
      all.push_back(b);
      return b;
    endfunction

    task run();
      bit running;
      running = 0;
      vif.wq_valid  <= 1'b0;
      vif.wd_valid  <= 1'b0;
      vif.rec_valid <= 1'b0;
      forever begin
        @(posedge vif.clk);
        if (!vif.rst_n) begin
          running = 0;
          clear();
          vif.wq_valid  <= 1'b0;
          vif.wd_valid  <= 1'b0;
          vif.rec_valid <= 1'b0;
          if (cfg.offer_in_reset) begin
            if (recs_made < cfg.records) offer_record();
            if (made < cfg.bursts) offer_burst();
          end
          continue;
        end
        if (!running) begin
          if (rec_offer && !vif.rec_ready) fail("record offered in reset not taken at once");
          if (hdr_offer && !vif.wq_ready) fail("header offered in reset not taken at once");
          if (rec_offer || hdr_offer) first_cycle_taken++;
        end
        running = 1;
        step();
      end
    endtask

    function void offer_burst();
      wr_burst b;
      b = make();
      b.late = 0;
      made++;
      hdr_wait.push_back(b);
      beat_wait.push_back(b);
      hdr_offer = 1;
      drive_header(b);
    endfunction

    function void drive_header(wr_burst b);
      vif.wq_valid <= 1'b1;
      vif.wq_addr  <= b.addr[47:0];
      vif.wq_len   <= b.len[3:0];
      vif.wq_job   <= b.job[1:0];
      vif.wq_drop  <= b.drop;
    endfunction

    function void offer_record();
      rec_offer_addr = 64'h20_0000_0000 + 32 * longint'(recs_made);
      rec_addrs.push_back(rec_offer_addr);
      rec_datas.push_back(rng.word256());
      recs_made++;
      rec_offer = 1;
      vif.rec_valid <= 1'b1;
      vif.rec_addr  <= rec_offer_addr[47:0];
      vif.rec_data  <= rec_datas[$];
    endfunction

    // a burst of a poisoned tag that has no address yet may be cancelled
    function void mark_poison();
      foreach (done_wait[i]) begin
        if (!done_wait[i].issued && vif.poison[done_wait[i].job]) done_wait[i].poisoned = 1;
      end
    endfunction

    function void step();
      // responses in issue order, checked against what the memory sent
      for (int t = 0; t < 4; t++) begin
        if (vif.wdone_valid && int'(vif.wdone_job) == t) pend[t]--;
        if (vif.wr_pending[t] !== (pend[t] != 0)) begin
          fail($sformatf("wr_pending[%0d] is %0b with %0d pending", t, vif.wr_pending[t], pend[t]));
        end
      end
      if (vif.wdone_valid) begin
        wr_burst b;
        logic [1:0] want;
        wdones++;
        // a cancelled burst is answered OKAY in its place, with nothing outstanding
        if (done_wait.size() > 0 && done_wait[0].poisoned && !done_wait[0].issued) begin
          b = done_wait.pop_front();
          poison_drops++;
          if (vif.wdone_resp != OKAY || int'(vif.wdone_job) != b.job) begin
            fail($sformatf("cancel of burst %0d: job %0d resp %0d", b.index, vif.wdone_job,
                           vif.wdone_resp));
          end
        end else if (done_wait.size() == 0 || mem.b_log.size() == 0) begin
          fail("unexpected wdone");
        end else begin
          b = done_wait.pop_front();
          if (mem.b_log[0].addr != b.addr) fail($sformatf("wdone order, burst %0d", b.index));
          want = mem.b_log[0].resp == EXOKAY ? OKAY : mem.b_log[0].resp;
          if (vif.wdone_resp != want || int'(vif.wdone_job) != b.job) begin
            fail($sformatf(
                 "wdone of burst %0d: job %0d resp %0d", b.index, vif.wdone_job, vif.wdone_resp));
          end
          void'(mem.b_log.pop_front());
        end
      end
      if (vif.rec_done_valid) begin
        logic [1:0] want;
        recs_done++;
        if (mem.b_log.size() == 0 || rec_wait.size() == 0) begin
          fail("unexpected rec_done");
        end else begin
          if (mem.b_log[0].addr != rec_wait[0]) fail("rec_done order");
          want = mem.b_log[0].resp == EXOKAY ? OKAY : mem.b_log[0].resp;
          if (vif.rec_done_resp != want) fail("rec_done resp");
          void'(mem.b_log.pop_front());
          void'(rec_wait.pop_front());
        end
      end

      // a burst of a tag poisoned for the last three cycles is not newly presented
      if (vif.m_axi_awvalid && !aw_held && by_addr.exists(vif.m_axi_awaddr)) begin
        wr_burst b;
        b = by_addr[vif.m_axi_awaddr];
        if (poison_seen[0][b.job] && poison_seen[1][b.job] && poison_seen[2][b.job]) begin
          fail($sformatf("burst %0d of poisoned job %0d presented", b.index, b.job));
        end
      end
      aw_held = vif.m_axi_awvalid && !vif.m_axi_awready;
      poison_seen[2] = poison_seen[1];
      poison_seen[1] = poison_seen[0];
      poison_seen[0] = vif.poison;

      // an address goes out only once its beats are inside, and records pass held bursts
      if (vif.m_axi_awvalid && vif.m_axi_awready) begin
        longint unsigned a;
        a = vif.m_axi_awaddr;
        if (by_addr.exists(a)) begin
          wr_burst b;
          b = by_addr[a];
          if (b.drop) fail($sformatf("dropped burst %0d issued", b.index));
          b.issued = 1;
          if (beats_in < b.through) fail($sformatf("burst %0d issued early", b.index));
          if (rec_open) data_aw_since_rec++;
        end else if (rec_open) begin
          if (data_aw_since_rec > worst_rec_ahead) worst_rec_ahead = data_aw_since_rec;
          if (data_aw_since_rec > 1) fail("record waited behind held bursts");
          rec_open = 0;
        end
      end

      if (vif.wq_valid && vif.wq_ready) begin
        wr_burst b;
        b = hdr_wait.pop_front();
        if (!b.drop) begin
          pend[b.job]++;
          done_wait.push_back(b);
        end
        hdr_offer = 0;
      end
      mark_poison();
      if (vif.wd_valid && vif.wd_ready) begin
        beats_in++;
        beat_index++;
        wd_on = 0;
        if (beat_index == beat_wait[0].len + 1) begin
          void'(beat_wait.pop_front());
          beat_index = 0;
        end
      end
      if (vif.rec_valid && vif.rec_ready) begin
        rec_wait.push_back(rec_offer_addr);
        rec_offer = 0;
        rec_open = 1;
        data_aw_since_rec = 0;
      end

      // new bursts: beats stream in order, each header is offered either at
      // once or after the last beat of its burst, and beats may pause
      if (made < cfg.bursts && hdr_wait.size() < 6 && rng.chance(cfg.wq_pct)) begin
        wr_burst b;
        b = make();
        made++;
        hdr_wait.push_back(b);
        beat_wait.push_back(b);
      end
      if (!hdr_offer && hdr_wait.size() > 0) begin
        hdr_offer = !hdr_wait[0].late || beats_in >= hdr_wait[0].through;
      end
      if (hdr_offer) begin
        drive_header(hdr_wait[0]);
      end else begin
        vif.wq_valid <= 1'b0;
      end
      if (!wd_on && beat_wait.size() > 0) begin
        wd_on = rng.chance(80);
      end
      if (wd_on) begin
        wr_burst b;
        b = beat_wait[0];
        vif.wd_valid <= 1'b1;
        vif.wd_data  <= b.data[beat_index];
        vif.wd_strb  <= b.strb[beat_index];
      end else begin
        vif.wd_valid <= 1'b0;
      end

      if (!rec_offer && recs_made < cfg.records && rng.chance(cfg.rec_pct)) offer_record();
      if (rec_offer) begin
        vif.rec_valid <= 1'b1;
        vif.rec_addr  <= rec_offer_addr[47:0];
        vif.rec_data  <= rec_datas[$];
      end else begin
        vif.rec_valid <= 1'b0;
      end
    endfunction

    function bit done();
      return made == cfg.bursts && recs_made == cfg.records && hdr_wait.size() == 0 &&
          beat_wait.size() == 0 && done_wait.size() == 0 && rec_wait.size() == 0 && !rec_offer;
    endfunction

    // final memory image against every burst and record
    function void check_image();
      int bad;
      bad = 0;
      foreach (all[i]) begin
        wr_burst b;
        b = all[i];
        if (b.abandoned) continue;
        for (int beat = 0; beat <= b.len; beat++) begin
          for (int k = 0; k < 32; k++) begin
            longint unsigned a;
            a = b.addr + 32 * longint'(beat) + longint'(k);
            if (b.strb[beat][k] && !b.drop && !(b.poisoned && !b.issued)) begin
              if (!mem.wmem.exists(a) || mem.wmem[a] !== b.data[beat][k*8+:8]) bad++;
            end else if (mem.wmem.exists(a)) begin
              bad++;
            end
          end
        end
      end
      foreach (rec_addrs[i]) begin
        if (rec_lost.exists(rec_addrs[i])) continue;
        for (int k = 0; k < 32; k++) begin
          longint unsigned a;
          a = rec_addrs[i] + longint'(k);
          if (!mem.wmem.exists(a) || mem.wmem[a] !== rec_datas[i][k*8+:8]) bad++;
        end
      end
      if (bad != 0) fail($sformatf("%0d bytes of the memory image differ", bad));
    endfunction
  endclass

endpackage
