`include "bmx_defs.vh"

module bmx_axi_tb;
  import bmx_axi_tb_pkg::*;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  bmx_axi_unit_if vif (.clk(clk));

  bmx_axi dut (
      .clk           (clk),
      .rst_n         (vif.rst_n),
      .m_axi_arid    (vif.m_axi_arid),
      .m_axi_araddr  (vif.m_axi_araddr),
      .m_axi_arlen   (vif.m_axi_arlen),
      .m_axi_arsize  (vif.m_axi_arsize),
      .m_axi_arburst (vif.m_axi_arburst),
      .m_axi_arcache (vif.m_axi_arcache),
      .m_axi_arprot  (vif.m_axi_arprot),
      .m_axi_arvalid (vif.m_axi_arvalid),
      .m_axi_arready (vif.m_axi_arready),
      .m_axi_rid     (vif.m_axi_rid),
      .m_axi_rdata   (vif.m_axi_rdata),
      .m_axi_rresp   (vif.m_axi_rresp),
      .m_axi_rlast   (vif.m_axi_rlast),
      .m_axi_rvalid  (vif.m_axi_rvalid),
      .m_axi_rready  (vif.m_axi_rready),
      .m_axi_awid    (vif.m_axi_awid),
      .m_axi_awaddr  (vif.m_axi_awaddr),
      .m_axi_awlen   (vif.m_axi_awlen),
      .m_axi_awsize  (vif.m_axi_awsize),
      .m_axi_awburst (vif.m_axi_awburst),
      .m_axi_awcache (vif.m_axi_awcache),
      .m_axi_awprot  (vif.m_axi_awprot),
      .m_axi_awvalid (vif.m_axi_awvalid),
      .m_axi_awready (vif.m_axi_awready),
      .m_axi_wdata   (vif.m_axi_wdata),
      .m_axi_wstrb   (vif.m_axi_wstrb),
      .m_axi_wlast   (vif.m_axi_wlast),
      .m_axi_wvalid  (vif.m_axi_wvalid),
      .m_axi_wready  (vif.m_axi_wready),
      .m_axi_bid     (vif.m_axi_bid),
      .m_axi_bresp   (vif.m_axi_bresp),
      .m_axi_bvalid  (vif.m_axi_bvalid),
      .m_axi_bready  (vif.m_axi_bready),
      .rq_valid      (vif.rq_valid),
      .rq_ready      (vif.rq_ready),
      .rq_addr       (vif.rq_addr),
      .rq_bytes      (vif.rq_bytes),
      .rq_job        (vif.rq_job),
      .rq_dest       (vif.rq_dest),
      .rq_dest_addr  (vif.rq_dest_addr),
      .rq_pitch      (vif.rq_pitch),
      .rq_wrap_bank  (vif.rq_wrap_bank),
      .dq_valid      (vif.dq_valid),
      .dq_ready      (vif.dq_ready),
      .dq_addr       (vif.dq_addr),
      .dq_bytes      (vif.dq_bytes),
      .dq_dest_addr  (vif.dq_dest_addr),
      .rw_valid      (vif.rw_valid),
      .rw_dest       (vif.rw_dest),
      .rw_addr       (vif.rw_addr),
      .rw_job        (vif.rw_job),
      .rw_data       (vif.rw_data),
      .rdone_valid   (vif.rdone_valid),
      .rdone_dest    (vif.rdone_dest),
      .rdone_addr    (vif.rdone_addr),
      .rdone_job     (vif.rdone_job),
      .rdone_resp    (vif.rdone_resp),
      .rerr_valid    (vif.rerr_valid),
      .rerr_dest     (vif.rerr_dest),
      .rerr_job      (vif.rerr_job),
      .rerr_resp     (vif.rerr_resp),
      .wq_valid      (vif.wq_valid),
      .wq_ready      (vif.wq_ready),
      .wq_addr       (vif.wq_addr),
      .wq_len        (vif.wq_len),
      .wq_job        (vif.wq_job),
      .wq_drop       (vif.wq_drop),
      .wd_valid      (vif.wd_valid),
      .wd_ready      (vif.wd_ready),
      .wd_data       (vif.wd_data),
      .wd_strb       (vif.wd_strb),
      .wr_pending    (vif.wr_pending),
      .wdone_valid   (vif.wdone_valid),
      .wdone_job     (vif.wdone_job),
      .wdone_resp    (vif.wdone_resp),
      .rec_valid     (vif.rec_valid),
      .rec_ready     (vif.rec_ready),
      .rec_addr      (vif.rec_addr),
      .rec_data      (vif.rec_data),
      .rec_done_valid(vif.rec_done_valid),
      .rec_done_resp (vif.rec_done_resp),
      .poison        (vif.poison),
      .axi_idle      (vif.axi_idle)
  );

  tb_cfg cfg;
  axi_mem_model mem;
  axi_read_env reads;
  axi_write_env writes;
  string test;
  longint cycle;
  longint last_progress;
  longint progress_mark;
  int resets;
  int idle_run;
  bit poison_test;
  bit reset_test;
  real perf_min;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic longint progress();
    return longint'(reads.words_checked) + longint'(reads.finished) + longint'(writes.wdones) +
        longint'(writes.recs_done) + mem.r_beats;
  endfunction

  task automatic apply_reset(int cycles);
    vif.rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    vif.rst_n <= 1'b1;
  endtask

  task automatic wait_idle();
    int quiet;
    quiet = 0;
    while (quiet < 20) begin
      @(posedge clk);
      quiet = (vif.axi_idle && mem.read_quiet()) ? quiet + 1 : 0;
    end
  endtask

  // poison one tag now and then, released after the port has drained it
  task automatic poison_pulses();
    repeat (30) begin
      int job;
      repeat (200 + reads.rng.range(0, 1200)) @(posedge clk);
      job = reads.rng.range(0, 3);
      vif.poison[job] <= 1'b1;
      repeat (reads.rng.range(20, 400)) @(posedge clk);
      vif.poison <= '0;
    end
  endtask

  task automatic reset_pulses();
    repeat (3) begin
      repeat (2000 + reads.rng.range(0, 3000)) @(posedge clk);
      apply_reset(reads.rng.range(1, 6));
      resets++;
    end
  endtask

  function automatic void configure();
    cfg = new();
    if (!$value$plusargs("seed=%d", cfg.seed)) cfg.seed = 1;
    if (!$value$plusargs("test=%s", test)) test = "random";
    perf_min = 0.0;
    case (test)
      "random": begin
        cfg.reads = 2500;
        cfg.host_reads = 300;
        cfg.bursts = 600;
        cfg.records = 60;
        cfg.read_err_permille = 20;
        cfg.b_err_pct = 3;
      end
      "poison": begin
        cfg.reads = 2500;
        cfg.host_reads = 300;
        cfg.bursts = 200;
        cfg.records = 20;
        cfg.read_err_permille = 10;
        cfg.large_pct = 80;
        cfg.read_lat_max = 30;
        cfg.ar_stall_pct = 20;
        cfg.ar_pause_permille = 2;
        cfg.ar_pause_min = 500;
        cfg.ar_pause_max = 1500;
        poison_test = 1;
      end
      "reset": begin
        cfg.reads = 3000;
        cfg.host_reads = 300;
        cfg.bursts = 800;
        cfg.records = 80;
        cfg.read_err_permille = 10;
        cfg.b_err_pct = 2;
        cfg.offer_in_reset = 1;
        reset_test = 1;
      end
      "records": begin
        cfg.bursts = 500;
        cfg.records = 120;
        cfg.rec_pct = 8;
        cfg.wq_pct = 90;
        cfg.b_lat_min = 150;
        cfg.b_lat_max = 300;
        cfg.aw_stall_pct = 5;
        cfg.w_stall_pct = 5;
      end
      "perf4", "perf8": begin
        cfg.reads = 3000;
        cfg.fixed_bytes = (test == "perf4") ? 128 : 256;
        cfg.read_lat_min = 200;
        cfg.read_lat_max = 200;
        cfg.r_gap_pct = 0;
        cfg.ar_stall_pct = 0;
        cfg.rq_pct = 100;
        perf_min = 0.95;
      end
      default: begin
        $display("unknown test %s", test);
        $finish;
      end
    endcase
  endfunction

  initial begin
    configure();
    vif.rst_n = 1'b0;
    vif.poison = '0;
    mem = new(vif, cfg);
    reads = new(vif, cfg);
    writes = new(vif, cfg, mem);
    if (perf_min > 0.0) begin
      mem.window_from = cfg.reads * cfg.fixed_bytes / 32 / 10;
      mem.window_to   = cfg.reads * cfg.fixed_bytes / 32 * 9 / 10;
    end
    fork
      mem.run();
      reads.run();
      writes.run();
    join_none
    repeat (3) @(posedge clk);
    vif.rst_n <= 1'b1;

    if (poison_test) begin
      fork
        poison_pulses();
      join_none
    end
    if (reset_test) begin
      fork
        begin
          reset_pulses();
        end
      join_none
    end

    // run until both sides are done, with a watchdog on progress
    last_progress = 0;
    progress_mark = -1;
    while (!(reads.done() && writes.done() && (!reset_test || resets == 3))) begin
      @(posedge clk);
      idle_run = vif.axi_idle ? idle_run + 1 : 0;
      if (poison_test && vif.poison == '0 && idle_run > 3 && reads.live.size() > 0) begin
        reads.drop_poisoned();
      end
      if (progress() != progress_mark) begin
        progress_mark = progress();
        last_progress = cycle;
      end
      if (cycle - last_progress > 30000) begin
        $display("FAIL %s seed %0d: no progress for 30000 cycles at cycle %0d (reads live %0d)",
                 test, cfg.seed, cycle, reads.live.size());
        $finish;
      end
    end
    wait_idle();
    if (poison_test) reads.drop_poisoned();
    writes.check_image();

    $display("%s seed %0d: %0d cycles, %0d requests done (%0d with errors), %0d words, %0d dropped",
             test, cfg.seed, cycle, reads.finished, reads.errors_seen, reads.words_checked,
             reads.dropped);
    $display("%s seed %0d: %0d bursts, %0d records, %0d rready-low cycles, %0d resets", test,
             cfg.seed, writes.wdones, writes.recs_done, reads.doubles, resets);
    $display("%s seed %0d: %0d error beats reported, %0d bursts cancelled by poison", test,
             cfg.seed, reads.error_reports, writes.poison_drops);
    if (reset_test) begin
      $display("%s seed %0d: %0d requests lost to reset, %0d offers taken in the first cycle",
               test, cfg.seed, reads.lost, reads.first_cycle_taken + writes.first_cycle_taken);
      if (reads.first_cycle_taken + writes.first_cycle_taken < resets) begin
        $display("FAIL %s seed %0d: too few first-cycle accesses", test, cfg.seed);
        $finish;
      end
    end
    if (perf_min > 0.0) begin
      real rate;
      rate = real'(mem.window_to - mem.window_from) / real'(mem.window_end - mem.window_start);
      $display("%s seed %0d: %0d read beats, %.3f beats per cycle over beats %0d to %0d", test,
               cfg.seed, mem.r_beats, rate, mem.window_from, mem.window_to);
      if (rate < perf_min) begin
        $display("FAIL %s seed %0d: %.3f beats per cycle is below %.2f", test, cfg.seed, rate,
                 perf_min);
        $finish;
      end
    end
    if (reads.errors + writes.errors != 0) begin
      $display("FAIL %s seed %0d: %0d read and %0d write errors", test, cfg.seed, reads.errors,
               writes.errors);
    end else begin
      $display("PASS %s seed %0d", test, cfg.seed);
    end
    $finish;
  end

endmodule
