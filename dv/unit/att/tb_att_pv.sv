`include "bmx_att_defs.vh"

module tb_att_pv;
  import att_unit_pkg::*;

  localparam int P_W = `BMX_ATT_P_W;
  localparam int SLOTS = `BMX_ATT_SLOTS;
  localparam int SLICE = `BMX_ATT_SLICE;
  localparam int EXP_W = `BMX_ATT_EXP_W;
  localparam int KV_LAT = `BMX_ATT_KV_RD_LAT;
  localparam int ACC_LAT = `BMX_ATT_ACC_RD_LAT;
  localparam int ROW_WORDS = `BMX_ATT_ACC_ROW_WORDS;
  localparam int WATCHDOG = 2000000;

  bit clk;
  bit rst_n;

  logic ctx_valid;
  logic [`BMX_ATT_CTX_W-1:0] ctx_ctx;
  logic [`BMX_JOB_W-1:0] ctx_job;
  logic [`BMX_ATT_DESC_W-1:0] ctx_desc;
  logic [`BMX_JOBS-1:0] poison;
  logic flush;
  logic vblk_valid;
  logic vblk_ready;
  logic [`BMX_ATT_CTX_W-1:0] vblk_ctx;
  logic [`BMX_ATT_SLOT_W-1:0] vblk_slot;
  logic [`BMX_ATT_POS_W-1:0] vblk_pos0;
  logic vblk_last;
  logic vfree_valid;
  logic vrd_valid;
  logic [`BMX_ATT_SLOT_W-1:0] vrd_slot;
  logic [`BMX_ATT_BLOCK_W-1:0] vrd_pos;
  logic [`BMX_ATT_SLICES_W-1:0] vrd_chunk;
  logic [`BMX_DATA_W-1:0] vrd_sig;
  logic [SLICE*EXP_W-1:0] vrd_exp;
  logic [SLICE*`BMX_ATT_CLASS_W-1:0] vrd_class;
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
  logic accdone_valid;
  logic accdone_ready;
  logic [`BMX_ATT_CTX_W-1:0] accdone_ctx;
  logic acc_rd_valid;
  logic [`BMX_ATT_CTX_W-1:0] acc_rd_ctx;
  logic [`BMX_ATT_ACC_AW-1:0] acc_rd_addr;
  logic acc_rd_pair;
  logic [2*`BMX_DATA_W-1:0] acc_rd_data;
  logic pv_idle;

  bmx_att_pv dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .ctx_valid    (ctx_valid),
      .ctx_ctx      (ctx_ctx),
      .ctx_job      (ctx_job),
      .ctx_desc     (ctx_desc),
      .poison       (poison),
      .flush        (flush),
      .vblk_valid   (vblk_valid),
      .vblk_ready   (vblk_ready),
      .vblk_ctx     (vblk_ctx),
      .vblk_slot    (vblk_slot),
      .vblk_pos0    (vblk_pos0),
      .vblk_last    (vblk_last),
      .vfree_valid  (vfree_valid),
      .vrd_valid    (vrd_valid),
      .vrd_slot     (vrd_slot),
      .vrd_pos      (vrd_pos),
      .vrd_chunk    (vrd_chunk),
      .vrd_sig      (vrd_sig),
      .vrd_exp      (vrd_exp),
      .vrd_class    (vrd_class),
      .p_valid      (p_valid),
      .p_ready      (p_ready),
      .p_ctx        (p_ctx),
      .p_pass       (p_pass),
      .p_value      (p_value),
      .p_corr       (p_corr),
      .p_active     (p_active),
      .p_first      (p_first),
      .p_visible    (p_visible),
      .p_zero       (p_zero),
      .p_job_last   (p_job_last),
      .accdone_valid(accdone_valid),
      .accdone_ready(accdone_ready),
      .accdone_ctx  (accdone_ctx),
      .acc_rd_valid (acc_rd_valid),
      .acc_rd_ctx   (acc_rd_ctx),
      .acc_rd_addr  (acc_rd_addr),
      .acc_rd_pair  (acc_rd_pair),
      .acc_rd_data  (acc_rd_data),
      .pv_idle      (pv_idle)
  );

  always #5 clk = !clk;

  typedef struct {
    pv_job job;
    int block;
    int slot;
  } vblock_t;

  typedef struct {
    int due;
    int slot;
    int pos;
    int chunk;
  } ring_read_t;

  typedef struct {
    int due;
    pv_job job;
    int row;
    int word;
    bit pair;
  } acc_read_t;

  string test_name;
  int seed;
  int errors;
  int cycle;

  // knobs
  int job_count;
  int max_blocks;
  int max_rows;
  int special_pct;
  int vblk_gap_pct;
  int p_gap_pct;
  int done_ready_pct;
  int read_gap_pct;
  int slot_limit;

  pv_job jobs[$];
  int next_job;
  int ctx_wait;
  bit ctx_busy[2];
  vblock_t vblocks[$];
  att_pass passes[$];
  pv_job pass_jobs[$];
  pv_job done_expect[$];
  acc_read_t read_queue[$];
  acc_read_t read_pending[$];
  ring_read_t ring_pending[$];
  int slot_order[$];
  pv_job slot_job[SLOTS];
  int slot_block[SLOTS];
  int slot_next;
  int words_left[2];

  int words_checked;
  int jobs_done;
  int passes_sent;
  int ring_reads;
  int bsum_ties_even;
  int bsum_ties_up;
  int add_ties_even;
  int add_ties_up;
  int subnormal_sums;
  int special_sums;
  int first_blocks;
  int killed_corrections;
  int p_stalls;
  int vblk_stalls;

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  // V elements

  function automatic bit [15:0] extreme_code(kv_format_e format);
    bit sign;
    sign = 1'($urandom);
    case (format)
      KV_BF16:
      case ($urandom % 8)
        0: return {sign, 15'h7F7F};
        1: return {sign, 15'h0080};
        2: return {sign, 8'h00, 7'($urandom)};
        3: return {sign, 15'h0001};
        4: return {sign, 8'(random_range(1, 20)), 7'($urandom)};
        5: return {sign, 8'(random_range(235, 254)), 7'($urandom)};
        6: return {sign, 15'h0};
        default: return {sign, 8'(random_range(1, 254)), 7'($urandom)};
      endcase
      KV_E4M3:
      case ($urandom % 7)
        0: return {8'h0, sign, 7'h7E};
        1: return {8'h0, sign, 4'h0, 3'($urandom)};
        2: return {8'h0, sign, 7'h08};
        3: return {8'h0, sign, 7'h01};
        4: return {8'h0, sign, 4'hF, 3'(random_range(0, 6))};
        5: return {8'h0, sign, 7'h0};
        default: return {8'h0, sign, 7'(random_range(0, 126))};
      endcase
      default:
      case ($urandom % 7)
        0: return {8'h0, sign, 7'h7B};
        1: return {8'h0, sign, 5'h0, 2'($urandom)};
        2: return {8'h0, sign, 7'h04};
        3: return {8'h0, sign, 7'h01};
        4: return {8'h0, sign, 5'h1E, 2'($urandom)};
        5: return {8'h0, sign, 7'h0};
        default: return {8'h0, sign, 7'(random_range(0, 123))};
      endcase
    endcase
  endfunction

  function automatic bit [15:0] special_code(kv_format_e format);
    bit sign;
    sign = 1'($urandom);
    case (format)
      KV_BF16: begin
        if (chance(50)) return {sign, 15'h7F80};
        return {sign, 8'hFF, 7'($urandom) | 7'h1};
      end
      KV_E4M3: return {8'h0, sign, 7'h7F};
      default: begin
        if (chance(60)) return {8'h0, sign, 7'h7C};
        return {8'h0, sign, 5'h1F, 2'(random_range(1, 3))};
      end
    endcase
  endfunction

  function automatic bit [15:0] plain_code(kv_format_e format, int top);
    bit sign;
    sign = 1'($urandom);
    case (format)
      KV_BF16: return {sign, 8'(random_range(top - 12, top)), 7'($urandom)};
      KV_E4M3: return {8'h0, sign, 4'(random_range(1, 14)), 3'($urandom)};
      default: return {8'h0, sign, 5'(random_range(8, 22)), 2'($urandom)};
    endcase
  endfunction

  // probabilities of one lane

  function automatic int random_p(int mode);
    case (mode)
      0: return random_range(0, P_ONE);
      1: return random_range(0, 255);
      2: return random_range(P_ONE - 64, P_ONE) | 1;
      default: return chance(10) ? 0 : random_range(0, P_ONE);
    endcase
  endfunction

  function automatic int random_corr();
    case ($urandom % 6)
      0: return P_ONE;
      1: return 0;
      2: return random_range(1, 3);
      default: return random_range(0, P_ONE);
    endcase
  endfunction

  function automatic void fill_lane(att_pass item, int lane, int count, bit seen);
    int mode;
    int shape;
    int limit;
    mode = $urandom % 4;
    shape = $urandom % 5;
    limit = random_range(0, count - 1);
    item.active[lane] = 0;
    for (int t = 0; t < BLOCK; t++) begin
      bit visible;
      case (shape)
        0: visible = t <= limit;
        1: visible = chance(60);
        2: visible = 0;
        default: visible = 1;
      endcase
      if (t >= count) visible = 0;
      item.visible[lane][t] = visible;
      item.zero[lane][t] = visible && chance(test_name == "special" ? 15 : 3);
      item.p[lane][t] = visible && !item.zero[lane][t] ? random_p(mode) : 0;
      if (visible) item.active[lane] = 1;
    end
    if (item.active[lane] && chance(30)) item.p[lane][$urandom%count] = P_ONE;
    for (int t = count; t < BLOCK; t++) item.p[lane][t] = 0;
    for (int t = 0; t < count; t++)
    if (!item.visible[lane][t] || item.zero[lane][t]) item.p[lane][t] = 0;
    item.first[lane] = item.active[lane] && !seen;
    item.corr[lane]  = item.active[lane] && seen ? random_corr() : 0;
  endfunction

  function automatic void fill_block_codes(pv_job job, int b);
    int top;
    top = random_range(13, 254);
    for (int t = 0; t < BLOCK; t++) begin
      for (int d = 0; d < job.dim; d++) begin
        bit [15:0] code;
        case (test_name)
          "formats": code = chance(70) ? extreme_code(job.format) : plain_code(job.format, top);
          "ties": code = plain_code(job.format, top);
          default: code = chance(30) ? extreme_code(job.format) : plain_code(job.format, top);
        endcase
        if (chance(special_pct)) code = special_code(job.format);
        job.code[job.index(b, t, d)] = code;
      end
    end
  endfunction

  // in the ties test, V of every other block puts the accumulate of row 0
  // on an exact half of its last place: one position with p = 1.0 and a V
  // element of 1 or 3 halves
  function automatic void steer_ties(pv_job job, int b);
    att_pass item;
    item = job.pass_of(b, 0);
    if (!item.active[0] || item.first[0] || b % 2 == 0) return;
    job.blocks = b;
    job.convert();
    job.compute();
    job.blocks = job.count.size();
    for (int t = 0; t < BLOCK; t++) begin
      item.p[0][t] = 0;
      item.visible[0][t] = t < job.count[b];
      item.zero[0][t] = 0;
    end
    item.p[0][0] = P_ONE;
    if (item.corr[0] == 0) item.corr[0] = random_range(1, P_ONE);
    for (int d = 0; d < job.dim; d++) begin
      bit [31:0] scaled;
      int top;
      bit three;
      for (int t = 0; t < BLOCK; t++) job.code[job.index(b, t, d)] = 0;
      scaled = att_ref_model::corrected(job.acc[0][d], item.corr[0]);
      if (scaled[30:23] == 0 || scaled[30:23] == 8'hFF) continue;
      three = 1'($urandom);
      top   = int'(scaled[30:23]) - 24 + three;
      if (top < 1 || top > 254) continue;
      job.code[job.index(b, 0, d)] = {1'($urandom), 8'(top), three, 6'h0};
    end
  endfunction

  function automatic pv_job make_job(int number);
    pv_job job;
    int rows;
    int heads;
    int tokens;
    int blocks;
    int d_code;
    kv_format_e format;
    bit seen[ROWS];
    rows = random_range(1, max_rows);
    if (chance(30)) rows = max_rows >= ROWS ? ROWS : LANES;
    tokens = rows % 2 == 0 && chance(50) ? 2 : 1;
    heads  = rows / tokens;
    d_code = chance(50) ? 0 : random_range(0, 2);
    format = kv_format_e'(random_range(0, 2));
    if (test_name == "ties") begin
      format = KV_BF16;
      d_code = 0;
    end
    blocks = random_range(1, max_blocks);
    job = new(number, heads, tokens, d_code, blocks, format);
    job.pos0 = 16 * random_range(0, 1000);
    job.make_desc();
    if (chance(50)) job.count[blocks-1] = random_range(1, BLOCK);
    for (int r = 0; r < ROWS; r++) seen[r] = 0;

    for (int b = 0; b < blocks; b++) begin
      fill_block_codes(job, b);
      for (int pass = 0; pass < job.passes_per_block(); pass++) begin
        att_pass item;
        item = new();
        item.pass = pass;
        item.job_last = b == blocks - 1 && pass == job.passes_per_block() - 1;
        for (int lane = 0; lane < LANES; lane++) begin
          int r;
          r = LANES * pass + lane;
          item.exact[lane] = 1;
          if (r >= rows) begin
            item.active[lane] = 0;
            item.first[lane]  = 0;
            item.corr[lane]   = 0;
            for (int t = 0; t < BLOCK; t++) begin
              item.p[lane][t] = 0;
              item.visible[lane][t] = 0;
              item.zero[lane][t] = 0;
            end
            continue;
          end
          fill_lane(item, lane, job.count[b], seen[r]);
          if (item.active[lane]) seen[r] = 1;
        end
        job.passes.push_back(item);
      end
      if (test_name == "ties") steer_ties(job, b);
    end
    job.convert();
    job.compute();
    return job;
  endfunction

  // ring model: a slot holds one block of one job

  function automatic void drive_ring(ring_read_t read);
    pv_job job;
    int b;
    job = slot_job[read.slot];
    b   = slot_block[read.slot];
    for (int i = 0; i < SLICE; i++) begin
      int d;
      d = SLICE * read.chunk + i;
      if (job == null || d >= job.dim) begin
        vrd_sig[16*i+:16] = 16'($urandom);
        vrd_exp[EXP_W*i+:EXP_W] = EXP_W'($urandom);
        vrd_class[2*i+:2] = 2'($urandom);
        continue;
      end
      vrd_sig[16*i+:16] = 16'(job.sig[job.index(b, read.pos, d)]);
      vrd_exp[EXP_W*i+:EXP_W] = EXP_W'(job.xv[b*job.dim+d]);
      vrd_class[2*i+:2] = job.kind[job.index(b, read.pos, d)];
    end
  endfunction

  function automatic void check_word(acc_read_t read);
    for (int i = 0; i < (read.pair ? 16 : 8); i++) begin
      bit [31:0] value;
      bit [31:0] expected;
      value = acc_rd_data[32*i+:32];
      expected = read.job.acc[read.row][8*read.word+i];
      if (value !== expected)
        fail($sformatf(
             "job %0d row %0d dim %0d acc %h, expected %h",
             read.job.number,
             read.row,
             8 * read.word + i,
             value,
             expected
             ));
    end
    words_checked++;
    words_left[read.job.ctx]--;
    if (words_left[read.job.ctx] == 0) begin
      ctx_busy[read.job.ctx] = 0;
      jobs_done++;
    end
  endfunction

  function automatic void accdone_taken();
    pv_job job;
    if (done_expect.size() == 0) begin
      fail("accdone with no job expected");
      return;
    end
    job = done_expect.pop_front();
    if (accdone_ctx != job.ctx)
      fail($sformatf("job %0d accdone on ctx %0d, expected %0d", job.number, accdone_ctx, job.ctx));
    words_left[job.ctx] = 0;
    for (int r = 0; r < job.rows; r++) begin
      if (!job.row_seen[r]) continue;
      for (int w = 0; w < job.dim / 8; w++) begin
        acc_read_t read;
        read.job  = job;
        read.row  = r;
        read.word = w;
        // an even word may be read with the odd word after it, as a bf16 beat is
        read.pair = (w % 2 == 0) && chance(50);
        if (read.pair) w++;
        read_queue.push_back(read);
        words_left[job.ctx]++;
      end
    end
    if (words_left[job.ctx] == 0) begin
      ctx_busy[job.ctx] = 0;
      jobs_done++;
    end
  endfunction

  function automatic void start_job(pv_job job);
    ctx_valid = 1'b1;
    ctx_ctx = job.ctx;
    ctx_job = job.tag;
    ctx_desc = job.desc;
    ctx_busy[job.ctx] = 1;
    for (int b = 0; b < job.blocks; b++) begin
      vblock_t block;
      block.job   = job;
      block.block = b;
      block.slot  = -1;
      vblocks.push_back(block);
    end
    foreach (job.passes[i]) begin
      job.passes[i].ctx = job.ctx;
      passes.push_back(job.passes[i]);
      pass_jobs.push_back(job);
    end
    done_expect.push_back(job);
    bsum_ties_even += job.bsum_ties_even;
    bsum_ties_up += job.bsum_ties_up;
    add_ties_even += job.add_ties_even;
    add_ties_up += job.add_ties_up;
    subnormal_sums += job.subnormal_sums;
    special_sums += job.special_sums;
    first_blocks += job.first_blocks;
    killed_corrections += job.killed_corrections;
  endfunction

  function automatic void drive_pass(att_pass item);
    p_ctx = item.ctx;
    p_pass = item.pass;
    p_job_last = item.job_last;
    for (int lane = 0; lane < LANES; lane++) begin
      p_corr[P_W*lane+:P_W] = P_W'(item.corr[lane]);
      p_active[lane] = item.active[lane];
      p_first[lane] = item.first[lane];
      for (int t = 0; t < BLOCK; t++) begin
        p_value[P_W*(BLOCK*lane+t)+:P_W] = P_W'(item.p[lane][t]);
        p_visible[BLOCK*lane+t] = item.visible[lane][t];
        p_zero[BLOCK*lane+t] = item.zero[lane][t];
      end
    end
  endfunction

  bit vblk_fire;
  bit p_fire;
  bit done_fire;
  int announced;

  task automatic step();
    @(negedge clk);
    cycle++;
    if (vblk_fire) void'(vblocks.pop_front());
    if (p_fire) begin
      void'(passes.pop_front());
      void'(pass_jobs.pop_front());
      passes_sent++;
    end

    // next job, once its context has been read out
    ctx_valid = 1'b0;
    if (ctx_wait > 0) ctx_wait--;
    if (rst_n && next_job < jobs.size() && ctx_wait == 0 && !ctx_busy[jobs[next_job].ctx]) begin
      start_job(jobs[next_job]);
      announced = jobs[next_job].number;
      next_job++;
      ctx_wait = random_range(1, 4);
    end

    // V blocks take a slot when offered and keep it until it is freed
    if (!vblk_valid || vblk_fire) begin
      vblk_valid = 1'b0;
      if (vblocks.size() != 0 && !(ctx_valid && vblocks[0].job.number == announced) &&
          slot_order.size() < slot_limit && !chance(
              vblk_gap_pct
          )) begin
        vblocks[0].slot = slot_next;
        slot_job[slot_next] = vblocks[0].job;
        slot_block[slot_next] = vblocks[0].block;
        slot_order.push_back(slot_next);
        slot_next  = (slot_next + 1) % SLOTS;
        vblk_valid = 1'b1;
        vblk_ctx   = vblocks[0].job.ctx;
        vblk_slot  = 3'(vblocks[0].slot);
        vblk_pos0  = 20'(vblocks[0].job.pos0 + 16 * vblocks[0].block);
        vblk_last  = vblocks[0].block == vblocks[0].job.blocks - 1;
      end
    end

    if (!p_valid || p_fire) begin
      p_valid = 1'b0;
      if (passes.size() != 0 && !(ctx_valid && pass_jobs[0].number == announced) && !chance(
              p_gap_pct
          )) begin
        p_valid = 1'b1;
        drive_pass(passes[0]);
      end else begin
        p_value = {68{$urandom}};
        p_corr  = {5{$urandom}};
      end
    end

    // ring data three cycles after the request, noise otherwise
    if (ring_pending.size() != 0 && ring_pending[0].due == cycle) begin
      drive_ring(ring_pending.pop_front());
    end else begin
      vrd_sig   = {8{$urandom}};
      vrd_exp   = {5{$urandom}};
      vrd_class = $urandom;
    end

    // accumulator reads of finished jobs
    acc_rd_valid = 1'b0;
    if (read_queue.size() != 0 && !chance(read_gap_pct)) begin
      acc_read_t read;
      read = read_queue.pop_front();
      read.due = cycle + ACC_LAT;
      acc_rd_valid = 1'b1;
      acc_rd_ctx = read.job.ctx;
      acc_rd_addr = 9'(ROW_WORDS * read.row + read.word);
      acc_rd_pair = read.pair;
      read_pending.push_back(read);
    end else begin
      acc_rd_ctx  = 1'($urandom);
      acc_rd_addr = 9'($urandom);
      acc_rd_pair = 1'($urandom);
    end
    accdone_ready = chance(done_ready_pct);

    #1;
    vblk_fire = rst_n && vblk_valid && vblk_ready;
    p_fire = rst_n && p_valid && p_ready;
    done_fire = rst_n && accdone_valid && accdone_ready;
    if (vblk_valid && !vblk_ready) vblk_stalls++;
    if (p_valid && !p_ready) p_stalls++;
    if (rst_n && vrd_valid) begin
      ring_read_t read;
      read.due   = cycle + KV_LAT;
      read.slot  = vrd_slot;
      read.pos   = vrd_pos;
      read.chunk = vrd_chunk;
      if (slot_job[read.slot] == null || !(read.slot inside {slot_order}))
        fail($sformatf("ring read of slot %0d, which holds no block", read.slot));
      ring_pending.push_back(read);
      ring_reads++;
    end
    if (rst_n && vfree_valid) begin
      if (slot_order.size() == 0) fail("vfree with no slot in use");
      else void'(slot_order.pop_front());
    end
    if (read_pending.size() != 0 && read_pending[0].due == cycle)
      check_word(read_pending.pop_front());
    if (done_fire) accdone_taken();
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    att_ref_model::build_tables();

    job_count = 24;
    max_blocks = 4;
    max_rows = ROWS;
    special_pct = 0;
    vblk_gap_pct = 10;
    p_gap_pct = 10;
    done_ready_pct = 70;
    read_gap_pct = 10;
    slot_limit = 4;
    case (test_name)
      "formats": special_pct = 0;
      "special": special_pct = 4;
      "first": begin
        special_pct = 2;
        max_blocks  = 6;
      end
      "correction": max_blocks = 8;
      "ties": begin
        job_count  = 40;
        max_rows   = 2;
        max_blocks = 6;
      end
      "random": begin
        job_count = 30;
        special_pct = 1;
        vblk_gap_pct = 40;
        p_gap_pct = 40;
        done_ready_pct = 30;
        read_gap_pct = 40;
        slot_limit = 2;
      end
      default: begin
        $display("FAIL %s seed %0d: unknown test", test_name, seed);
        $finish;
      end
    endcase

    for (int i = 0; i < job_count; i++) begin
      pv_job job;
      job = make_job(i);
      job.ctx = 1'(i);
      job.tag = 2'(i);
      jobs.push_back(job);
    end

    poison = '0;
    flush = 1'b0;
    ctx_valid = 1'b0;
    vblk_valid = 1'b0;
    p_valid = 1'b0;
    accdone_ready = 1'b0;
    acc_rd_valid = 1'b0;
    acc_rd_pair = 1'b0;
    rst_n = 1'b0;
    repeat (4) step();
    rst_n = 1'b1;

    while ((next_job < jobs.size() || jobs_done < jobs.size()) && cycle < WATCHDOG && errors < 50)
    step();
    repeat (20) step();
    if (cycle >= WATCHDOG)
      fail($sformatf(
           "watchdog: %0d of %0d jobs read out, %0d passes and %0d V blocks left",
           jobs_done,
           jobs.size(),
           passes.size(),
           vblocks.size()
           ));
    if (!pv_idle) fail("not idle at the end");
    if (slot_order.size() != 0) fail($sformatf("%0d V slots never freed", slot_order.size()));
    if (accdone_valid) fail("accdone offered after the last job");

    $display(
        "%s seed %0d: %0d jobs, %0d passes, %0d ring reads, %0d accumulator words checked in %0d cycles",
        test_name, seed, jobs_done, passes_sent, ring_reads, words_checked, cycle);
    $display(
        "%s seed %0d: block sum ties %0d to even and %0d up, accumulate ties %0d to even and %0d up, %0d subnormal and %0d special block sums, %0d first blocks, %0d killed corrections, %0d p and %0d V block stalls",
        test_name, seed, bsum_ties_even, bsum_ties_up, add_ties_even, add_ties_up, subnormal_sums,
        special_sums, first_blocks, killed_corrections, p_stalls, vblk_stalls);
    if (test_name == "ties" && (bsum_ties_even == 0 || bsum_ties_up == 0 || add_ties_even == 0 ||
                                add_ties_up == 0))
      fail("the ties test reached a tie of every kind in neither direction");
    if (errors == 0) $display("PASS %s seed %0d", test_name, seed);
    else $display("FAIL %s seed %0d: %0d errors", test_name, seed, errors);
    $finish;
  end

endmodule
