`include "bmx_att_defs.vh"

module tb_att_softmax;
  import att_unit_pkg::*;

  localparam int P_W = `BMX_ATT_P_W;
  localparam int WATCHDOG = 400000;

  bit clk;
  bit rst_n;

  logic ctx_valid;
  logic [`BMX_ATT_CTX_W-1:0] ctx_ctx;
  logic [`BMX_JOB_W-1:0] ctx_job;
  logic [`BMX_ATT_DESC_W-1:0] ctx_desc;
  logic [`BMX_JOBS-1:0] poison;
  logic flush;
  logic sc_valid;
  logic sc_ready;
  logic [`BMX_ATT_CTX_W-1:0] sc_ctx;
  logic sc_pass;
  logic [`BMX_ATT_BLOCK_W-1:0] sc_pos;
  logic [`BMX_ATT_LANES*`BMX_ACC_W-1:0] sc_score;
  logic [`BMX_ATT_LANES*`BMX_ATT_CLASS_W-1:0] sc_class;
  logic [`BMX_ATT_LANES-1:0] sc_visible;
  logic sc_job_last;
  logic p_valid;
  logic p_ready;
  logic [`BMX_ATT_CTX_W-1:0] p_ctx;
  logic p_pass;
  logic [`BMX_ATT_LANES*`BMX_ATT_BLOCK*P_W-1:0] p_value;
  logic [`BMX_ATT_LANES*P_W-1:0] p_corr;
  logic [`BMX_ATT_LANES-1:0] p_active;
  logic [`BMX_ATT_LANES-1:0] p_first;
  logic [`BMX_ATT_LANES*`BMX_ATT_BLOCK-1:0] p_visible;
  logic [`BMX_ATT_LANES*`BMX_ATT_BLOCK-1:0] p_zero;
  logic p_job_last;
  logic st_valid;
  logic st_ready;
  logic [`BMX_ATT_CTX_W-1:0] st_ctx;
  logic [`BMX_ATT_ROWS*`BMX_ACC_W-1:0] st_m;
  logic [`BMX_ATT_ROWS*`BMX_ACC_W-1:0] st_l;
  logic [`BMX_ATT_ROWS-1:0] st_seen;
  logic [`BMX_ATT_ROWS-1:0] st_nan;
  logic softmax_idle;

  bmx_att_softmax dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .ctx_valid   (ctx_valid),
      .ctx_ctx     (ctx_ctx),
      .ctx_job     (ctx_job),
      .ctx_desc    (ctx_desc),
      .poison      (poison),
      .flush       (flush),
      .sc_valid    (sc_valid),
      .sc_ready    (sc_ready),
      .sc_ctx      (sc_ctx),
      .sc_pass     (sc_pass),
      .sc_pos      (sc_pos),
      .sc_score    (sc_score),
      .sc_class    (sc_class),
      .sc_visible  (sc_visible),
      .sc_job_last (sc_job_last),
      .p_valid     (p_valid),
      .p_ready     (p_ready),
      .p_ctx       (p_ctx),
      .p_pass      (p_pass),
      .p_value     (p_value),
      .p_corr      (p_corr),
      .p_active    (p_active),
      .p_first     (p_first),
      .p_visible   (p_visible),
      .p_zero      (p_zero),
      .p_job_last  (p_job_last),
      .st_valid    (st_valid),
      .st_ready    (st_ready),
      .st_ctx      (st_ctx),
      .st_m        (st_m),
      .st_l        (st_l),
      .st_seen     (st_seen),
      .st_nan      (st_nan),
      .softmax_idle(softmax_idle)
  );

  always #5 clk = !clk;

  typedef struct {
    int job;
    bit ctx;
    bit pass;
    int pos;
    bit [31:0] score[LANES];
    bit [1:0] kind[LANES];
    bit visible[LANES];
    bit job_last;
  } score_beat_t;

  string test_name;
  int seed;
  int errors;
  int cycle;

  // knobs
  int job_count;
  int max_blocks;
  int sc_gap_pct;
  int p_ready_pct;
  int st_ready_pct;

  softmax_job jobs[$];
  score_beat_t beats[$];
  att_pass expect_p[$];
  softmax_job expect_st[$];
  bit ctx_busy[2];
  int next_job;
  int ctx_wait;

  int passes_checked;
  int items_checked;
  int stats_checked;
  int nan_rows;
  int unseen_rows;
  int rises;
  int corr_between;
  int corr_killed;
  int corr_both_neg_inf;
  int p_underflow;
  int exp2_ties;
  int sc_stalls;
  int p_stalls;
  int tie_deltas[$];
  int sweep_deltas[$];

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  // scores

  function automatic bit [31:0] minus(bit [31:0] a, bit [31:0] b);
    return att_fp32::add(a, b ^ 32'h8000_0000);
  endfunction

  function automatic bit [31:0] fixed16(int delta);
    return att_fp32::from_integer(delta, -16);
  endfunction

  // a narrow anchor keeps anchor - delta exact
  function automatic bit [31:0] random_anchor(bit narrow);
    case ($urandom % (narrow ? 8 : 10))
      0: return 32'h0000_0000;
      1: return 32'h8000_0000;
      2: return att_fp32::ONE;
      3: return 32'hBF80_0000;
      4: return 32'h3F00_0000;
      5: return 32'h4040_0000;
      6: return 32'hC0E8_0000;
      7: return fixed16(random_range(-8 << 16, 8 << 16));
      8: return {1'b0, 8'(random_range(100, 140)), 23'($urandom)};
      default: return {1'($urandom), 8'(random_range(60, 135)), 23'($urandom)};
    endcase
  endfunction

  // a distance below the maximum in 16 fraction bits that sits on a step of
  // EXP2: a table entry, a neighbour of one, an integer, the cut-off at 20 or
  // a tie of the last rounding
  function automatic int interesting_delta();
    int base;
    case ($urandom % 9)
      0: return random_range(0, 64) << 10;
      1: return (random_range(0, 1279) << 10) + random_range(-2, 2);
      2: return random_range(0, 20) << 16;
      3: return (20 << 16) + random_range(-3, 3);
      4: return tie_deltas[$urandom%tie_deltas.size()];
      5: return tie_deltas[$urandom%tie_deltas.size()] + (chance(50) ? 1 : -1);
      6: return random_range(0, 3);
      7: begin
        base = random_range(0, 19);
        return (base << 16) + ((64 - random_range(0, 2)) << 10) + random_range(-1, 1);
      end
      default: return random_range(0, 20 << 16);
    endcase
  endfunction

  function automatic bit [31:0] below(bit [31:0] anchor, int delta);
    if (delta < 0) delta = 0;
    return minus(anchor, fixed16(delta));
  endfunction

  function automatic bit [31:0] wide_score();
    case ($urandom % 6)
      0: return {1'($urandom), 8'(random_range(1, 254)), 23'($urandom)};
      1: return {1'($urandom), 8'(random_range(120, 140)), 23'($urandom)};
      2: return {1'($urandom), 8'h00, 23'($urandom)};
      3: return {1'($urandom), 8'hFE, 23'($urandom)};
      4: return fixed16(random_range(-30 << 16, 30 << 16));
      default: return {1'($urandom), 31'h0};
    endcase
  endfunction

  function automatic bit [31:0] special_score();
    case ($urandom % 4)
      0: return att_fp32::POS_INF;
      1: return {1'($urandom), 8'hFF, 1'b1, 22'($urandom)};
      2: return {1'($urandom), 8'hFF, 23'($urandom) | 23'h1};
      default: return att_fp32::QNAN;
    endcase
  endfunction

  // visibility of one row in one block
  function automatic void make_visible(softmax_job job, int b, int r, int mode);
    int limit;
    for (int t = 0; t < BLOCK; t++) job.visible[b][r][t] = 1;
    case (mode)
      1: begin
        limit = random_range(-1, BLOCK - 1);
        for (int t = 0; t < BLOCK; t++) job.visible[b][r][t] = t <= limit;
      end
      2: for (int t = 0; t < BLOCK; t++) job.visible[b][r][t] = chance(60);
      3: for (int t = 0; t < BLOCK; t++) job.visible[b][r][t] = 0;
      default: ;
    endcase
  endfunction

  function automatic softmax_job make_job(int number);
    softmax_job job;
    int rows;
    int blocks;
    bit [31:0] anchor[ROWS];
    rows = random_range(1, ROWS);
    if (chance(30)) rows = chance(50) ? LANES : ROWS;
    blocks = random_range(1, max_blocks);
    job = new(number, rows, blocks);
    for (int r = 0; r < rows; r++)
    anchor[r] = random_anchor(test_name == "exp2" && sweep_deltas.size() != 0);

    for (int b = 0; b < blocks; b++) begin
      for (int r = 0; r < rows; r++) begin
        case (test_name)
          "exp2": begin
            int top;
            make_visible(job, b, r, sweep_deltas.size() != 0 || chance(80) ? 0 : 2);
            top = $urandom % BLOCK;
            for (int t = 0; t < BLOCK; t++) begin
              int delta;
              if (t == top) begin
                job.score[b][r][t] = anchor[r];
                continue;
              end
              delta = sweep_deltas.size() != 0 ? sweep_deltas.pop_front() : interesting_delta();
              job.score[b][r][t] = below(anchor[r], delta);
            end
          end
          "equal": begin
            make_visible(job, b, r, chance(70) ? 0 : 2);
            for (int t = 0; t < BLOCK; t++) begin
              job.score[b][r][t] = anchor[r];
              if (att_fp32::is_zero(anchor[r])) job.score[b][r][t][31] = 1'($urandom);
            end
          end
          "rise": begin
            make_visible(job, b, r, chance(80) ? 0 : 1);
            if (b > 0 && chance(50)) anchor[r] = minus(anchor[r], fixed16(-interesting_delta()));
            else if (b > 0 && chance(30)) anchor[r] = wide_score();
            for (int t = 0; t < BLOCK; t++)
            job.score[b][r][t] = below(anchor[r], random_range(0, 8 << 16));
            job.score[b][r][$urandom%BLOCK] = anchor[r];
          end
          "underflow": begin
            make_visible(job, b, r, 0);
            for (int t = 0; t < BLOCK; t++) begin
              case ($urandom % 4)
                0: job.score[b][r][t] = below(anchor[r], random_range(17 << 16, 40 << 16));
                1: job.score[b][r][t] = minus(anchor[r], wide_score() & 32'h7FFF_FFFF);
                2: job.score[b][r][t] = {1'b1, 8'(random_range(140, 254)), 23'($urandom)};
                default: job.score[b][r][t] = below(anchor[r], interesting_delta());
              endcase
            end
            job.score[b][r][$urandom%BLOCK] = anchor[r];
            if (chance(20)) begin
              job.score[b][r][0] = 32'h7F7F_FFFF;
              job.score[b][r][1] = 32'hFF7F_FFFF;
            end
          end
          "special": begin
            make_visible(job, b, r, $urandom % 4);
            for (int t = 0; t < BLOCK; t++) begin
              job.score[b][r][t] = below(anchor[r], random_range(0, 24 << 16));
              if (chance(15)) job.score[b][r][t] = att_fp32::NEG_INF;
            end
            case (r % 4)
              0: if (chance(10)) job.score[b][r][$urandom%BLOCK] = special_score();
              1:
              if (b < blocks - 1 || chance(50))
                for (int t = 0; t < BLOCK; t++) job.score[b][r][t] = att_fp32::NEG_INF;
              default: ;
            endcase
          end
          "mask": begin
            make_visible(job, b, r, $urandom % 4);
            for (int t = 0; t < BLOCK; t++)
            job.score[b][r][t] = below(anchor[r], random_range(0, 12 << 16));
            if (chance(30)) job.score[b][r][$urandom%BLOCK] = anchor[r];
          end
          default: begin
            make_visible(job, b, r, $urandom % 4);
            if (b > 0 && chance(30)) anchor[r] = minus(anchor[r], fixed16(-interesting_delta()));
            for (int t = 0; t < BLOCK; t++) begin
              case ($urandom % 10)
                0: job.score[b][r][t] = wide_score();
                1: job.score[b][r][t] = att_fp32::NEG_INF;
                2: job.score[b][r][t] = anchor[r];
                default: job.score[b][r][t] = below(anchor[r], interesting_delta());
              endcase
              if (chance(1)) job.score[b][r][t] = special_score();
            end
          end
        endcase
      end
    end
    job.compute();
    return job;
  endfunction

  function automatic void queue_beats(softmax_job job);
    for (int b = 0; b < job.blocks; b++) begin
      for (int pass = 0; pass < job.passes_per_block(); pass++) begin
        for (int t = 0; t < BLOCK; t++) begin
          score_beat_t beat;
          beat.job = job.number;
          beat.ctx = job.ctx;
          beat.pass = pass;
          beat.pos = t;
          beat.job_last = b == job.blocks - 1 && pass == job.passes_per_block() - 1;
          for (int lane = 0; lane < LANES; lane++) begin
            int r;
            r = LANES * pass + lane;
            beat.visible[lane] = job.visible[b][r][t];
            beat.score[lane] = job.visible[b][r][t] || chance(50) ? job.score[b][r][t] : $urandom;
            beat.kind[lane] = score_class(beat.score[lane]);
          end
          beats.push_back(beat);
        end
      end
    end
  endfunction

  // checks

  function automatic void check_pass();
    att_pass item;
    if (expect_p.size() == 0) begin
      fail("p transfer with no pass expected");
      return;
    end
    item = expect_p.pop_front();
    if (p_ctx != item.ctx || p_pass != item.pass || p_job_last != item.job_last)
      fail($sformatf(
           "pass header ctx %0d pass %0d last %0d, expected %0d %0d %0d",
           p_ctx,
           p_pass,
           p_job_last,
           item.ctx,
           item.pass,
           item.job_last
           ));
    for (int lane = 0; lane < LANES; lane++) begin
      int r;
      r = LANES * item.pass + lane;
      if (p_active[lane] != item.active[lane] || p_first[lane] != item.first[lane])
        fail($sformatf(
             "ctx %0d row %0d active %0d first %0d, expected %0d %0d",
             item.ctx,
             r,
             p_active[lane],
             p_first[lane],
             item.active[lane],
             item.first[lane]
             ));
      for (int t = 0; t < BLOCK; t++) begin
        int value;
        value = int'(p_value[P_W*(BLOCK*lane+t)+:P_W]);
        if (p_visible[BLOCK*lane+t] != item.visible[lane][t] ||
            p_zero[BLOCK*lane+t] != item.zero[lane][t])
          fail($sformatf(
               "ctx %0d row %0d position %0d visible %0d zero %0d, expected %0d %0d",
               item.ctx,
               r,
               t,
               p_visible[BLOCK*lane+t],
               p_zero[BLOCK*lane+t],
               item.visible[lane][t],
               item.zero[lane][t]
               ));
        if (!item.exact[lane]) continue;
        items_checked++;
        if (value != item.p[lane][t])
          fail($sformatf(
               "ctx %0d row %0d position %0d p %05h, expected %05h",
               item.ctx,
               r,
               t,
               value,
               item.p[lane][t]
               ));
      end
      if (item.exact[lane] && item.active[lane] && !item.first[lane]) begin
        int value;
        value = int'(p_corr[P_W*lane+:P_W]);
        if (item.corr_both_neg_inf[lane]) corr_both_neg_inf++;
        if (value != item.corr[lane])
          fail($sformatf(
               "ctx %0d row %0d c %05h, expected %05h", item.ctx, r, value, item.corr[lane]));
      end
    end
    passes_checked++;
  endfunction

  function automatic void check_stats();
    softmax_job job;
    if (expect_st.size() == 0) begin
      fail("statistics with no job expected");
      return;
    end
    job = expect_st.pop_front();
    if (st_ctx != job.ctx) fail($sformatf("job %0d statistics on ctx %0d", job.number, st_ctx));
    for (int r = 0; r < ROWS; r++) begin
      bit [31:0] m;
      bit [31:0] l;
      m = st_m[32*r+:32];
      l = st_l[32*r+:32];
      if (st_seen[r] != job.seen[r] || st_nan[r] != job.nan[r])
        fail($sformatf(
             "job %0d row %0d seen %0d nan %0d, expected %0d %0d",
             job.number,
             r,
             st_seen[r],
             st_nan[r],
             job.seen[r],
             job.nan[r]
             ));
      if (job.nan[r]) nan_rows++;
      if (!job.seen[r] && r < job.rows) unseen_rows++;
      if (!job.seen[r] || job.nan[r]) continue;
      if (m != job.m[r] || l != job.l[r])
        fail($sformatf(
             "job %0d row %0d m %h l %h, expected %h %h", job.number, r, m, l, job.m[r], job.l[r]));
    end
    ctx_busy[job.ctx] = 0;
    stats_checked++;
  endfunction

  // one cycle: drive after the falling edge, then note what the rising edge
  // takes
  bit sc_fire;
  bit p_fire;
  bit st_fire;

  task automatic step();
    @(negedge clk);
    cycle++;
    if (sc_fire) void'(beats.pop_front());

    // next job, once its context has given up its statistics
    ctx_valid = 1'b0;
    if (ctx_wait > 0) ctx_wait--;
    if (rst_n && next_job < jobs.size() && ctx_wait == 0 && !ctx_busy[jobs[next_job].ctx]) begin
      softmax_job job;
      job = jobs[next_job];
      ctx_valid = 1'b1;
      ctx_ctx = job.ctx;
      ctx_job = job.tag;
      for (int i = 0; i < 32; i++) ctx_desc[32*i+:32] = $urandom;
      ctx_busy[job.ctx] = 1;
      queue_beats(job);
      foreach (job.passes[i]) begin
        job.passes[i].ctx = job.ctx;
        expect_p.push_back(job.passes[i]);
      end
      expect_st.push_back(job);
      next_job++;
      ctx_wait = random_range(1, 3);
    end

    // scores, held once offered
    if (!sc_valid || sc_fire) begin
      sc_valid = 1'b0;
      if (beats.size() != 0 && !(ctx_valid && beats[0].job == next_job - 1) && !chance(
              sc_gap_pct
          )) begin
        sc_valid = 1'b1;
        sc_ctx = beats[0].ctx;
        sc_pass = beats[0].pass;
        sc_pos = 4'(beats[0].pos);
        sc_job_last = beats[0].job_last;
        for (int lane = 0; lane < LANES; lane++) begin
          sc_score[32*lane+:32] = beats[0].score[lane];
          sc_class[2*lane+:2] = beats[0].kind[lane];
          sc_visible[lane] = beats[0].visible[lane];
        end
      end else begin
        sc_score = {8{$urandom}};
        sc_class = 16'($urandom);
        sc_visible = 8'($urandom);
        sc_pos = 4'($urandom);
      end
    end
    p_ready  = chance(p_ready_pct);
    st_ready = chance(st_ready_pct);

    #1;
    sc_fire = rst_n && sc_valid && sc_ready;
    p_fire  = rst_n && p_valid && p_ready;
    st_fire = rst_n && st_valid && st_ready;
    if (sc_valid && !sc_ready) sc_stalls++;
    if (p_valid && !p_ready) p_stalls++;
    if (p_fire) check_pass();
    if (st_fire) check_stats();
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    att_ref_model::build_tables();
    for (int delta = 0; delta < (20 << 16); delta++)
    if (delta_tie(delta)) tie_deltas.push_back(delta);

    // every table step of every integer part, at its first, second and last
    // interpolation point
    for (int n = 0; n < 20; n++) begin
      for (int i = 0; i < 64; i++) begin
        sweep_deltas.push_back((n << 16) + (i << 10));
        sweep_deltas.push_back((n << 16) + (i << 10) + 1);
        sweep_deltas.push_back((n << 16) + (i << 10) + 1023);
      end
    end
    sweep_deltas.push_back(20 << 16);

    job_count = 40;
    max_blocks = 4;
    sc_gap_pct = 10;
    p_ready_pct = 80;
    st_ready_pct = 60;
    case (test_name)
      "exp2": job_count = 60;
      "equal", "mask": ;
      "rise": max_blocks = 6;
      "underflow": ;
      "special": job_count = 60;
      "random": begin
        job_count = 80;
        max_blocks = 5;
        sc_gap_pct = 30;
        p_ready_pct = 40;
        st_ready_pct = 30;
      end
      default: begin
        $display("FAIL %s seed %0d: unknown test", test_name, seed);
        $finish;
      end
    endcase

    for (int i = 0; i < job_count; i++) begin
      softmax_job job;
      job = make_job(i);
      job.ctx = 1'(i);
      job.tag = 2'(i);
      jobs.push_back(job);
      rises += job.rises;
      corr_between += job.corr_between;
      corr_killed += job.corr_killed;
      p_underflow += job.p_underflow;
      exp2_ties += job.exp2_ties;
    end

    poison = '0;
    flush = 1'b0;
    ctx_valid = 1'b0;
    sc_valid = 1'b0;
    p_ready = 1'b0;
    st_ready = 1'b0;
    rst_n = 1'b0;
    repeat (4) step();
    rst_n = 1'b1;

    while ((next_job < jobs.size() || expect_p.size() != 0 || expect_st.size() != 0) &&
           cycle < WATCHDOG && errors < 50)
    step();
    repeat (20) step();
    if (cycle >= WATCHDOG)
      fail($sformatf(
           "watchdog: %0d passes and %0d statistics outstanding", expect_p.size(), expect_st.size()
           ));
    if (!softmax_idle) fail("not idle at the end");
    if (p_valid || st_valid) fail("output offered after the last job");

    $display(
        "%s seed %0d: %0d jobs, %0d passes, %0d p values, %0d statistics checked in %0d cycles",
        test_name, seed, stats_checked, passes_checked, items_checked, stats_checked, cycle);
    $display(
        "%s seed %0d: %0d rises, %0d c strictly between 0 and 1, %0d c killed, %0d c after -inf only, %0d p underflows, %0d EXP2 ties, %0d NaN rows, %0d unseen rows, %0d score and %0d p stalls",
        test_name, seed, rises, corr_between, corr_killed, corr_both_neg_inf, p_underflow, exp2_ties,
        nan_rows, unseen_rows, sc_stalls, p_stalls);
    if (errors == 0) $display("PASS %s seed %0d", test_name, seed);
    else $display("FAIL %s seed %0d: %0d errors", test_name, seed, errors);
    $finish;
  end

endmodule
