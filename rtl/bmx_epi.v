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
  localparam OFFSET_W = `BMX_BEAT_OFFSET_W;
  localparam WORD_W = `BMX_ACC_AW;
  localparam STAGE_AW = `BMX_STAGE_AW;
  localparam OUT_FMT_W = `BMX_OUT_FMT_W;
  localparam SIZE_W = `BMX_SIZE_W;
  localparam PART_W = OFFSET_W - LANE_W;
  localparam [SIZE_W-1:0] SIZE_BYTE = `BMX_SIZE_BYTE;
  localparam [SIZE_W-1:0] SIZE_HALF = `BMX_SIZE_HALF;
  localparam [SIZE_W-1:0] SIZE_WORD = `BMX_SIZE_WORD;
  localparam BYTE_W = 8;
  localparam HALF_W = 2 * BYTE_W;
  localparam RING_AW = `BMX_CIN_AW;
  localparam ROW_WORDS_W = `BMX_ROW_BEATS_W;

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

  // c input ring and column vector writes
  wire                   vector_write = rw_valid && (rw_dest == `BMX_DEST_VECTOR);
  wire                   ring_write = rw_valid && (rw_dest == `BMX_DEST_C_IN);

  // segments
  wire                   seg_queued;
  wire [      JOB_W-1:0] sq_job;
  wire                   pre_valid;
  wire                   pre_go;
  wire [      JOB_W-1:0] pre_job;
  wire [     ADDR_W-1:0] pre_addr;
  wire                   pre_ctx;
  wire                   pre_last;
  wire                   pre_merge;
  wire                   pre_share;
  wire [     SIZE_W-1:0] pre_size;
  wire [ROW_WORDS_W-1:0] pre_beats;
  wire [     WORD_W-1:0] pre_need;
  wire [     WORD_W-1:0] pre_drain;
  wire [     LANE_W-1:0] pre_lanes;
  wire                   pre_c_in;
  wire [ROW_WORDS_W-1:0] pre_ring_words;
  wire [    RING_AW-1:0] ring_read_ptr;
  wire                   row_room;
  wire [   STAGE_AW-1:0] row_start;

  // accumulator words
  wire                   word_valid;
  wire [            1:0] ctx_active;
  wire [      JOB_W-1:0] wh_job;
  wire                   wh_fp;
  wire [     DATA_W-1:0] wh_data;
  wire                   word_enter;
  wire                   wh_steps;
  wire                   wh_direct;
  wire                   direct_path;
  wire                   ring_use;
  wire [    RING_AW-1:0] wh_ring;
  wire [     PART_W-1:0] ring_part;
  wire                   ring_release;
  wire [ROW_WORDS_W-1:0] ring_words;
  wire [     WORD_W-1:0] wh_word;
  wire [     SIZE_W-1:0] wh_size;
  wire                   wh_ctx;
  wire                   wh_first;
  wire                   wh_final;
  wire [      LANES-1:0] wh_lanes;
  wire [   OFFSET_W-1:0] wh_offset;
  wire [   STAGE_AW-1:0] wh_start;

  // ring and vector reads
  wire [     DATA_W-1:0] ring_data;
  wire [     DATA_W-1:0] scale_data;
  wire [     DATA_W-1:0] bias_data;
  wire [     PART_W-1:0] c_part;
  wire [      JOB_W-1:0] c_job;
  wire [     SIZE_W-1:0] c_size;
  wire                   c_acc_fp;

  // packed beats
  wire                   first_en;
  wire [   STAGE_AW-1:0] first_slot;
  wire [     DATA_W-1:0] first_data;
  wire [     STRB_W-1:0] first_strb;
  wire                   second_en;
  wire [     DATA_W-1:0] second_data;
  wire [     STRB_W-1:0] second_strb;
  wire                   pipe_busy;

  // segment queue and row start
  bmx_epi_segment u_segment (
      .clk           (clk),
      .rst_n         (rst_n),
      .poison        (poison),
      .flush         (flush),
      .seg_valid     (seg_valid),
      .seg_ready     (seg_ready),
      .seg_job       (seg_job),
      .seg_addr      (seg_addr),
      .seg_bytes     (seg_bytes),
      .seg_parity    (seg_row[0]),
      .seg_last      (seg_last),
      .seg_vector    (seg_vector),
      .seg_queued    (seg_queued),
      .sq_job        (sq_job),
      .sq_size       (size_reg[sq_job]),
      .sq_c_in       (c_in_reg[sq_job]),
      .sq_scale_en   (scale_en_reg[sq_job]),
      .sq_bias_en    (bias_en_reg[sq_job]),
      .vector_write  (vector_write),
      .ctx_active    (ctx_active),
      .row_room      (row_room),
      .pre_valid     (pre_valid),
      .pre_go        (pre_go),
      .pre_job       (pre_job),
      .pre_addr      (pre_addr),
      .pre_ctx       (pre_ctx),
      .pre_last      (pre_last),
      .pre_merge     (pre_merge),
      .pre_share     (pre_share),
      .pre_size      (pre_size),
      .pre_beats     (pre_beats),
      .pre_need      (pre_need),
      .pre_drain     (pre_drain),
      .pre_lanes     (pre_lanes),
      .pre_c_in      (pre_c_in),
      .pre_ring_words(pre_ring_words),
      .ring_read_ptr (ring_read_ptr)
  );

  // the latency class of a row's words, fixed when the row starts
  wire pre_steps = scale_en_reg[pre_job] || bias_en_reg[pre_job] || c_in_reg[pre_job];

  // row contexts and accumulator words
  bmx_epi_word u_word (
      .clk            (clk),
      .rst_n          (rst_n),
      .poison         (poison),
      .flush          (flush),
      .ep_valid       (ep_valid),
      .ep_ready       (ep_ready),
      .ep_job         (ep_job),
      .ep_parity      (ep_row[0]),
      .ep_word        (ep_word),
      .ep_fp          (ep_fp),
      .ep_data        (ep_data),
      .word_valid     (word_valid),
      .ring_write     (ring_write),
      .ring_write_addr(rw_addr[RING_AW-1:0]),
      .pre_go         (pre_go),
      .pre_job        (pre_job),
      .pre_offset     (pre_addr[OFFSET_W-1:0]),
      .pre_ctx        (pre_ctx),
      .pre_size       (pre_size),
      .pre_need       (pre_need),
      .pre_drain      (pre_drain),
      .pre_lanes      (pre_lanes),
      .pre_c_in       (pre_c_in),
      .pre_steps      (pre_steps),
      .pre_to_fp      (to_fp_reg[pre_job]),
      .pre_ring_words (pre_ring_words),
      .ring_read_ptr  (ring_read_ptr),
      .row_start      (row_start),
      .ctx_active     (ctx_active),
      .wh_job         (wh_job),
      .wh_fp          (wh_fp),
      .wh_data        (wh_data),
      .word_enter     (word_enter),
      .wh_steps       (wh_steps),
      .wh_direct      (wh_direct),
      .direct_path    (direct_path),
      .ring_use       (ring_use),
      .wh_ring        (wh_ring),
      .ring_part      (ring_part),
      .ring_release   (ring_release),
      .ring_words     (ring_words),
      .wh_word        (wh_word),
      .wh_size        (wh_size),
      .wh_ctx         (wh_ctx),
      .wh_first       (wh_first),
      .wh_final       (wh_final),
      .wh_lanes       (wh_lanes),
      .wh_offset      (wh_offset),
      .wh_start       (wh_start)
  );

  // c input ring and column vectors
  bmx_epi_read u_read (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (flush),
      .in_fp          (wh_fp),
      .in_job         (wh_job),
      .in_size        (wh_size),
      .in_ring_use    (ring_use),
      .in_ring        (wh_ring),
      .in_ring_part   (ring_part),
      .in_ring_release(ring_release),
      .in_ring_words  (ring_words),
      .in_word        (wh_word),
      .ring_write     (ring_write),
      .vector_write   (vector_write),
      .rw_addr        (rw_addr),
      .rw_data        (rw_data),
      .ring_data      (ring_data),
      .scale_data     (scale_data),
      .bias_data      (bias_data),
      .c_part         (c_part),
      .c_job          (c_job),
      .c_size         (c_size),
      .c_acc_fp       (c_acc_fp),
      .cin_free_valid (cin_free_valid),
      .cin_free_words (cin_free_words)
  );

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

  // byte packing and beat assembly
  bmx_epi_pack u_pack (
      .clk        (clk),
      .rst_n      (rst_n),
      .poison     (poison),
      .flush      (flush),
      .in_enter   (word_enter),
      .in_steps   (wh_steps),
      .in_direct  (wh_direct),
      .in_ctx     (wh_ctx),
      .in_first   (wh_first),
      .in_final   (wh_final),
      .in_lanes   (wh_lanes),
      .in_offset  (wh_offset),
      .in_size    (wh_size),
      .in_job     (wh_job),
      .in_start   (wh_start),
      .lane_out   (lane_out),
      .first_en   (first_en),
      .first_slot (first_slot),
      .first_data (first_data),
      .first_strb (first_strb),
      .second_en  (second_en),
      .second_data(second_data),
      .second_strb(second_strb),
      .busy       (pipe_busy)
  );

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
      .row_job    (pre_job),
      .row_beat   (pre_addr[ADDR_W-1:OFFSET_W]),
      .row_beats  (pre_beats),
      .row_last   (pre_last),
      .row_merge  (pre_merge),
      .row_share  (pre_share),
      .row_room   (row_room),
      .row_start  (row_start),
      .free_beats (free_beats),
      .first_en   (first_en),
      .first_slot (first_slot),
      .first_data (first_data),
      .first_strb (first_strb),
      .second_en  (second_en),
      .second_data(second_data),
      .second_strb(second_strb),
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

  assign vec_idle = !seg_queued && !pre_valid && !ctx_active[0] && !ctx_active[1] && !pipe_busy;

  assign epi_idle = !seg_queued && !pre_valid && !word_valid && !ctx_active[0] && !ctx_active[1] &&
      !pipe_busy && burst_idle;

endmodule
