`include "bmx_defs.vh"

module tb_racc #(
    parameter int ROWS = `BMX_ROWS
);
  import racc_model_pkg::*;

  localparam int COLS = `BMX_COLS;
  localparam int LAT = `BMX_ARRAY_LAT;
  localparam int SLOTS = `BMX_SLOTS;
  localparam int WIN = 256;
  localparam int WATCHDOG = 1000000;

  bit clk;
  bit rst_n;

  logic [`BMX_JOBS-1:0] poison;
  logic flush;
  logic [ROWS-1:0] row_valid;
  logic [ROWS*`BMX_GSUM_W-1:0] row_sum;
  logic [ROWS-1:0] row_nan;
  logic [ROWS-1:0] row_pinf;
  logic [ROWS-1:0] row_ninf;
  logic grp_valid;
  logic [1:0] grp_job;
  logic [3:0] grp_slot;
  logic grp_first;
  logic grp_last;
  logic [`BMX_GRP_FMT_W-1:0] grp_fmt;
  logic [ROWS*8-1:0] grp_ascale;
  logic [`BMX_SCALE_W-1:0] grp_bscale;
  logic dr_valid;
  logic dr_ready;
  logic [1:0] dr_job;
  logic [3:0] dr_slot0;
  logic [`BMX_BLOCK_W-1:0] dr_bn;
  logic [`BMX_VALID_W-1:0] dr_mv;
  logic dr_done;
  logic ep_valid;
  logic ep_ready;
  logic [1:0] ep_job;
  logic [`BMX_ROW_W-1:0] ep_row;
  logic [`BMX_ACC_AW-1:0] ep_word;
  logic ep_fp;
  logic [255:0] ep_data;
  logic ep_last;
  logic racc_idle;

  // a netlist laid out at reduced size has its row count built in
`ifdef BMX_GATE_NETLIST
  bmx_racc dut (
`else
  bmx_racc #(
      .ROWS(ROWS)
  ) dut (
`endif
      .clk       (clk),
      .rst_n     (rst_n),
      .poison    (poison),
      .flush     (flush),
      .row_valid (row_valid),
      .row_sum   (row_sum),
      .row_nan   (row_nan),
      .row_pinf  (row_pinf),
      .row_ninf  (row_ninf),
      .grp_valid (grp_valid),
      .grp_job   (grp_job),
      .grp_slot  (grp_slot),
      .grp_first (grp_first),
      .grp_last  (grp_last),
      .grp_fmt   (grp_fmt),
      .grp_ascale(grp_ascale),
      .grp_bscale(grp_bscale),
      .dr_valid  (dr_valid),
      .dr_ready  (dr_ready),
      .dr_job    (dr_job),
      .dr_slot0  (dr_slot0),
      .dr_bn     (dr_bn),
      .dr_mv     (dr_mv),
      .dr_done   (dr_done),
      .ep_valid  (ep_valid),
      .ep_ready  (ep_ready),
      .ep_job    (ep_job),
      .ep_row    (ep_row),
      .ep_word   (ep_word),
      .ep_fp     (ep_fp),
      .ep_data   (ep_data),
      .ep_last   (ep_last),
      .racc_idle (racc_idle)
  );

  always #5 clk = !clk;

  // accumulator writes of every row unit
  logic [ROWS-1:0] mon_write;
  logic [5:0] mon_addr[ROWS];
  logic [1:0] mon_job[ROWS];
  logic [255:0] mon_data[ROWS];

`ifdef BMX_GATE_NETLIST
  // a netlist of the whole unit has no registers to watch, so the
  // accumulator is checked through the drain alone
  for (genvar i = 0; i < ROWS; i++) begin : g_mon
    assign mon_write[i] = 1'b0;
    assign mon_addr[i]  = '0;
    assign mon_job[i]   = '0;
    assign mon_data[i]  = '0;
  end
`elsif BMX_GATE_ROW_UNIT
  // a row unit netlist keeps its macro wrapper, whose write port is watched
  for (genvar i = 0; i < ROWS; i++) begin : g_mon
    assign mon_write[i] = dut.g_row[i].u_unit.u_ram.en && dut.g_row[i].u_unit.u_ram.we;
    assign mon_addr[i]  = dut.g_row[i].u_unit.u_ram.addr;
    assign mon_job[i]   = '0;
    assign mon_data[i]  = dut.g_row[i].u_unit.u_ram.wdata;
  end
`else
  for (genvar i = 0; i < ROWS; i++) begin : g_mon
    assign mon_write[i] = dut.g_row[i].u_unit.rmw_write;
    assign mon_addr[i]  = dut.g_row[i].u_unit.write_addr_reg;
    assign mon_job[i]   = dut.g_row[i].u_unit.write_job_reg;
    assign mon_data[i]  = dut.g_row[i].u_unit.collect_reg;
  end
`endif

  typedef struct {
    bit [5:0]   addr;
    bit [255:0] data;
    bit [1:0]   job;
  } write_t;

  typedef struct {
    bit [1:0] job;
    bit [3:0] slot0;
    bit [4:0] bn;
    bit [5:0] mv;
    int       release_cycle;
  } drain_t;

  class drain_expect;
    bit [1:0] job;
    bit [4:0] bn;
    bit [5:0] mv;
    bit fp;
    bit [255:0] words[32][64];
    int received;
  endclass

  // test settings
  string test_name;
  int seed;
  int ready_pct;
  int gap_pct;
  int edge_pct;
  int flag_pct;
  bit wide_scales;
  int blocks;

  // model state
  bit [31:0] acc[ROWS][SLOTS][COLS];
  bit [1:0] slot_fmt[SLOTS];
  bit slot_busy[SLOTS];

  // stimulus schedule
  bit [`BMX_GSUM_W-1:0] sched_sum[WIN][ROWS];
  bit sched_valid[WIN][ROWS];
  bit sched_nan[WIN][ROWS];
  bit sched_pinf[WIN][ROWS];
  bit sched_ninf[WIN][ROWS];
  bit [7:0] sched_bscale[WIN];

  write_t expect_writes[ROWS][$];
  drain_t drain_queue[$];
  drain_expect drain_words[$];
  bit [3:0] done_slot0[$];
  bit [4:0] done_bn[$];
  bit dr_fire;
  bit release_reset;

  int cyc;
  int next_start;
  int errors;
  int writes_checked;
  int words_checked;
  int groups_issued;
  int drains_done;
  int overlap_cycles;

  function automatic int pct(int p);
    return ($urandom_range(99) < p);
  endfunction

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cyc, msg);
  endfunction

  // one cycle: drive at the falling edge, check what the rising edge will take
  task automatic step();
    @(negedge clk);
    cyc++;
    if (release_reset) begin
      rst_n = 1'b1;
      release_reset = 1'b0;
    end
    if (dr_fire) void'(drain_queue.pop_front());
    grp_valid  = 1'b0;
    grp_bscale = sched_bscale[cyc%WIN];
    for (int i = 0; i < ROWS; i++) begin
      row_valid[i] = sched_valid[cyc%WIN][i];
      row_sum[`BMX_GSUM_W*i+:`BMX_GSUM_W] = sched_sum[cyc%WIN][i];
      row_nan[i] = sched_nan[cyc%WIN][i];
      row_pinf[i] = sched_pinf[cyc%WIN][i];
      row_ninf[i] = sched_ninf[cyc%WIN][i];
      sched_valid[cyc%WIN][i] = 1'b0;
    end
    if (drain_queue.size() != 0 && drain_queue[0].release_cycle <= cyc) begin
      dr_valid = 1'b1;
      dr_job   = drain_queue[0].job;
      dr_slot0 = drain_queue[0].slot0;
      dr_bn    = drain_queue[0].bn;
      dr_mv    = drain_queue[0].mv;
    end else begin
      dr_valid = 1'b0;
    end
    ep_ready = pct(ready_pct);
  endtask

  // checks on the settled signals of the current cycle
  task automatic check();
    #1;
    dr_fire = dr_valid && dr_ready;
    for (int i = 0; i < ROWS; i++) begin
      if (mon_write[i]) check_write(i);
    end
    if (ep_valid && ep_ready) check_word();
`ifndef BMX_GATE_NETLIST
    if ((|dut.u_drain.drain_read_reg) && (|mon_write)) overlap_cycles++;
`endif
    if (dr_done) begin
      drains_done++;
      if (done_slot0.size() == 0) begin
        fail("drain done without a command");
      end else begin
        for (int t = 0; t < done_bn[0]; t++) slot_busy[(done_slot0[0]+t)%SLOTS] = 1'b0;
        void'(done_slot0.pop_front());
        void'(done_bn.pop_front());
      end
    end
    if (cyc > WATCHDOG) begin
      $display("ERROR watchdog at cycle %0d", cyc);
      $finish;
    end
  endtask

  task automatic tick();
    step();
    check();
  endtask

  function automatic void check_write(int row);
    write_t expect_write;
    // a poisoned job may have lost any of its writes
    while (expect_writes[row].size() != 0 && poison[expect_writes[row][0].job]) begin
      void'(expect_writes[row].pop_front());
    end
    if (expect_writes[row].size() == 0) begin
      fail($sformatf("row %0d unexpected write to word %0d", row, mon_addr[row]));
      return;
    end
    expect_write = expect_writes[row].pop_front();
    if (mon_addr[row] != expect_write.addr || mon_data[row] !== expect_write.data) begin
      fail($sformatf(
           "row %0d write word %0d data %h, expected word %0d data %h",
           row,
           mon_addr[row],
           mon_data[row],
           expect_write.addr,
           expect_write.data
           ));
    end
    writes_checked++;
  endfunction

  function automatic void check_word();
    drain_expect d;
    int total;
    if (drain_words.size() == 0) begin
      fail("epilogue word without a drain command");
      return;
    end
    d = drain_words[0];
    total = d.mv * d.bn * 4;
    if (ep_row >= d.mv || ep_word >= d.bn * 4) begin
      fail($sformatf("epilogue word row %0d word %0d outside the command", ep_row, ep_word));
      return;
    end
    if (ep_data !== d.words[ep_row][ep_word] || ep_job != d.job || ep_fp != d.fp) begin
      fail($sformatf(
           "row %0d word %0d job %0d fp %0d data %h, expected job %0d fp %0d data %h",
           ep_row,
           ep_word,
           ep_job,
           ep_fp,
           ep_data,
           d.job,
           d.fp,
           d.words[ep_row][ep_word]
           ));
    end
    d.received++;
    words_checked++;
    if (ep_last != (d.received == total)) begin
      fail($sformatf("ep_last %0d on word %0d of %0d", ep_last, d.received, total));
    end
    if (d.received == total) void'(drain_words.pop_front());
  endfunction

  // scales
  function automatic bit [7:0] random_scale(bit [1:0] fmt);
    int r;
    if (fmt == 2'd0) return 8'd127;
    if (!wide_scales && fmt != 2'd3) return 8'd127;
    r = $urandom_range(99);
    if (r < 60) return 8'($urandom_range(135, 119));
    if (r < 85) return 8'($urandom_range(190, 64));
    if (r < 97) begin
      case ($urandom_range(
          5
      ))
        0: return 8'd0;
        1: return 8'd1;
        2: return 8'd2;
        3: return 8'd252;
        4: return 8'd253;
        default: return 8'd254;
      endcase
    end
    return wide_scales ? 8'hFF : 8'd127;
  endfunction

  // a target value related to the current accumulator
  function automatic bit [31:0] directed_target(bit [31:0] current);
    bit [31:0] half_ulp;
    int e;
    e = int'(current[30:23]);
    if (e == 0) e = 1;
    case ($urandom_range(
        7
    ))
      0: return current ^ 32'h8000_0000;
      1: return current;
      2, 3: begin
        // exactly half an ulp, or one and a half, either sign
        half_ulp = (e > 24) ? {1'b0, 8'(e - 24), 23'd0} : ((e >= 2) ? (32'd1 << (e - 2)) : 32'd0);
        if ($urandom_range(1)) half_ulp = fp32_add(half_ulp, fp32_add(half_ulp, half_ulp));
        return half_ulp ^ {$urandom_range(1) ? 1'b1 : 1'b0, 31'd0};
      end
      4: return {$urandom_range(1) ? 1'b1 : 1'b0, 31'h7F7F_FFFF - 31'($urandom_range(3))};
      5: return {$urandom_range(1) ? 1'b1 : 1'b0, 8'd0, 23'($urandom)};
      6: return {$urandom_range(1) ? 1'b1 : 1'b0, 8'($urandom_range(3, 1)), 23'($urandom)};
      default: return $urandom;
    endcase
  endfunction

  function automatic void random_sum(bit [1:0] fmt, bit [7:0] sa, bit [7:0] sb, bit [31:0] current,
                                     output bit [`BMX_GSUM_W-1:0] sum, output bit nan,
                                     output bit pinf, output bit ninf);
    longint magnitude;
    int bits;
    nan  = 1'b0;
    pinf = 1'b0;
    ninf = 1'b0;
    if (fmt == 2'd0) begin
      bits = pct(5) ? 30 : 19;
      magnitude = longint'($urandom) & ((64'd1 << bits) - 1);
      sum = pct(50) ? -`BMX_GSUM_W'(magnitude) : `BMX_GSUM_W'(magnitude);
      return;
    end
    if (pct(edge_pct) && sum_for_value(directed_target(current), fmt, sa, sb, sum)) begin
      return;
    end
    case ($urandom_range(
        9
    ))
      0: magnitude = 0;
      1, 2, 3, 4: begin
        magnitude = longint'($urandom_range(1, 1 << 24)) << $urandom_range(29);
      end
      default: begin
        bits = $urandom_range(53, 1);
        magnitude = {$urandom, $urandom} & ((64'd1 << bits) - 1);
      end
    endcase
    sum = pct(50) ? -`BMX_GSUM_W'(magnitude) : `BMX_GSUM_W'(magnitude);
    if (pct(flag_pct)) begin
      case ($urandom_range(
          3
      ))
        0: nan = 1'b1;
        1: pinf = 1'b1;
        2: ninf = 1'b1;
        default: begin
          pinf = 1'b1;
          ninf = 1'b1;
        end
      endcase
    end
  endfunction

  // one group: model update, expected writes, schedule of sums and scales
  task automatic issue_group(bit [1:0] job, bit [3:0] slot, bit first, bit last, bit [1:0] fmt,
                             int gap);
    bit [7:0] ascale[ROWS];
    bit [7:0] bscale[COLS];
    bit [`BMX_GSUM_W-1:0] sum;
    bit nan, pinf, ninf;
    bit [31:0] value;
    write_t w;
    while (cyc + 1 < next_start) tick();
    step();
    for (int i = 0; i < ROWS; i++) ascale[i] = random_scale(fmt);
    for (int j = 0; j < COLS; j++) bscale[j] = random_scale(fmt);
    slot_fmt[slot] = fmt;
    for (int i = 0; i < ROWS; i++) begin
      for (int j = 0; j < COLS; j++) begin
        random_sum(fmt, ascale[i], bscale[j], first ? 32'd0 : acc[i][slot][j], sum, nan, pinf,
                   ninf);
        value = convert(fmt, sum, nan, pinf, ninf, ascale[i], bscale[j]);
        acc[i][slot][j] = accumulate(fmt, first, acc[i][slot][j], value);
        sched_valid[(cyc+LAT+i+j)%WIN][i] = 1'b1;
        sched_sum[(cyc+LAT+i+j)%WIN][i] = sum;
        sched_nan[(cyc+LAT+i+j)%WIN][i] = nan;
        sched_pinf[(cyc+LAT+i+j)%WIN][i] = pinf;
        sched_ninf[(cyc+LAT+i+j)%WIN][i] = ninf;
      end
      for (int word = 0; word < 4; word++) begin
        w.addr = {slot, 2'(word)};
        w.job  = job;
        for (int e = 0; e < 8; e++) w.data[32*e+:32] = acc[i][slot][8*word+e];
        expect_writes[i].push_back(w);
      end
    end
    for (int j = 0; j < COLS; j++) sched_bscale[(cyc+j)%WIN] = bscale[j];
    grp_valid = 1'b1;
    grp_job   = job;
    grp_slot  = slot;
    grp_first = first;
    grp_last  = last;
    grp_fmt   = fmt;
    for (int i = 0; i < ROWS; i++) grp_ascale[8*i+:8] = ascale[i];
    grp_bscale = bscale[0];
    groups_issued++;
    next_start = cyc + COLS + gap;
    check();
  endtask

  function automatic int free_run(int bn);
    for (int s = 0; s + bn <= SLOTS; s++) begin
      bit ok = 1'b1;
      for (int t = 0; t < bn; t++) if (slot_busy[s+t]) ok = 1'b0;
      if (ok) return s;
    end
    return -1;
  endfunction

  function automatic void queue_drain(bit [1:0] job, int slot0, int bn, int mv, int delay);
    drain_t cmd;
    drain_expect d;
    cmd.job = job;
    cmd.slot0 = 4'(slot0);
    cmd.bn = 5'(bn);
    cmd.mv = 6'(mv);
    cmd.release_cycle = cyc + delay;
    drain_queue.push_back(cmd);
    done_slot0.push_back(4'(slot0));
    done_bn.push_back(5'(bn));
    if (poison[job]) return;
    d = new();
    d.job = job;
    d.bn = 5'(bn);
    d.mv = 6'(mv);
    d.fp = (slot_fmt[slot0] != 2'd0);
    for (int r = 0; r < ROWS; r++) begin
      for (int w = 0; w < bn * 4; w++) begin
        for (int e = 0; e < 8; e++) d.words[r][w][32*e+:32] = acc[r][slot0+w/4][8*(w%4)+e];
      end
    end
    drain_words.push_back(d);
  endfunction

  // one block row: panels of groups over bn tiles, then its drain command
  task automatic run_block(bit [1:0] job, bit [1:0] fmt, int bn, int panels, int mv,
                           bit poison_job = 1'b0);
    int slot0;
    int groups;
    slot0 = free_run(bn);
    while (slot0 < 0) begin
      tick();
      slot0 = free_run(bn);
    end
    for (int t = 0; t < bn; t++) slot_busy[slot0+t] = 1'b1;
    for (int p = 0; p < panels; p++) begin
      groups = $urandom_range(8, 1);
      for (int t = 0; t < bn; t++) begin
        for (int g = 0; g < groups; g++) begin
          issue_group(job, 4'(slot0 + t), p == 0 && g == 0, p == panels - 1 && g == groups - 1, fmt,
                      pct(gap_pct) ? $urandom_range(40) : 0);
        end
      end
    end
    if (poison_job) poison[job] = 1'b1;
    queue_drain(job, slot0, bn, mv, pct(50) ? 0 : $urandom_range(80));
  endtask

  task automatic random_block(int index);
    bit [1:0] fmt;
    int bn;
    fmt = 2'($urandom_range(3));
    bn  = pct(80) ? $urandom_range(4, 1) : $urandom_range(8, 5);
    run_block(2'(index % 4), fmt, bn, $urandom_range(3, 1), pct(70) ? ROWS : $urandom_range(ROWS, 1));
  endtask

  task automatic wait_idle();
    int start = cyc;
    while (!(racc_idle && drain_queue.size() == 0 && done_slot0.size() == 0)) begin
      tick();
      if (cyc - start > 20000) begin
        fail("no return to idle");
        return;
      end
    end
  endtask

  task automatic reset_state();
    for (int s = 0; s < SLOTS; s++) slot_busy[s] = 1'b0;
    for (int i = 0; i < ROWS; i++) begin
      expect_writes[i].delete();
      for (int c = 0; c < WIN; c++) sched_valid[c][i] = 1'b0;
    end
    drain_queue.delete();
    drain_words.delete();
    done_slot0.delete();
    done_bn.delete();
    dr_fire = 1'b0;
    next_start = 0;
  endtask

  task automatic do_reset(int cycles);
    rst_n = 1'b0;
    reset_state();
    repeat (cycles) tick();
    release_reset = 1'b1;
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    ready_pct = 100;
    gap_pct = 0;
    edge_pct = 0;
    flag_pct = 0;
    wide_scales = 1'b0;
    blocks = 24;
    case (test_name)
      "basic": ;
      "random": begin
        ready_pct = 70;
        gap_pct = 30;
        edge_pct = 20;
        flag_pct = 1;
        wide_scales = 1'b1;
        blocks = 30;
      end
      "edges": begin
        ready_pct = 90;
        gap_pct = 10;
        edge_pct = 60;
        flag_pct = 3;
        wide_scales = 1'b1;
        blocks = 24;
      end
      "stall": begin
        ready_pct = 25;
        gap_pct = 50;
        edge_pct = 10;
        blocks = 20;
      end
      "poison", "reset": begin
        ready_pct = 70;
        gap_pct = 20;
        edge_pct = 20;
        blocks = 16;
      end
      default: begin
        $display("ERROR unknown test %s", test_name);
        $finish;
      end
    endcase

    poison = '0;
    flush = 1'b0;
    grp_valid = 1'b0;
    dr_valid = 1'b0;
    ep_ready = 1'b0;
    row_valid = '0;
    reset_state();
    do_reset(4);

    for (int b = 0; b < blocks; b++) begin
      if (test_name == "poison" && b == blocks / 2) begin
        // poison a job with groups in flight, then flush once idle
        wait_idle();
        run_block(2'd1, 2'($urandom_range(3)), 3, 2, ROWS, 1'b1);
        run_block(2'd2, 2'd1, 2, 1, ROWS);
        wait_idle();
        step();
        flush = 1'b1;
        check();
        step();
        flush  = 1'b0;
        poison = '0;
        reset_state();
        check();
      end
      if (test_name == "reset" && b == blocks / 2) begin
        // reset with groups and drains in flight, then a group in the first cycle after it
        random_block(b);
        repeat ($urandom_range(60, 1)) tick();
        do_reset($urandom_range(4, 1));
        next_start = cyc + 1;
      end
      random_block(b);
    end
    wait_idle();

`ifndef BMX_GATE_NETLIST
    for (int i = 0; i < ROWS; i++) begin
      if (expect_writes[i].size() != 0)
        fail($sformatf("row %0d missed %0d writes", i, expect_writes[i].size()));
    end
`endif
    if (drain_words.size() != 0) fail($sformatf("%0d drains not delivered", drain_words.size()));

    $display(
        "%s seed %0d: %0d groups, %0d accumulator writes and %0d drained words checked, %0d drains",
        test_name, seed, groups_issued, writes_checked, words_checked, drains_done);
    $display(
        "%s seed %0d: rounding ties %0d to even and %0d up, %0d inexact, %0d subnormal, %0d overflow, %0d exact cancellations, %0d cycles of drain beside accumulation",
        test_name, seed, ties_even, ties_up, inexact, subnormals, overflows, cancellations,
        overlap_cycles);
    if (errors == 0) $display("PASS %s seed %0d", test_name, seed);
    else $display("FAIL %s seed %0d: %0d errors", test_name, seed, errors);
    $finish;
  end

endmodule
