`include "bmx_defs.vh"

module bmx_epi (
    input wire clk,
    input wire rst_n,

    input wire                   ctx_valid,
    input wire [ `BMX_JOB_W-1:0] ctx_job,
    /* verilator lint_off UNUSEDSIGNAL */
    // only the control word is used
    input wire [`BMX_DESC_W-1:0] ctx_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [  `BMX_JOBS-1:0] poison,
    input wire                   flush,

    input  wire                   ep_valid,
    output wire                   ep_ready,
    input  wire [ `BMX_JOB_W-1:0] ep_job,
    /* verilator lint_off UNUSEDSIGNAL */
    // contexts are chosen by row parity
    input  wire [ `BMX_ROW_W-1:0] ep_row,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [`BMX_ACC_AW-1:0] ep_word,
    input  wire                   ep_fp,
    input  wire [`BMX_DATA_W-1:0] ep_data,
    /* verilator lint_off UNUSEDSIGNAL */
    // rows end by their own word count
    input  wire                   ep_last,
    /* verilator lint_on UNUSEDSIGNAL */

    input  wire                    seg_valid,
    output wire                    seg_ready,
    input  wire [  `BMX_JOB_W-1:0] seg_job,
    input  wire [ `BMX_ADDR_W-1:0] seg_addr,
    input  wire [`BMX_BYTES_W-1:0] seg_bytes,
    /* verilator lint_off UNUSEDSIGNAL */
    // contexts are chosen by row parity
    input  wire [  `BMX_ROW_W-1:0] seg_row,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                    seg_last,
    input  wire                    seg_vector,

    output wire                        cin_free_valid,
    output wire [`BMX_ROW_BEATS_W-1:0] cin_free_words,
    output wire                        vec_idle,

    input wire                        rw_valid,
    input wire [     `BMX_DEST_W-1:0] rw_dest,
    /* verilator lint_off UNUSEDSIGNAL */
    // ring and vector addresses are eight and seven bits
    input wire [`BMX_DEST_ADDR_W-1:0] rw_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [     `BMX_DATA_W-1:0] rw_data,

    output wire                        wq_valid,
    input  wire                        wq_ready,
    output wire [     `BMX_ADDR_W-1:0] wq_addr,
    output wire [`BMX_BURST_LEN_W-1:0] wq_len,
    output wire [      `BMX_JOB_W-1:0] wq_job,
    output wire                        wq_drop,
    output wire                        wd_valid,
    input  wire                        wd_ready,
    output wire [     `BMX_DATA_W-1:0] wd_data,
    output wire [     `BMX_STRB_W-1:0] wd_strb,

    output wire                  st_done,
    output wire [`BMX_JOB_W-1:0] st_done_job,

    output wire epi_idle
);

  localparam JOB_W = `BMX_JOB_W;
  localparam JOBS = `BMX_JOBS;
  localparam ADDR_W = `BMX_ADDR_W;
  localparam DATA_W = `BMX_DATA_W;
  localparam STRB_W = `BMX_STRB_W;
  localparam ACC_W = `BMX_ACC_W;
  localparam LANES = DATA_W / ACC_W;
  localparam LANE_W = $clog2(LANES);
  localparam BYTES_W = `BMX_BYTES_W;
  localparam OFFSET_W = `BMX_BEAT_OFFSET_W;
  localparam WORD_W = `BMX_ACC_AW;
  localparam TILE_WORD_W = $clog2(`BMX_ACC_WORDS_PER_TILE_ROW);
  localparam STAGE_AW = `BMX_STAGE_AW;
  localparam OUT_FMT_W = `BMX_OUT_FMT_W;
  localparam SIZE_W = `BMX_SIZE_W;
  localparam PART_W = OFFSET_W - LANE_W;
  localparam [SIZE_W-1:0] SIZE_BYTE = `BMX_SIZE_BYTE;
  localparam [SIZE_W-1:0] SIZE_HALF = `BMX_SIZE_HALF;
  localparam [SIZE_W-1:0] SIZE_WORD = `BMX_SIZE_WORD;
  localparam BYTE_W = 8;
  localparam BYTE_SHIFT = $clog2(BYTE_W);
  localparam HALF_W = 2 * BYTE_W;
  localparam HALF_BYTES = HALF_W / BYTE_W;
  localparam WORD_BYTES = ACC_W / BYTE_W;
  localparam integer BEAT_LAST = `BMX_BEAT_BYTES - 1;
  localparam [OFFSET_W:0] BYTE_WORD_BYTES = LANES[OFFSET_W:0];
  localparam [OFFSET_W:0] LAST_OFFSET = {1'b0, {OFFSET_W{1'b1}}};
  localparam SEG_W = JOB_W + ADDR_W + BYTES_W + 1 + 1 + 1;
  localparam WORD_IN_W = JOB_W + 1 + WORD_W + 1 + DATA_W;
  localparam LAT_W = 5;
  localparam [LAT_W-1:0] LAT_STEPS = 23;
  localparam [LAT_W-1:0] LAT_CONVERT = 5;
  localparam [LAT_W-1:0] LAT_DIRECT = 2;
  localparam CONVERT_AT = LAT_STEPS - LAT_CONVERT;
  localparam DIRECT_AT = LAT_STEPS - LAT_DIRECT;
  localparam RING_AW = `BMX_CIN_AW;
  localparam RING_WORDS = 1 << RING_AW;
  localparam VEC_AW = `BMX_VEC_AW;
  localparam VEC_WORDS = 1 << VEC_AW;
  localparam ROW_WORDS_W = `BMX_ROW_BEATS_W;
  localparam META_W = 1 + 1 + 1 + 1 + LANES + OFFSET_W + SIZE_W + JOB_W + STAGE_AW;
  localparam STEP_W = 1 + JOB_W + SIZE_W + 1 + RING_AW + PART_W + 1 + ROW_WORDS_W + VEC_AW;
  localparam STEP_WORDS = VEC_AW;
  localparam STEP_RELEASE = STEP_WORDS + ROW_WORDS_W;
  localparam STEP_PART = STEP_RELEASE + 1;
  localparam STEP_RING = STEP_PART + PART_W;
  localparam STEP_USE = STEP_RING + RING_AW;
  localparam STEP_SIZE = STEP_USE + 1;
  localparam STEP_JOB = STEP_SIZE + SIZE_W;
  localparam STEP_FP = STEP_JOB + JOB_W;
  localparam SCALE_READ = 1;
  localparam BIAS_READ = 5;
  localparam RING_READ = 9;

  // per-job epilogue settings
  reg [OUT_FMT_W-1:0] out_fmt_reg[0:JOBS-1];
  reg relu_reg[0:JOBS-1];
  reg to_fp_reg[0:JOBS-1];
  reg [SIZE_W-1:0] size_reg[0:JOBS-1];
  reg c_in_reg[0:JOBS-1];
  reg scale_en_reg[0:JOBS-1];
  reg bias_en_reg[0:JOBS-1];

  wire [OUT_FMT_W-1:0] ctx_out_fmt = ctx_desc[`BMX_CTL_OUT_FMT];
  wire ctx_fp_out = (ctx_out_fmt == `BMX_OUT_FP32) || (ctx_out_fmt == `BMX_OUT_BF16) ||
      (ctx_out_fmt == `BMX_OUT_E4M3);
  reg [SIZE_W-1:0] ctx_size;

  always @(*) begin
    case (ctx_out_fmt)
      `BMX_OUT_FP32, `BMX_OUT_INT32: ctx_size = SIZE_WORD;
      `BMX_OUT_BF16: ctx_size = SIZE_HALF;
      default: ctx_size = SIZE_BYTE;
    endcase
  end

  always @(posedge clk) begin
    if (ctx_valid) begin
      out_fmt_reg[ctx_job] <= ctx_out_fmt;
      relu_reg[ctx_job] <= ctx_desc[`BMX_CTL_RELU];
      to_fp_reg[ctx_job] <= ctx_fp_out || ctx_desc[`BMX_CTL_COL_SCALE] || ctx_desc[`BMX_CTL_BIAS];
      size_reg[ctx_job] <= ctx_size;
      c_in_reg[ctx_job] <= ctx_desc[`BMX_CTL_C_IN];
      scale_en_reg[ctx_job] <= ctx_desc[`BMX_CTL_COL_SCALE];
      bias_en_reg[ctx_job] <= ctx_desc[`BMX_CTL_BIAS];
    end
  end

  // segment queue
  wire             seg_head_valid;
  wire             seg_head_pop;
  wire [SEG_W-1:0] seg_head;

  bmx_fifo #(
      .WIDTH(SEG_W),
      .DEPTH(2),
      .PTR_W(1)
  ) u_seg_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .flush  (flush),
      .s_valid(seg_valid),
      .s_ready(seg_ready),
      .s_data ({seg_job, seg_addr, seg_bytes, seg_row[0], seg_last, seg_vector}),
      .m_valid(seg_head_valid),
      .m_ready(seg_head_pop),
      .m_data (seg_head),
      /* verilator lint_off PINCONNECTEMPTY */
      // occupancy is not needed
      .level  ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  wire [  JOB_W-1:0] sq_job;
  wire [ ADDR_W-1:0] sq_addr;
  wire [BYTES_W-1:0] sq_bytes;
  wire               sq_parity;
  wire               sq_last;
  wire               sq_vector;

  assign {sq_job, sq_addr, sq_bytes, sq_parity, sq_last, sq_vector} = seg_head;

  // segment shape
  reg pre_valid_reg;
  reg [JOB_W-1:0] pre_job_reg;
  reg [ADDR_W-1:0] pre_addr_reg;
  reg [ADDR_W-1:0] pre_end_reg;
  reg pre_ctx_reg;
  reg pre_last_reg;
  reg [SIZE_W-1:0] pre_size_reg;
  reg [ROW_WORDS_W-1:0] pre_beats_reg;
  reg [WORD_W-1:0] pre_need_reg;
  reg [WORD_W-1:0] pre_drain_reg;
  reg [LANE_W-1:0] pre_lanes_reg;
  reg pre_c_in_reg;
  reg [ROW_WORDS_W-1:0] pre_ring_words_reg;
  reg pre_vector_reg;
  reg [ROW_WORDS_W:0] pre_vector_need_reg;

  wire [SIZE_W-1:0] sq_size = size_reg[sq_job];
  /* verilator lint_off UNUSEDSIGNAL */
  // a segment holds at most 512 elements and 65 beats, so the upper bits are zero
  wire [BYTES_W-1:0] sq_elems = sq_bytes >> sq_size;
  wire [BYTES_W-1:0] sq_elem_last = sq_elems - 1'b1;
  wire [BYTES_W-1:0] sq_byte_end = {{(BYTES_W - OFFSET_W) {1'b0}}, sq_addr[OFFSET_W-1:0]} +
      sq_bytes - 1'b1;
  wire [BYTES_W-1:0] sq_ring_words = (sq_bytes + BEAT_LAST[BYTES_W-1:0]) >> OFFSET_W;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ROW_WORDS_W-1:0] sq_vector_words = {1'b0, sq_elem_last[LANE_W+WORD_W-1:LANE_W]} + 1'b1;
  wire sq_scale_en = scale_en_reg[sq_job];
  wire sq_bias_en = bias_en_reg[sq_job];
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_on UNUSEDSIGNAL */

  wire row_room;
  wire [`BMX_STAGE_AW-1:0] row_start;
  wire pre_poisoned = poison[pre_job_reg];
  reg ctx_active_reg[0:1];
  reg [ROW_WORDS_W:0] vector_count_reg;
  wire vector_ready = !pre_vector_reg || (vector_count_reg == pre_vector_need_reg);
  wire pre_go = pre_valid_reg && !pre_poisoned && !ctx_active_reg[pre_ctx_reg] && row_room &&
      vector_ready;
  wire pre_move = !pre_valid_reg || pre_go || pre_poisoned;

  assign seg_head_pop = seg_head_valid && pre_move;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      pre_valid_reg <= 1'b0;
    end else if (pre_move) begin
      pre_valid_reg <= seg_head_valid && !poison[sq_job];
    end
  end

  always @(posedge clk) begin
    if (seg_head_pop) begin
      pre_job_reg <= sq_job;
      pre_addr_reg <= sq_addr;
      pre_end_reg <= sq_addr + {{(ADDR_W - BYTES_W) {1'b0}}, sq_bytes};
      pre_ctx_reg <= sq_parity;
      pre_last_reg <= sq_last;
      pre_size_reg <= sq_size;
      pre_beats_reg <= sq_byte_end[OFFSET_W+ROW_WORDS_W-1:OFFSET_W] + 1'b1;
      pre_need_reg <= sq_elem_last[LANE_W+WORD_W-1:LANE_W];
      pre_drain_reg <= {sq_elem_last[LANE_W+WORD_W-1:LANE_W+TILE_WORD_W], {TILE_WORD_W{1'b1}}};
      pre_lanes_reg <= sq_elem_last[LANE_W-1:0];
      pre_c_in_reg <= c_in_reg[sq_job];
      pre_ring_words_reg <= sq_ring_words[ROW_WORDS_W-1:0];
      pre_vector_reg <= sq_vector && (sq_scale_en || sq_bias_en);
      pre_vector_need_reg <= ((sq_scale_en && sq_bias_en) ? {sq_vector_words, 1'b0} :
          {1'b0, sq_vector_words});
    end
  end

  // column vector words of the block, counted as they arrive
  wire vector_write = rw_valid && (rw_dest == `BMX_DEST_VECTOR);

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      vector_count_reg <= {(ROW_WORDS_W + 1) {1'b0}};
    end else if (pre_go && pre_vector_reg) begin
      vector_count_reg <= {(ROW_WORDS_W + 1) {1'b0}};
    end else if (vector_write) begin
      vector_count_reg <= vector_count_reg + 1'b1;
    end
  end

  // c input ring, filled in segment order
  reg [RING_AW-1:0] ring_read_ptr_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      ring_read_ptr_reg <= {RING_AW{1'b0}};
    end else if (pre_go && pre_c_in_reg) begin
      ring_read_ptr_reg <= ring_read_ptr_reg + {1'b0, pre_ring_words_reg};
    end
  end

  // rows that continue the previous one in memory share bursts
  reg prev_valid_reg;
  reg [JOB_W-1:0] prev_job_reg;
  reg [ADDR_W-1:0] prev_end_reg;
  reg prev_last_reg;

  wire pre_merge = prev_valid_reg && !prev_last_reg && (prev_job_reg == pre_job_reg) &&
      (prev_end_reg == pre_addr_reg) && (pre_addr_reg[OFFSET_W-1:0] == {OFFSET_W{1'b0}});

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      prev_valid_reg <= 1'b0;
    end else if (pre_go) begin
      prev_valid_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (pre_go) begin
      prev_job_reg  <= pre_job_reg;
      prev_end_reg  <= pre_end_reg;
      prev_last_reg <= pre_last_reg;
    end
  end

  // row contexts, one per row parity
  reg  [      JOB_W-1:0] ctx_job_reg       [0:1];
  reg  [   OFFSET_W-1:0] ctx_offset_reg    [0:1];
  reg  [     SIZE_W-1:0] ctx_size_reg      [0:1];
  reg  [     WORD_W-1:0] ctx_need_reg      [0:1];
  reg  [     WORD_W-1:0] ctx_drain_reg     [0:1];
  reg  [     LANE_W-1:0] ctx_lanes_reg     [0:1];
  reg  [   STAGE_AW-1:0] ctx_start_reg     [0:1];
  reg                    ctx_c_in_reg      [0:1];
  reg                    ctx_steps_reg     [0:1];
  reg                    ctx_to_fp_reg     [0:1];
  reg  [    RING_AW-1:0] ctx_ring_reg      [0:1];
  reg  [ROW_WORDS_W-1:0] ctx_ring_words_reg[0:1];

  // accumulator words
  wire                   word_valid;
  wire                   word_pop;
  wire [  WORD_IN_W-1:0] word_head;

  bmx_fifo #(
      .WIDTH(WORD_IN_W),
      .DEPTH(2),
      .PTR_W(1)
  ) u_word_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .flush  (flush),
      .s_valid(ep_valid),
      .s_ready(ep_ready),
      .s_data ({ep_job, ep_row[0], ep_word, ep_fp, ep_data}),
      .m_valid(word_valid),
      .m_ready(word_pop),
      .m_data (word_head),
      /* verilator lint_off PINCONNECTEMPTY */
      // occupancy is not needed
      .level  ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  wire [ JOB_W-1:0] wh_job;
  wire              wh_ctx;
  wire [WORD_W-1:0] wh_word;
  wire              wh_fp;
  wire [DATA_W-1:0] wh_data;

  assign {wh_job, wh_ctx, wh_word, wh_fp, wh_data} = word_head;

  wire [SIZE_W-1:0] wh_size = ctx_size_reg[wh_ctx];
  wire wh_needed = (wh_word <= ctx_need_reg[wh_ctx]);
  wire wh_final = (wh_word == ctx_need_reg[wh_ctx]);

  // ring word of this accumulator word, shared by two or four words of a narrow format
  reg [RING_WORDS-1:0] ring_valid_reg;
  reg [WORD_W-1:0] wh_ring_word;
  reg [PART_W-1:0] wh_c_part;
  reg wh_ring_done;

  always @(*) begin
    case (wh_size)
      SIZE_BYTE: begin
        wh_ring_word = wh_word >> PART_W;
        wh_c_part    = wh_word[PART_W-1:0];
        wh_ring_done = &wh_word[PART_W-1:0];
      end
      SIZE_HALF: begin
        wh_ring_word = wh_word >> 1;
        wh_c_part    = {1'b0, wh_word[0]};
        wh_ring_done = wh_word[0];
      end
      default: begin
        wh_ring_word = wh_word;
        wh_c_part    = {PART_W{1'b0}};
        wh_ring_done = 1'b1;
      end
    endcase
  end

  wire [RING_AW-1:0] wh_ring = ctx_ring_reg[wh_ctx] + {{(RING_AW - WORD_W) {1'b0}}, wh_ring_word};
  wire wh_c_use = ctx_c_in_reg[wh_ctx] && wh_needed;
  wire wh_c_ready = !wh_c_use || ring_valid_reg[wh_ring];

  // conversion latency by job: words that need no scale, bias or c input skip
  // those steps, and integer words that stay integers skip the fp32
  // conversion too. A word waits until it would leave after every word ahead
  // of it, so words leave in order and one per cycle.
  wire wh_steps = ctx_steps_reg[wh_ctx];
  wire wh_direct = !wh_steps && !wh_fp && !ctx_to_fp_reg[wh_ctx];
  wire [LAT_W-1:0] wh_latency = wh_steps ? LAT_STEPS : wh_direct ? LAT_DIRECT : LAT_CONVERT;
  reg [LAT_W-1:0] lat_left_reg;
  wire wh_in_order = (wh_latency > lat_left_reg);

  wire wh_poisoned = poison[wh_job];
  assign word_pop = word_valid && (wh_poisoned || (ctx_active_reg[wh_ctx] && wh_c_ready &&
      wh_in_order));
  wire word_use = word_valid && !wh_poisoned && ctx_active_reg[wh_ctx] && wh_c_ready && wh_in_order;
  wire word_enter = word_use && wh_needed;

  // a direct word meets the output stages in its own cycle, so their input
  // is switched from the order check alone, which leaves no other word there;
  // the full entry condition would add the ring lookup to that path
  wire direct_path = word_valid && wh_direct && (lat_left_reg < LAT_DIRECT);

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      lat_left_reg <= {LAT_W{1'b0}};
    end else if (word_enter) begin
      lat_left_reg <= wh_latency - 1'b1;
    end else if (lat_left_reg != {LAT_W{1'b0}}) begin
      lat_left_reg <= lat_left_reg - 1'b1;
    end
  end

  wire ring_write = rw_valid && (rw_dest == `BMX_DEST_C_IN);
  wire ring_clear = word_use && wh_c_use && (wh_ring_done || wh_final);

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      ring_valid_reg <= {RING_WORDS{1'b0}};
    end else begin
      if (ring_clear) begin
        ring_valid_reg[wh_ring] <= 1'b0;
      end
      if (ring_write) begin
        ring_valid_reg[rw_addr[RING_AW-1:0]] <= 1'b1;
      end
    end
  end
  wire wh_row_end = (wh_word == ctx_drain_reg[wh_ctx]);
  wire wh_first = (wh_word == {WORD_W{1'b0}});
  reg [OFFSET_W-1:0] wh_word_offset;

  always @(*) begin
    case (wh_size)
      SIZE_BYTE: wh_word_offset = {wh_word[PART_W-1:0], {LANE_W{1'b0}}};
      SIZE_HALF: wh_word_offset = {wh_word[0], {(LANE_W + 1) {1'b0}}};
      default:   wh_word_offset = {OFFSET_W{1'b0}};
    endcase
  end

  wire [OFFSET_W-1:0] wh_offset = ctx_offset_reg[wh_ctx] + wh_word_offset;
  wire [LANES-1:0] wh_lanes = wh_final ? ~({LANES{1'b1}} << ctx_lanes_reg[wh_ctx] << 1) : {LANES{1'b1}};

  always @(posedge clk) begin : ctx_active_update
    integer c;
    if (!rst_n || flush) begin
      for (c = 0; c < 2; c = c + 1) begin
        ctx_active_reg[c] <= 1'b0;
      end
    end else begin
      for (c = 0; c < 2; c = c + 1) begin
        if (pre_go && (pre_ctx_reg == c[0])) begin
          ctx_active_reg[c] <= 1'b1;
        end else if (word_use && wh_row_end && (wh_ctx == c[0])) begin
          ctx_active_reg[c] <= 1'b0;
        end else if (poison[ctx_job_reg[c]]) begin
          ctx_active_reg[c] <= 1'b0;
        end
      end
    end
  end

  // the latency class of a row's words, fixed when the row starts
  wire pre_steps = scale_en_reg[pre_job_reg] || bias_en_reg[pre_job_reg] || c_in_reg[pre_job_reg];

  always @(posedge clk) begin
    if (pre_go) begin
      ctx_job_reg[pre_ctx_reg]    <= pre_job_reg;
      ctx_offset_reg[pre_ctx_reg] <= pre_addr_reg[OFFSET_W-1:0];
      ctx_size_reg[pre_ctx_reg]   <= pre_size_reg;
      ctx_need_reg[pre_ctx_reg]   <= pre_need_reg;
      ctx_drain_reg[pre_ctx_reg]  <= pre_drain_reg;
      ctx_lanes_reg[pre_ctx_reg]  <= pre_lanes_reg;
      ctx_start_reg[pre_ctx_reg]  <= row_start;
      ctx_c_in_reg[pre_ctx_reg]   <= pre_c_in_reg;
      ctx_steps_reg[pre_ctx_reg]  <= pre_steps;
      ctx_to_fp_reg[pre_ctx_reg]  <= to_fp_reg[pre_job_reg];
      ctx_ring_reg[pre_ctx_reg]   <= ring_read_ptr_reg;
      ctx_ring_words_reg[pre_ctx_reg] <= pre_ring_words_reg;
    end
  end

  // ring and vector reads follow the word down the pipeline
  reg [STEP_W-1:0] step_reg[0:RING_READ+1];
  wire [STEP_W-1:0] step_in = {
    wh_fp,
    wh_job,
    wh_size,
    word_use && wh_c_use,
    wh_ring,
    wh_c_part,
    word_use && wh_c_use && wh_final,
    ctx_ring_words_reg[wh_ctx],
    wh_word
  };

  always @(posedge clk) begin : step_update
    integer t;
    if (!rst_n || flush) begin
      for (t = 0; t < RING_READ + 2; t = t + 1) begin
        step_reg[t] <= {STEP_W{1'b0}};
      end
    end else begin
      step_reg[0] <= step_in;
      for (t = 1; t < RING_READ + 2; t = t + 1) begin
        step_reg[t] <= step_reg[t-1];
      end
    end
  end

  wire [VEC_AW-1:0] scale_addr = step_reg[SCALE_READ][VEC_AW-1:0];
  wire [VEC_AW-1:0] bias_addr = step_reg[BIAS_READ][VEC_AW-1:0];
  wire ring_read = step_reg[RING_READ][STEP_USE];
  wire [RING_AW-1:0] ring_addr = step_reg[RING_READ][STEP_RING+:RING_AW];
  wire ring_release = step_reg[RING_READ][STEP_RELEASE];
  wire [ROW_WORDS_W-1:0] ring_release_words = step_reg[RING_READ][STEP_WORDS+:ROW_WORDS_W];
  wire [PART_W-1:0] c_part = step_reg[RING_READ+1][STEP_PART+:PART_W];

  // c input ring and column vectors
  wire [DATA_W-1:0] ring_data;
  wire [DATA_W-1:0] scale_data;
  wire [DATA_W-1:0] bias_data;

  bmx_ram_1r1w #(
      .WORDS (RING_WORDS),
      .WIDTH (DATA_W),
      .ADDR_W(RING_AW)
  ) u_ring (
      .clk    (clk),
      .wr_en  (ring_write),
      .wr_addr(rw_addr[RING_AW-1:0]),
      .wr_data(rw_data),
      .rd_en  (ring_read),
      .rd_addr(ring_addr),
      .rd_data(ring_data)
  );

  bmx_ram_1r1w #(
      .WORDS (VEC_WORDS),
      .WIDTH (DATA_W),
      .ADDR_W(VEC_AW)
  ) u_scale (
      .clk    (clk),
      .wr_en  (vector_write && !rw_addr[VEC_AW]),
      .wr_addr(rw_addr[VEC_AW-1:0]),
      .wr_data(rw_data),
      .rd_en  (1'b1),
      .rd_addr(scale_addr),
      .rd_data(scale_data)
  );

  bmx_ram_1r1w #(
      .WORDS (VEC_WORDS),
      .WIDTH (DATA_W),
      .ADDR_W(VEC_AW)
  ) u_bias (
      .clk    (clk),
      .wr_en  (vector_write && rw_addr[VEC_AW]),
      .wr_addr(rw_addr[VEC_AW-1:0]),
      .wr_data(rw_data),
      .rd_en  (1'b1),
      .rd_addr(bias_addr),
      .rd_data(bias_data)
  );

  reg cin_free_valid_reg;
  reg [ROW_WORDS_W-1:0] cin_free_words_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      cin_free_valid_reg <= 1'b0;
    end else begin
      cin_free_valid_reg <= ring_release;
    end
  end

  always @(posedge clk) begin
    cin_free_words_reg <= ring_release_words;
  end

  assign cin_free_valid = cin_free_valid_reg;
  assign cin_free_words = cin_free_words_reg;

  // c elements of each lane, picked from the ring word by format
  wire [JOB_W-1:0] c_job = step_reg[RING_READ+1][STEP_JOB+:JOB_W];
  wire [SIZE_W-1:0] c_size = step_reg[RING_READ+1][STEP_SIZE+:SIZE_W];
  wire c_acc_fp = step_reg[RING_READ+1][STEP_FP];

  // conversion lanes
  wire [DATA_W-1:0] lane_out;

  genvar l;
  generate
    for (l = 0; l < LANES; l = l + 1) begin : g_lane
      wire [BYTE_W-1:0] c_byte = ring_data[LANES*BYTE_W*c_part+BYTE_W*l+:BYTE_W];
      wire [HALF_W-1:0] c_half = ring_data[LANES*HALF_W*c_part[0]+HALF_W*l+:HALF_W];
      reg  [ ACC_W-1:0] c_bits;
      wire [ ACC_W-1:0] c_value;

      always @(*) begin
        case (c_size)
          SIZE_BYTE: c_bits = {{(ACC_W - BYTE_W) {1'b0}}, c_byte};
          SIZE_HALF: c_bits = {{(ACC_W - HALF_W) {1'b0}}, c_half};
          default:   c_bits = ring_data[ACC_W*l+:ACC_W];
        endcase
      end

      bmx_epi_c_convert u_c_convert (
          .clk       (clk),
          .in_bits   (c_bits),
          .in_out_fmt(out_fmt_reg[c_job]),
          .in_to_fp  (c_acc_fp || to_fp_reg[c_job]),
          .out_value (c_value)
      );

      bmx_epi_convert u_convert (
          .clk          (clk),
          .in_value     (wh_data[ACC_W*l+:ACC_W]),
          .in_fp        (wh_fp),
          .in_to_fp     (to_fp_reg[wh_job]),
          .in_out_fmt   (out_fmt_reg[wh_job]),
          .in_relu      (relu_reg[wh_job]),
          .in_scale_en  (scale_en_reg[wh_job]),
          .in_bias_en   (bias_en_reg[wh_job]),
          .in_c_en      (c_in_reg[wh_job]),
          .in_skip_steps(word_enter && !wh_steps),
          .in_skip_fp   (direct_path),
          .scale        (scale_data[ACC_W*l+:ACC_W]),
          .bias         (bias_data[ACC_W*l+:ACC_W]),
          .c_value      (c_value),
          .out_value    (lane_out[ACC_W*l+:ACC_W])
      );
    end
  endgenerate

  // word bookkeeping alongside the lanes, entered where the word's latency
  // leaves it
  reg [META_W-1:0] meta_reg[0:LAT_STEPS-1];
  wire [META_W-1:0] meta_in = {
    word_enter,
    wh_ctx,
    wh_first,
    wh_final,
    wh_lanes,
    wh_offset,
    wh_size,
    wh_job,
    ctx_start_reg[wh_ctx]
  };
  wire [META_W-2:0] meta_fields = meta_in[META_W-2:0];

  always @(posedge clk) begin : meta_update
    integer k;
    if (!rst_n || flush) begin
      for (k = 0; k < LAT_STEPS; k = k + 1) begin
        meta_reg[k] <= {META_W{1'b0}};
      end
    end else begin
      meta_reg[0] <= {word_enter && wh_steps, meta_fields};
      for (k = 1; k < LAT_STEPS; k = k + 1) begin
        meta_reg[k] <= meta_reg[k-1];
      end
      if (word_enter && !wh_steps && !wh_direct) begin
        meta_reg[CONVERT_AT] <= meta_in;
      end
      if (word_enter && wh_direct) begin
        meta_reg[DIRECT_AT] <= meta_in;
      end
    end
  end

  wire                cv_valid;
  wire                cv_ctx;
  wire                cv_first;
  wire                cv_final;
  wire [   LANES-1:0] cv_lanes;
  wire [OFFSET_W-1:0] cv_offset;
  wire [  SIZE_W-1:0] cv_size;
  wire [   JOB_W-1:0] cv_job;
  wire [STAGE_AW-1:0] cv_start;

  assign {cv_valid, cv_ctx, cv_first, cv_final, cv_lanes, cv_offset, cv_size, cv_job,
          cv_start} = meta_reg[LAT_STEPS-1];

  // byte packing and alignment to the beat grid
  reg [DATA_W-1:0] cv_bytes;
  reg [STRB_W-1:0] cv_mask;

  always @(*) begin : cv_bytes_logic
    integer e;
    cv_bytes = {DATA_W{1'b0}};
    cv_mask  = {STRB_W{1'b0}};
    for (e = 0; e < LANES; e = e + 1) begin
      case (cv_size)
        SIZE_BYTE: begin
          cv_bytes[BYTE_W*e+:BYTE_W] = lane_out[ACC_W*e+:BYTE_W];
          cv_mask[e]                 = cv_lanes[e];
        end
        SIZE_HALF: begin
          cv_bytes[HALF_W*e+:HALF_W] = lane_out[ACC_W*e+:HALF_W];
          cv_mask[HALF_BYTES*e+:HALF_BYTES] = {HALF_BYTES{cv_lanes[e]}};
        end
        default: begin
          cv_bytes[ACC_W*e+:ACC_W] = lane_out[ACC_W*e+:ACC_W];
          cv_mask[WORD_BYTES*e+:WORD_BYTES] = {WORD_BYTES{cv_lanes[e]}};
        end
      endcase
    end
  end

  wire [2*DATA_W-1:0] cv_window = {{DATA_W{1'b0}}, cv_bytes} << {cv_offset, {BYTE_SHIFT{1'b0}}};
  wire [2*STRB_W-1:0] cv_window_mask = {{STRB_W{1'b0}}, cv_mask} << cv_offset;
  wire                cv_cross = ({1'b0, cv_offset} + (BYTE_WORD_BYTES << cv_size)) > LAST_OFFSET;

  reg                 pk_valid_reg;
  reg                 pk_ctx_reg;
  reg                 pk_first_reg;
  reg                 pk_final_reg;
  reg                 pk_cross_reg;
  reg  [   JOB_W-1:0] pk_job_reg;
  reg  [STAGE_AW-1:0] pk_start_reg;
  reg  [2*DATA_W-1:0] pk_window_reg;
  reg  [2*STRB_W-1:0] pk_mask_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      pk_valid_reg <= 1'b0;
    end else begin
      pk_valid_reg <= cv_valid;
    end
  end

  always @(posedge clk) begin
    pk_ctx_reg    <= cv_ctx;
    pk_first_reg  <= cv_first;
    pk_final_reg  <= cv_final;
    pk_cross_reg  <= cv_cross;
    pk_job_reg    <= cv_job;
    pk_start_reg  <= cv_start;
    pk_window_reg <= cv_window;
    pk_mask_reg   <= cv_window_mask;
  end

  // beat assembly, one partial beat per context
  reg [DATA_W-1:0] asm_data_reg[0:1];
  reg [STRB_W-1:0] asm_strb_reg[0:1];
  reg [STAGE_AW-1:0] asm_slot_reg[0:1];

  wire [DATA_W-1:0] pk_base_data = pk_first_reg ? {DATA_W{1'b0}} : asm_data_reg[pk_ctx_reg];
  wire [STRB_W-1:0] pk_base_strb = pk_first_reg ? {STRB_W{1'b0}} : asm_strb_reg[pk_ctx_reg];
  wire [STAGE_AW-1:0] pk_slot = pk_first_reg ? pk_start_reg : asm_slot_reg[pk_ctx_reg];
  wire [STRB_W-1:0] pk_low_mask = pk_mask_reg[STRB_W-1:0];
  wire [STRB_W-1:0] pk_high_mask = pk_mask_reg[2*STRB_W-1:STRB_W];
  reg [DATA_W-1:0] pk_merged;

  always @(*) begin : pk_merged_logic
    integer n;
    for (n = 0; n < STRB_W; n = n + 1) begin
      pk_merged[BYTE_W*n+:BYTE_W] = pk_low_mask[n] ? pk_window_reg[BYTE_W*n+:BYTE_W] :
          pk_base_data[BYTE_W*n+:BYTE_W];
    end
  end

  wire pk_live = pk_valid_reg && !poison[pk_job_reg];
  wire pk_write = pk_live && (pk_final_reg || pk_cross_reg);
  wire pk_spill = pk_live && pk_final_reg && (pk_high_mask != {STRB_W{1'b0}});

  always @(posedge clk) begin
    if (pk_live && !pk_final_reg) begin
      if (pk_cross_reg) begin
        asm_data_reg[pk_ctx_reg] <= pk_window_reg[2*DATA_W-1:DATA_W];
        asm_strb_reg[pk_ctx_reg] <= pk_high_mask;
        asm_slot_reg[pk_ctx_reg] <= pk_slot + 1'b1;
      end else begin
        asm_data_reg[pk_ctx_reg] <= pk_merged;
        asm_strb_reg[pk_ctx_reg] <= pk_base_strb | pk_low_mask;
        asm_slot_reg[pk_ctx_reg] <= pk_slot;
      end
    end
  end

  // staging and bursts
  wire burst_idle;
  /* verilator lint_off UNUSEDSIGNAL */
  // free space is observed by the bound checker
  wire [`BMX_STAGE_AW:0] free_beats;
  /* verilator lint_on UNUSEDSIGNAL */

  bmx_epi_burst u_burst (
      .clk        (clk),
      .rst_n      (rst_n),
      .poison     (poison),
      .flush      (flush),
      .row_push   (pre_go),
      .row_job    (pre_job_reg),
      .row_beat   (pre_addr_reg[ADDR_W-1:OFFSET_W]),
      .row_beats  (pre_beats_reg),
      .row_last   (pre_last_reg),
      .row_merge  (pre_merge),
      .row_room   (row_room),
      .row_start  (row_start),
      .free_beats (free_beats),
      .first_en   (pk_write),
      .first_slot (pk_slot),
      .first_data (pk_merged),
      .first_strb (pk_base_strb | pk_low_mask),
      .second_en  (pk_spill),
      .second_data(pk_window_reg[2*DATA_W-1:DATA_W]),
      .second_strb(pk_high_mask),
      .wq_valid   (wq_valid),
      .wq_ready   (wq_ready),
      .wq_addr    (wq_addr),
      .wq_len     (wq_len),
      .wq_job     (wq_job),
      .wq_drop    (wq_drop),
      .wd_valid   (wd_valid),
      .wd_ready   (wd_ready),
      .wd_data    (wd_data),
      .wd_strb    (wd_strb),
      .st_done    (st_done),
      .st_done_job(st_done_job),
      .burst_idle (burst_idle)
  );

  reg pipe_busy;

  always @(*) begin : pipe_busy_logic
    integer k;
    pipe_busy = pk_valid_reg;
    for (k = 0; k < LAT_STEPS; k = k + 1) begin
      pipe_busy = pipe_busy || meta_reg[k][META_W-1];
    end
  end

  assign vec_idle = !seg_head_valid && !pre_valid_reg && !ctx_active_reg[0] && !ctx_active_reg[1] &&
      !pipe_busy;

  assign epi_idle = !seg_head_valid && !pre_valid_reg && !word_valid && !ctx_active_reg[0] &&
      !ctx_active_reg[1] && !pipe_busy && burst_idle;

endmodule
