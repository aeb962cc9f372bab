class axi_memory;
  virtual bmx_axi_if vif;
  virtual bmx_axil_if sys;
  mem_image image;

  // every byte the engine wrote, and how often
  int unsigned write_count[longint unsigned];
  int unsigned read_count[longint unsigned];
  bit count_reads = 1;

  // timing and backpressure
  int read_latency = 20;
  int write_latency = 10;
  int write_jitter = 0;
  bit ready_in_reset = 0;
  int read_jitter = 4;
  int arready_stall_percent = 0;
  int awready_stall_percent = 0;
  int wready_stall_percent = 0;
  int rvalid_stall_percent = 0;
  int bvalid_stall_percent = 0;
  bit reorder = 1;
  bit interleave = 1;
  bit check_wvalid_gaps = 1;
  bit hold_awready = 0;

  // read bursts in flight that the engine may hold, per ID and in all
  int max_reads_per_id = 4;
  int max_reads = 64;

  // error injection
  typedef struct {
    longint unsigned low;
    longint unsigned high;
    bit is_write;
    bit [1:0] resp;
  } error_range_t;
  error_range_t error_ranges[$];
  int unsigned  error_hits;

  // extra write response delay by address, taken once per range
  typedef struct {
    longint unsigned low;
    longint unsigned high;
    bit is_write;
    int cycles;
    bit used;
  } delay_range_t;
  delay_range_t delay_ranges[$];

  // reactive release: once armed, the first error response that is due is
  // held back and released at a set offset from a write channel transfer
  // that the model itself grants by holding AWREADY or WREADY low
  typedef enum bit [1:0] {
    ANCHOR_NONE,
    ANCHOR_AW,
    ANCHOR_W
  } anchor_e;
  typedef enum bit [2:0] {
    ARMED,
    SKIPPING,
    HOLDING,
    SCHEDULED,
    FINISHED
  } anchor_state_e;
  anchor_e anchor = ANCHOR_NONE;
  anchor_state_e anchor_state;
  int anchor_offset;
  int anchor_skip;
  int anchor_fill;
  int anchor_lead;
  bit anchor_hold_both;
  int anchor_timeout = 50_000;
  int anchor_skipped;
  longint anchor_hold_start;
  longint anchor_offer_cycle;
  longint anchor_grant_cycle;
  longint anchor_release_cycle;
  longint anchor_handshake;
  longint error_handshake;
  int anchor_burst;
  bit anchor_granting;
  bit anchor_granted;
  bit anchor_passing;
  bit anchor_failed;
  bit held_error;
  bit held_read;
  int held_id;
  bit held_released;
  bit held_presented;
  int unsigned held_buffered_beats;

  // extra read latency by address, on every burst that touches the range
  typedef struct {
    longint unsigned low;
    longint unsigned high;
    int cycles;
  } slow_range_t;
  slow_range_t slow_ranges[$];

  // an error on a chosen beat of one read burst, whose later beats are held
  // back. The first burst that starts in the range and is long enough is
  // taken.
  bit beat_error_armed;
  longint unsigned beat_error_low;
  longint unsigned beat_error_high;
  int beat_error_min_beats;
  int beat_error_beat;
  bit [1:0] beat_error_resp;
  int beat_error_hold;
  int beat_error_log = -1;
  longint beat_error_cycle = -1;

  // transaction logs
  typedef struct {
    bit [3:0] id;
    longint unsigned addr;
    int beats;
    longint accept_cycle;
    longint done_cycle;
    bit [1:0] resp;
    longint unsigned first_byte;
  } burst_log_t;
  burst_log_t read_log [$];
  burst_log_t write_log[$];

  // read state
  typedef struct {
    bit [3:0] id;
    longint unsigned addr;
    int beats;
    int sent;
    longint ready_cycle;
    int log_index;
  } read_burst_t;
  read_burst_t read_queue[16][$];
  int reads_outstanding;
  bit beat_presented;
  int presented_id;

  // write state
  typedef struct {
    longint unsigned addr;
    int beats;
    int log_index;
  } write_address_t;
  typedef struct {
    bit [255:0] data;
    bit [31:0]  strobe;
  } write_beat_t;
  typedef struct {
    longint ready_cycle;
    bit [1:0] resp;
    int log_index;
  } write_response_t;
  write_address_t address_queue[$];
  write_beat_t current_beats[$];
  write_beat_t data_bursts[$][$];
  write_response_t response_queue[$];
  int writes_outstanding;
  bit in_write_burst;
  bit response_presented;

  // previous cycle, for stability checks
  bit ar_waiting;
  bit [66:0] ar_payload;
  bit aw_waiting;
  bit [66:0] aw_payload;
  bit w_waiting;
  bit [288:0] w_payload;

  int unsigned peak_reads;
  int unsigned peak_writes;

  // what each address holds, for the error and port cover points
  typedef struct {
    longint unsigned low;
    longint unsigned high;
    access_phase_e   read_phase;
    access_phase_e   write_phase;
  } region_t;
  region_t regions[$];
  memory_coverage coverage;
  bit interleaved_beat;
  bit write_data_first;

  function new(virtual bmx_axi_if vif, virtual bmx_axil_if sys, mem_image image);
    this.vif   = vif;
    this.sys   = sys;
    this.image = image;
    coverage   = new();
  endfunction

  function void add_region(longint unsigned low, longint unsigned bytes, access_phase_e read_phase,
                           access_phase_e write_phase);
    region_t region;
    if (bytes == 0) return;
    region.low = low;
    region.high = low + bytes - 1;
    region.read_phase = read_phase;
    region.write_phase = write_phase;
    regions.push_back(region);
  endfunction

  function access_phase_e phase_of(longint unsigned addr, bit is_write);
    for (int i = regions.size() - 1; i >= 0; i--)
    if (addr >= regions[i].low && addr <= regions[i].high)
      return is_write ? regions[i].write_phase : regions[i].read_phase;
    return PHASE_UNKNOWN;
  endfunction

  function void add_error(longint unsigned low, longint unsigned high, bit is_write,
                          bit [1:0] resp);
    error_range_t range;
    range.low = low;
    range.high = high;
    range.is_write = is_write;
    range.resp = resp;
    error_ranges.push_back(range);
  endfunction

  function void add_delay(longint unsigned low, longint unsigned high, bit is_write, int cycles);
    delay_range_t range;
    range.is_write = is_write;
    range.low = low;
    range.high = high;
    range.cycles = cycles;
    range.used = 0;
    delay_ranges.push_back(range);
  endfunction

  function int extra_delay(longint unsigned low, longint unsigned high, bit is_write);
    foreach (delay_ranges[i]) begin
      if (!delay_ranges[i].used && delay_ranges[i].is_write == is_write && low <= delay_ranges[i].high && high >= delay_ranges[i].low) begin
        delay_ranges[i].used = 1;
        return delay_ranges[i].cycles;
      end
    end
    return 0;
  endfunction

  function void add_slow(longint unsigned low, longint unsigned high, int cycles);
    slow_range_t range;
    range.low = low;
    range.high = high;
    range.cycles = cycles;
    slow_ranges.push_back(range);
  endfunction

  function int slow_delay(longint unsigned low, longint unsigned high);
    foreach (slow_ranges[i])
    if (low <= slow_ranges[i].high && high >= slow_ranges[i].low) return slow_ranges[i].cycles;
    return 0;
  endfunction

  function void clear_errors();
    error_ranges.delete();
  endfunction

  function void arm_beat_error(longint unsigned low, longint unsigned high, int min_beats,
                               int beat, bit [1:0] resp, int hold);
    beat_error_armed = 1;
    beat_error_low = low;
    beat_error_high = high;
    beat_error_min_beats = min_beats;
    beat_error_beat = beat;
    beat_error_resp = resp;
    beat_error_hold = hold;
    beat_error_log = -1;
    beat_error_cycle = -1;
  endfunction

  function void disarm_beat_error();
    beat_error_armed = 0;
  endfunction

  // offset is the release cycle minus the grant cycle; skip data bursts go
  // through before the channel is held. The grant comes fill plus lead
  // cycles after the first held offer, with the lead at least minus the
  // offset, so the release never precedes the fill and moves against the
  // engine's own write stream as the offset changes. With both set, an AW
  // anchor holds WREADY low as well from the offer, so the write buffer
  // fills.
  function void arm_anchor(anchor_e channel, int offset, int skip, int fill, bit both = 0,
                           int lead = 0);
    anchor = channel;
    anchor_hold_both = both;
    anchor_offset = offset;
    anchor_skip = skip;
    anchor_fill = fill;
    anchor_lead = lead > -offset ? lead : -offset;
    anchor_state = ARMED;
    anchor_skipped = 0;
    anchor_offer_cycle = -1;
    anchor_grant_cycle = -1;
    anchor_release_cycle = -1;
    anchor_handshake = -1;
    error_handshake = -1;
    anchor_burst = -1;
    anchor_granting = 0;
    anchor_granted = 0;
    anchor_passing = 0;
    anchor_failed = 0;
    held_error = 0;
    held_read = 0;
    held_id = -1;
    held_released = 0;
    held_presented = 0;
    held_buffered_beats = 0;
  endfunction

  function void disarm_anchor();
    anchor = ANCHOR_NONE;
  endfunction

  function bit holding_errors();
    return anchor != ANCHOR_NONE && !held_released;
  endfunction

  // the response an access would get, without counting it
  function bit [1:0] error_at(longint unsigned low, longint unsigned high, bit is_write);
    foreach (error_ranges[i])
    if (error_ranges[i].is_write == is_write && low <= error_ranges[i].high &&
        high >= error_ranges[i].low)
      return error_ranges[i].resp;
    return 2'b00;
  endfunction

  // beats of issued data bursts whose W has not been sent, a lower bound of
  // the engine's write buffer
  function int unsigned issued_beats_waiting();
    int unsigned beats;
    beats = 0;
    foreach (address_queue[i]) beats += address_queue[i].beats;
    return beats > current_beats.size() ? beats - current_beats.size() : 0;
  endfunction

  function void step_anchor();
    bit offered;
    bit taken;
    bit is_record;
    if (anchor == ANCHOR_NONE) return;
    if (anchor == ANCHOR_AW) begin
      offered = vif.awvalid && !vif.awready;
      taken   = vif.awvalid && vif.awready;
    end else begin
      offered = vif.wvalid && !vif.wready;
      taken   = vif.wvalid && vif.wready;
    end
    // the next beat belongs to the oldest address still waiting for data
    if (anchor == ANCHOR_AW) is_record = phase_of(vif.awaddr, 1) == PHASE_RECORD_WRITE;
    else if (current_beats.size() == 0 && address_queue.size() > 0)
      is_record = phase_of(address_queue[0].addr, 1) == PHASE_RECORD_WRITE;
    else is_record = 0;
    anchor_passing = 0;
    case (anchor_state)
      ARMED:
      if (held_error) begin
        anchor_state = anchor_skip > 0 ? SKIPPING : HOLDING;
        anchor_hold_start = sys.cycle;
      end
      SKIPPING: begin
        if (vif.awvalid && vif.awready && phase_of(vif.awaddr, 1) != PHASE_RECORD_WRITE)
          anchor_skipped++;
        if (anchor_skipped >= anchor_skip) begin
          anchor_state = HOLDING;
          anchor_hold_start = sys.cycle;
        end
      end
      HOLDING: begin
        // a completion record is let through, only data bursts anchor
        if (offered && is_record) anchor_passing = 1;
        else if (offered) begin
          longint start;
          anchor_offer_cycle = sys.cycle;
          start = sys.cycle + 1 + anchor_fill;
          anchor_grant_cycle = start + anchor_lead;
          anchor_release_cycle = anchor_grant_cycle + anchor_offset;
          anchor_state = SCHEDULED;
        end else if (sys.cycle - anchor_hold_start > anchor_timeout) begin
          tb_error($sformatf(
                   "no %s offered within %0d cycles of holding it",
                   anchor == ANCHOR_AW ? "write address" : "write beat",
                   anchor_timeout
                   ));
          anchor_failed = 1;
          held_released = 1;
          anchor_state  = FINISHED;
        end
      end
      SCHEDULED: begin
        if (anchor_granting && taken) begin
          anchor_granting  = 0;
          anchor_handshake = sys.cycle;
        end
        // W bursts follow the AW order, so the granted beat belongs to the
        // burst after every burst whose data has been taken
        if (!anchor_granted && sys.cycle >= anchor_grant_cycle) begin
          anchor_granting = 1;
          anchor_granted = 1;
          // every beat of an offered data address is already buffered
          held_buffered_beats = issued_beats_waiting() +
              (anchor == ANCHOR_AW ? int'(vif.awlen) + 1 : 0);
          anchor_burst = anchor == ANCHOR_AW ? write_log.size() :
              write_log.size() - address_queue.size() + data_bursts.size();
        end
        if (sys.cycle >= anchor_release_cycle) held_released = 1;
        if (anchor_handshake >= 0 && held_released) anchor_state = FINISHED;
      end
      default: ;
    endcase
  endfunction

  // the channel's ready is low from the hold to the grant
  function bit anchor_holds(anchor_e channel);
    // W is held only once the data address waits, so that a completion
    // record let through before it can finish
    if (anchor == ANCHOR_AW && channel == ANCHOR_W && anchor_hold_both)
      return anchor_state == SCHEDULED && !anchor_granted;
    if (anchor != channel || anchor_passing) return 0;
    return anchor_state == HOLDING || (anchor_state == SCHEDULED && !anchor_granted);
  endfunction

  function bit anchor_forces(anchor_e channel);
    if (anchor == ANCHOR_AW && channel == ANCHOR_W && anchor_hold_both) return anchor_granting;
    return anchor == channel && (anchor_granting || anchor_passing);
  endfunction

  function void set_ready_stall(int percent);
    arready_stall_percent = percent;
    awready_stall_percent = percent;
    wready_stall_percent  = percent;
    rvalid_stall_percent  = percent;
    bvalid_stall_percent  = percent;
  endfunction

  function bit [1:0] error_response(longint unsigned low, longint unsigned high, bit is_write);
    foreach (error_ranges[i]) begin
      if (error_ranges[i].is_write == is_write && low <= error_ranges[i].high &&
          high >= error_ranges[i].low) begin
        error_hits++;
        coverage.error_cg.sample(error_ranges[i].resp, is_write, phase_of(low, is_write));
        return error_ranges[i].resp;
      end
    end
    return 2'b00;
  endfunction

  function bit chance(int percent);
    return percent > 0 && $urandom_range(99) < percent;
  endfunction

  // the interconnect side is reset with the engine
  function void reset_state();
    foreach (read_queue[i]) read_queue[i].delete();
    reads_outstanding = 0;
    beat_presented = 0;
    address_queue.delete();
    current_beats.delete();
    data_bursts.delete();
    response_queue.delete();
    writes_outstanding = 0;
    in_write_burst = 0;
    response_presented = 0;
    ar_waiting = 0;
    aw_waiting = 0;
    w_waiting = 0;
  endfunction

  function void check_burst(string channel, bit [3:0] id, bit [47:0] addr, bit [7:0] len,
                            bit [2:0] size, bit [1:0] burst, bit [3:0] cache, bit [2:0] prot);
    if (size != 3'd5) tb_error($sformatf("%s size %0d at %h", channel, size, addr));
    if (burst != 2'b01) tb_error($sformatf("%s burst type %0d at %h", channel, burst, addr));
    if (len > 15) tb_error($sformatf("%s length %0d beats at %h", channel, len + 1, addr));
    if (addr[4:0] != 0) tb_error($sformatf("%s address %h not 32-byte aligned", channel, addr));
    if ({1'b0, addr[11:0]} + (13'(len) + 1) * 32 > 4096)
      tb_error($sformatf("%s burst at %h of %0d beats crosses 4 KiB", channel, addr, len + 1));
    if (cache != 4'b0011) tb_error($sformatf("%s cache %b", channel, cache));
    if (prot != 3'b000) tb_error($sformatf("%s prot %b", channel, prot));
  endfunction

  task run();
    forever begin
      @(posedge vif.clk);
      if (!sys.rst_n) begin
        reset_state();
        vif.arready <= ready_in_reset;
        vif.awready <= ready_in_reset;
        vif.wready  <= ready_in_reset;
        vif.rvalid  <= 0;
        vif.bvalid  <= 0;
        continue;
      end
      sample_read_address();
      sample_read_data();
      sample_write_address();
      sample_write_data();
      sample_write_response();
      match_writes();
      step_anchor();
      drive();
      sample_port();
    end
  endtask

  function void sample_port();
    int unsigned ids_busy;
    bit id_at_limit;
    ids_busy = 0;
    id_at_limit = 0;
    foreach (read_queue[id]) begin
      if (read_queue[id].size() > 0) ids_busy++;
      if (read_queue[id].size() >= max_reads_per_id) id_at_limit = 1;
    end
    coverage.port_cg.sample(reads_outstanding, ids_busy, id_at_limit, writes_outstanding,
                            vif.arvalid && !vif.arready, vif.awvalid && !vif.awready,
                            vif.wvalid && !vif.wready, write_data_first, vif.rvalid && !vif.rready,
                            interleaved_beat);
    write_data_first = 0;
    interleaved_beat = 0;
  endfunction

  function void sample_read_address();
    bit [66:0] payload;
    payload = {vif.arid, vif.araddr, vif.arlen, vif.arsize, vif.arburst};
    if (ar_waiting && (!vif.arvalid || payload != ar_payload))
      tb_error("arvalid dropped or AR payload changed before arready");
    ar_waiting = vif.arvalid && !vif.arready;
    ar_payload = payload;
    if (vif.arvalid && vif.arready) begin
      read_burst_t burst;
      burst_log_t  entry;
      check_burst("AR", vif.arid, vif.araddr, vif.arlen, vif.arsize, vif.arburst, vif.arcache,
                  vif.arprot);
      if (read_queue[vif.arid].size() >= max_reads_per_id)
        tb_error($sformatf(
                 "more than %0d reads outstanding on ID %0d", max_reads_per_id, vif.arid));
      if (reads_outstanding >= max_reads)
        tb_error($sformatf("more than %0d reads outstanding", max_reads));
      entry.id = vif.arid;
      entry.addr = vif.araddr;
      entry.beats = vif.arlen + 1;
      entry.accept_cycle = sys.cycle;
      entry.done_cycle = -1;
      entry.resp = 0;
      entry.first_byte = entry.addr;
      read_log.push_back(entry);
      burst.id = vif.arid;
      burst.addr = vif.araddr;
      burst.beats = vif.arlen + 1;
      burst.sent = 0;
      burst.ready_cycle = sys.cycle + read_latency +
          (read_jitter > 0 ? $urandom_range(read_jitter) : 0) +
          extra_delay(vif.araddr, vif.araddr + 32 * (vif.arlen + 1) - 1, 0) +
          slow_delay(vif.araddr, vif.araddr + 32 * (vif.arlen + 1) - 1);
      if (read_queue[vif.arid].size() > 0 &&
          burst.ready_cycle < read_queue[vif.arid][$].ready_cycle)
        burst.ready_cycle = read_queue[vif.arid][$].ready_cycle;
      burst.log_index = read_log.size() - 1;
      if (beat_error_armed && beat_error_log < 0 && burst.addr >= beat_error_low &&
          burst.addr <= beat_error_high && burst.beats >= beat_error_min_beats &&
          burst.beats > beat_error_beat)
        beat_error_log = burst.log_index;
      read_queue[vif.arid].push_back(burst);
      reads_outstanding++;
      if (reads_outstanding > peak_reads) peak_reads = reads_outstanding;
    end
  endfunction

  function void sample_read_data();
    if (!(beat_presented && vif.rready)) return;
    beat_presented = 0;
    if (held_read && held_presented && presented_id == held_id && error_handshake < 0)
      error_handshake = sys.cycle;
    read_queue[presented_id][0].sent++;
    if (beat_error_armed && read_queue[presented_id][0].log_index == beat_error_log &&
        read_queue[presented_id][0].sent == beat_error_beat + 1) begin
      beat_error_cycle = sys.cycle;
      read_queue[presented_id][0].ready_cycle = sys.cycle + 1 + beat_error_hold;
    end
    if (read_queue[presented_id][0].sent == read_queue[presented_id][0].beats) begin
      read_log[read_queue[presented_id][0].log_index].done_cycle = sys.cycle;
      void'(read_queue[presented_id].pop_front());
      reads_outstanding--;
    end
  endfunction

  function void sample_write_address();
    bit [66:0] payload;
    payload = {vif.awid, vif.awaddr, vif.awlen, vif.awsize, vif.awburst};
    if (aw_waiting && (!vif.awvalid || payload != aw_payload))
      tb_error("awvalid dropped or AW payload changed before awready");
    aw_waiting = vif.awvalid && !vif.awready;
    aw_payload = payload;
    if (vif.awvalid && vif.awready) begin
      write_address_t address;
      burst_log_t entry;
      check_burst("AW", vif.awid, vif.awaddr, vif.awlen, vif.awsize, vif.awburst, vif.awcache,
                  vif.awprot);
      if (vif.awid != 0) tb_error($sformatf("awid %0d, expected 0", vif.awid));
      if (writes_outstanding >= 8) tb_error("more than 8 writes outstanding");
      entry.id = vif.awid;
      entry.addr = vif.awaddr;
      entry.beats = vif.awlen + 1;
      entry.accept_cycle = sys.cycle;
      entry.done_cycle = -1;
      entry.resp = 0;
      entry.first_byte = entry.addr;
      write_log.push_back(entry);
      address.addr = vif.awaddr;
      address.beats = vif.awlen + 1;
      address.log_index = write_log.size() - 1;
      address_queue.push_back(address);
      writes_outstanding++;
      if (writes_outstanding > peak_writes) peak_writes = writes_outstanding;
    end
  endfunction

  function void sample_write_data();
    bit [288:0] payload;
    payload = {vif.wdata, vif.wstrb, vif.wlast};
    if (w_waiting && (!vif.wvalid || payload != w_payload))
      tb_error("wvalid dropped or W payload changed before wready");
    if (check_wvalid_gaps && in_write_burst && !vif.wvalid)
      tb_error("wvalid low inside a write burst");
    w_waiting = vif.wvalid && !vif.wready;
    w_payload = payload;
    if (vif.wvalid && vif.wready) begin
      write_beat_t beat;
      if (address_queue.size() <= data_bursts.size()) write_data_first = 1;
      beat.data   = vif.wdata;
      beat.strobe = vif.wstrb;
      current_beats.push_back(beat);
      in_write_burst = !vif.wlast;
      if (current_beats.size() > 16) tb_error("write burst longer than 16 beats without wlast");
      if (vif.wlast) begin
        data_bursts.push_back(current_beats);
        current_beats.delete();
      end
    end
  endfunction

  function void sample_write_response();
    if (!(response_presented && vif.bready)) return;
    response_presented = 0;
    if (held_error && !held_read && held_presented && error_handshake < 0)
      error_handshake = sys.cycle;
    write_log[response_queue[0].log_index].done_cycle = sys.cycle;
    void'(response_queue.pop_front());
    writes_outstanding--;
  endfunction

  // a burst is written once both its address and its last beat are in
  function void match_writes();
    while (address_queue.size() > 0 && data_bursts.size() > 0) begin
      write_address_t address;
      write_beat_t beats[$];
      write_response_t response;
      longint unsigned low;
      longint unsigned high;
      bit any;
      address = address_queue.pop_front();
      beats   = data_bursts.pop_front();
      if (beats.size() != address.beats)
        tb_error($sformatf(
                 "write at %h has %0d beats, AW says %0d", address.addr, beats.size(), address.beats
                 ));
      any  = 0;
      low  = 0;
      high = 0;
      foreach (beats[b]) begin
        for (int i = 0; i < 32; i++) begin
          if (beats[b].strobe[i]) begin
            longint unsigned byte_addr;
            byte_addr = address.addr + 32 * b + i;
            if (!any) low = byte_addr;
            high = byte_addr;
            any  = 1;
          end
        end
      end
      response.resp = any ? error_response(low, high, 1) : 2'b00;
      foreach (beats[b]) begin
        for (int i = 0; i < 32; i++) begin
          if (beats[b].strobe[i]) begin
            longint unsigned byte_addr;
            byte_addr = address.addr + 32 * b + i;
            if (write_count.exists(byte_addr)) write_count[byte_addr]++;
            else write_count[byte_addr] = 1;
            if (response.resp == 2'b00) image.set(byte_addr, beats[b].data[8*i+:8]);
          end
        end
      end
      response.ready_cycle = sys.cycle + write_latency +
          (write_jitter > 0 ? $urandom_range(write_jitter) : 0) + extra_delay(low, high, 1);
      response.log_index = address.log_index;
      write_log[address.log_index].resp = response.resp;
      write_log[address.log_index].first_byte = low;
      response_queue.push_back(response);
    end
  endfunction

  function int pick_read_id();
    int eligible[$];
    int best;
    for (int id = 0; id < 16; id++) begin
      if (read_queue[id].size() > 0 && read_queue[id][0].ready_cycle <= sys.cycle) begin
        if (holding_errors()) begin
          longint unsigned addr;
          addr = read_queue[id][0].addr + 32 * read_queue[id][0].sent;
          if (error_at(addr, addr + 31, 0) != 0) begin
            if (!held_error) begin
              held_error = 1;
              held_read = 1;
              held_id = id;
            end
            continue;
          end
        end
        eligible.push_back(id);
      end
    end
    if (eligible.size() == 0) return -1;
    // the released beat goes first
    if (held_read && held_released && !held_presented)
      foreach (eligible[i])
      if (eligible[i] == held_id) begin
        held_presented = 1;
        return held_id;
      end
    if (!interleave)
      foreach (read_queue[id])
      if (read_queue[id].size() > 0 && read_queue[id][0].sent > 0 &&
          read_queue[id][0].ready_cycle <= sys.cycle)
        return id;
    if (reorder) return eligible[$urandom_range(eligible.size()-1)];
    best = eligible[0];
    foreach (eligible[i])
    if (read_log[read_queue[eligible[i]][0].log_index].accept_cycle <
        read_log[read_queue[best][0].log_index].accept_cycle)
      best = eligible[i];
    return best;
  endfunction

  function void drive();
    bit aw_ready;
    bit w_ready;
    bit read_released;
    bit response_due;
    bit response_held;
    bit response_released;
    vif.arready <= !chance(arready_stall_percent);
    aw_ready = !hold_awready && !anchor_holds(ANCHOR_AW);
    if (aw_ready && !anchor_forces(ANCHOR_AW)) aw_ready = !chance(awready_stall_percent);
    vif.awready <= aw_ready;
    w_ready = !anchor_holds(ANCHOR_W);
    if (w_ready && !anchor_forces(ANCHOR_W)) w_ready = !chance(wready_stall_percent);
    vif.wready <= w_ready;

    // read data, one beat of any ready ID per cycle
    read_released = held_read && held_released && !held_presented;
    if (!beat_presented && (read_released || !chance(rvalid_stall_percent))) begin
      int id;
      id = pick_read_id();
      if (id >= 0) begin
        read_burst_t burst;
        longint unsigned addr;
        bit [1:0] resp;
        burst = read_queue[id][0];
        addr  = burst.addr + 32 * burst.sent;
        resp  = error_response(addr, addr + 31, 0);
        if (beat_error_armed && burst.log_index == beat_error_log &&
            burst.sent == beat_error_beat) begin
          resp = beat_error_resp;
          error_hits++;
        end
        if (resp != 0) read_log[burst.log_index].resp = resp;
        if (count_reads)
          for (int i = 0; i < 32; i++) begin
            if (read_count.exists(addr + i)) read_count[addr+i]++;
            else read_count[addr+i] = 1;
          end
        vif.rid   <= 4'(id);
        vif.rdata <= image.get_beat(addr);
        vif.rresp <= resp;
        vif.rlast <= burst.sent == burst.beats - 1;
        beat_presented = 1;
        presented_id   = id;
        foreach (read_queue[other])
        if (other != id && read_queue[other].size() > 0 && read_queue[other][0].sent > 0)
          interleaved_beat = 1;
      end
    end
    vif.rvalid <= beat_presented;

    // write responses in order, an error held while armed
    response_due = !response_presented && response_queue.size() > 0 &&
        response_queue[0].ready_cycle <= sys.cycle;
    response_held = response_due && response_queue[0].resp != 0 && holding_errors() &&
        !(held_error && held_read);
    response_released = response_due && held_error && !held_read && !held_presented &&
        response_queue[0].resp != 0;
    if (response_held) held_error = 1;
    else if (response_due && (response_released || !chance(bvalid_stall_percent))) begin
      if (response_released) held_presented = 1;
      vif.bid   <= 0;
      vif.bresp <= response_queue[0].resp;
      response_presented = 1;
    end
    vif.bvalid <= response_presented;
  endfunction

  function int unsigned outstanding();
    return reads_outstanding + writes_outstanding + address_queue.size() + data_bursts.size() +
        current_beats.size();
  endfunction
endclass
