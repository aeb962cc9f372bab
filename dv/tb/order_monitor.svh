class order_monitor;
  virtual bmx_axi_if vif;
  virtual bmx_axil_if sys;

  // completion ring as written through the register port
  bit [31:0] comp_base_lo;
  bit [31:0] comp_base_hi;
  bit [4:0] ring_size;
  int unsigned next_slot;

  // register writes, paired in order and applied on an OKAY response
  typedef struct {
    bit [11:0] addr;
    bit [31:0] data;
    bit [3:0]  strobe;
    longint    cycle;
  } register_write_t;
  bit [11:0] register_addresses[$];
  bit [35:0] register_data[$];
  register_write_t register_writes[$];
  longint last_resume;

  // write bursts in AW order, waiting for their data and their response
  typedef struct {
    longint unsigned addr;
    int beats;
    bit is_record;
    longint accept_cycle;
    int reads_open;
    longint settled;
  } address_t;
  typedef struct {
    int beats;
    bit [255:0] data;
    bit [31:0] strobe;
  } data_burst_t;
  address_t awaiting_data[$];
  address_t awaiting_response[$];
  data_burst_t data_waiting[$];
  data_burst_t data_current;
  int data_open;
  int records_open;
  int reads_open;
  longint last_read_issue;
  longint last_finish;

  // the halt, from an error record or a failed record until the resume
  bit halted;
  bit halt_answered;
  bit halt_resumed;
  bit halt_stops_reads;
  longint halt_start;
  longint resume_after;
  longint unsigned halt_record;
  string halt_cause;

  int unsigned records_seen;
  int unsigned error_records_seen;
  int unsigned violations;

  function new(virtual bmx_axi_if vif, virtual bmx_axil_if sys);
    this.vif = vif;
    this.sys = sys;
    reset_state();
  endfunction

  function void reset_state();
    comp_base_lo = 0;
    comp_base_hi = 0;
    ring_size = 0;
    next_slot = 0;
    register_addresses.delete();
    register_data.delete();
    register_writes.delete();
    last_resume = -1;
    awaiting_data.delete();
    awaiting_response.delete();
    data_waiting.delete();
    data_current.beats = 0;
    data_open = 0;
    records_open = 0;
    reads_open = 0;
    last_read_issue = -1;
    last_finish = -1;
    halted = 0;
  endfunction

  function void violation(string message);
    violations++;
    tb_error($sformatf("write order: %s", message));
  endfunction

  function longint unsigned comp_base();
    return {comp_base_hi[15:0], comp_base_lo[31:5], 5'b0};
  endfunction

  function int unsigned ring_entries();
    if (ring_size == 0) return 1;
    if (ring_size > 16) return 1 << 16;
    return 1 << ring_size;
  endfunction

  function bit is_record(longint unsigned addr);
    return addr >= comp_base() && addr < comp_base() + 32 * longint'(ring_entries());
  endfunction

  task run();
    forever begin
      @(posedge vif.clk);
      if (!sys.rst_n) begin
        reset_state();
        continue;
      end
      sample_registers();
      sample_reads();
      sample_write_address();
      sample_write_data();
      match_data();
      sample_write_response();
      check_resume();
    end
  endtask

  function void sample_registers();
    if (sys.awvalid && sys.awready) register_addresses.push_back(sys.awaddr);
    if (sys.wvalid && sys.wready) register_data.push_back({sys.wstrb, sys.wdata});
    while (register_addresses.size() > 0 && register_data.size() > 0) begin
      register_write_t write;
      bit [35:0] data;
      write.addr = register_addresses.pop_front();
      data = register_data.pop_front();
      write.strobe = data[35:32];
      write.data = data[31:0];
      write.cycle = sys.cycle;
      register_writes.push_back(write);
    end
    if (sys.bvalid && sys.bready && register_writes.size() > 0) begin
      register_write_t write;
      write = register_writes.pop_front();
      if (sys.bresp == 2'b00) apply_register(write);
    end
  endfunction

  function bit [31:0] merge(bit [31:0] old, register_write_t write);
    bit [31:0] value;
    value = old;
    for (int i = 0; i < 4; i++) if (write.strobe[i]) value[8*i+:8] = write.data[8*i+:8];
    return value;
  endfunction

  function void apply_register(register_write_t write);
    case (write.addr)
      REG_CTRL: if (write.strobe[0] && write.data[1]) last_resume = write.cycle;
      REG_RING_BASE_LO, REG_RING_BASE_HI: next_slot = 0;
      REG_RING_SIZE: begin
        if (write.strobe[0]) ring_size = write.data[4:0];
        next_slot = 0;
      end
      REG_COMP_BASE_LO: comp_base_lo = merge(comp_base_lo, write);
      REG_COMP_BASE_HI: comp_base_hi = merge(comp_base_hi, write);
      default: ;
    endcase
  endfunction

  function void sample_reads();
    if (vif.arvalid && vif.arready) begin
      reads_open++;
      last_read_issue = sys.cycle;
      if (halted && halt_stops_reads)
        violation($sformatf(
                  "read at %h issued at cycle %0d while halted by %s at %h (cycle %0d), before the resume",
                  vif.araddr,
                  sys.cycle,
                  halt_cause,
                  halt_record,
                  halt_start
                  ));
    end
    if (vif.rvalid && vif.rready && vif.rlast) begin
      reads_open--;
      last_finish = sys.cycle;
    end
  endfunction

  function void sample_write_address();
    address_t address;
    if (!(vif.awvalid && vif.awready)) return;
    address.addr = vif.awaddr;
    address.beats = vif.awlen + 1;
    address.is_record = is_record(vif.awaddr);
    address.accept_cycle = sys.cycle;
    address.reads_open = reads_open;
    address.settled = last_finish;

    if (halted)
      violation($sformatf(
                "write at %h issued at cycle %0d while halted by %s at %h (cycle %0d), before the resume",
                vif.awaddr,
                sys.cycle,
                halt_cause,
                halt_record,
                halt_start
                ));

    if (address.is_record) begin
      longint unsigned expected;
      if (data_open != 0)
        violation($sformatf(
                  "record at %h issued at cycle %0d while %0d data bursts wait for their response",
                  vif.awaddr,
                  sys.cycle,
                  data_open
                  ));
      expected = comp_base() + 32 * longint'(next_slot);
      if (vif.awaddr != expected)
        violation($sformatf(
                  "record at %h issued at cycle %0d, the next slot in ring order is %h",
                  vif.awaddr,
                  sys.cycle,
                  expected
                  ));
      next_slot = (int'((vif.awaddr - comp_base()) / 32) + 1) % ring_entries();
      records_open++;
      records_seen++;
    end else begin
      if (records_open != 0)
        violation($sformatf(
                  "data write at %h issued at cycle %0d while a completion record waits for its response",
                  vif.awaddr,
                  sys.cycle
                  ));
      data_open++;
    end
    awaiting_data.push_back(address);
    awaiting_response.push_back(address);
  endfunction

  function void sample_write_data();
    if (!(vif.wvalid && vif.wready)) return;
    if (data_current.beats == 0) begin
      data_current.data   = vif.wdata;
      data_current.strobe = vif.wstrb;
    end
    data_current.beats++;
    if (vif.wlast) begin
      data_waiting.push_back(data_current);
      data_current.beats = 0;
    end
  endfunction

  // W bursts follow the AW order, so each record meets its own beat here
  function void match_data();
    while (awaiting_data.size() > 0 && data_waiting.size() > 0) begin
      address_t address;
      data_burst_t burst;
      address = awaiting_data.pop_front();
      burst   = data_waiting.pop_front();
      if (address.is_record) check_record(address, burst);
    end
  endfunction

  function void check_record(address_t address, data_burst_t burst);
    bit [7:0] code;
    if (address.beats != 1 || burst.beats != 1 || burst.strobe != '1 || burst.data[31] != 1'b1) begin
      violation($sformatf(
                "record at %h has %0d beats (AW %0d), strobes %h, valid bit %b",
                address.addr,
                burst.beats,
                address.beats,
                burst.strobe,
                burst.data[31]
                ));
      return;
    end
    code = burst.data[23:16];
    if (code == 0) return;

    // an error record: the halt was set once every read had returned, and
    // nothing is written after it until the resume
    error_records_seen++;
    if (address.reads_open != 0)
      violation($sformatf(
                "error record at %h (code %h) issued at cycle %0d with %0d reads outstanding",
                address.addr,
                code,
                address.accept_cycle,
                address.reads_open
                ));
    foreach (awaiting_data[i])
    violation($sformatf(
              "write at %h issued at cycle %0d after the error record at %h (cycle %0d)",
              awaiting_data[i].addr,
              awaiting_data[i].accept_cycle,
              address.addr,
              address.accept_cycle
              ));
    if (last_read_issue > address.accept_cycle)
      violation($sformatf(
                "read issued at cycle %0d after the error record at %h (cycle %0d)",
                last_read_issue,
                address.addr,
                address.accept_cycle
                ));
    halted = 1;
    halt_stops_reads = 1;
    halt_cause = $sformatf("the error record (code %h)", code);
    halt_record = address.addr;
    halt_start = address.accept_cycle;
    halt_answered = 1;
    foreach (awaiting_response[i])
    if (awaiting_response[i].accept_cycle == address.accept_cycle) halt_answered = 0;

    // STATUS.halted may have been set in any cycle after the last transfer
    // that finished before the record, and a resume from then on is kept
    resume_after = address.settled + 1;
    halt_resumed = last_resume >= resume_after;
  endfunction

  function void sample_write_response();
    address_t address;
    if (!(vif.bvalid && vif.bready)) return;
    last_finish = sys.cycle;
    if (awaiting_response.size() == 0) return;
    address = awaiting_response.pop_front();
    if (!address.is_record) begin
      data_open--;
      return;
    end
    records_open--;
    if (halted && address.accept_cycle == halt_start) begin
      halt_answered = 1;
      if (vif.bresp[1]) begin
        // a resume written before the failure is dropped
        halt_cause   = "the failed error record";
        halt_resumed = 0;
        halt_start   = sys.cycle;
        resume_after = sys.cycle;
      end
    end else if (vif.bresp[1]) begin
      // reads of discarded jobs may still be issued until the halt is set
      halted = 1;
      halt_stops_reads = 0;
      halt_cause = "the failed record";
      halt_record = address.addr;
      halt_start = sys.cycle;
      resume_after = sys.cycle;
      halt_answered = 1;
      halt_resumed = 0;
    end
  endfunction

  function void check_resume();
    if (!halted) return;
    if (last_resume >= resume_after) halt_resumed = 1;
    if (halt_answered && halt_resumed) halted = 0;
  endfunction

  function void report();
    tb_info($sformatf(
            "write order: %0d records, %0d error records, %0d violations",
            records_seen,
            error_records_seen,
            violations
            ));
  endfunction
endclass
