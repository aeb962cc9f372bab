`include "bmx_defs.vh"

module bmx_epi_word (
    input wire clk,
    input wire rst_n,

    input wire [`BMX_JOBS-1:0] poison,
    input wire                 flush,

    // accumulator words
    input  wire                   ep_valid,
    output wire                   ep_ready,
    input  wire [ `BMX_JOB_W-1:0] ep_job,
    input  wire                   ep_parity,
    input  wire [`BMX_ACC_AW-1:0] ep_word,
    input  wire                   ep_fp,
    input  wire [`BMX_DATA_W-1:0] ep_data,
    output wire                   word_valid,

    // c input ring words written
    input wire                   ring_write,
    input wire [`BMX_CIN_AW-1:0] ring_write_addr,

    // row start, with one active bit per row parity
    input  wire                                          pre_go,
    input  wire [                        `BMX_JOB_W-1:0] pre_job,
    input  wire [                `BMX_BEAT_OFFSET_W-1:0] pre_offset,
    input  wire                                          pre_ctx,
    input  wire [                       `BMX_SIZE_W-1:0] pre_size,
    input  wire [                       `BMX_ACC_AW-1:0] pre_need,
    input  wire [                       `BMX_ACC_AW-1:0] pre_drain,
    input  wire [$clog2(`BMX_DATA_W / `BMX_ACC_W) - 1:0] pre_lanes,
    input  wire                                          pre_c_in,
    input  wire                                          pre_steps,
    input  wire                                          pre_to_fp,
    input  wire [                  `BMX_ROW_BEATS_W-1:0] pre_ring_words,
    input  wire [                       `BMX_CIN_AW-1:0] ring_read_ptr,
    input  wire [                     `BMX_STAGE_AW-1:0] row_start,
    output wire [                                   1:0] ctx_active,

    // word at the head of the queue
    output wire [ `BMX_JOB_W-1:0] wh_job,
    output wire                   wh_fp,
    output wire [`BMX_DATA_W-1:0] wh_data,
    output wire                   word_enter,
    output wire                   wh_steps,
    output wire                   wh_direct,
    output wire                   direct_path,

    // c input ring and column vector reads
    output wire                                                           ring_use,
    output wire [                                        `BMX_CIN_AW-1:0] wh_ring,
    output wire [`BMX_BEAT_OFFSET_W-$clog2(`BMX_DATA_W / `BMX_ACC_W)-1:0] ring_part,
    output wire                                                           ring_release,
    output wire [                                   `BMX_ROW_BEATS_W-1:0] ring_words,
    output wire [                                        `BMX_ACC_AW-1:0] wh_word,
    output wire [                                        `BMX_SIZE_W-1:0] wh_size,

    // bookkeeping that travels beside the lanes
    output wire                                  wh_ctx,
    output wire                                  wh_first,
    output wire                                  wh_final,
    output wire [`BMX_DATA_W / `BMX_ACC_W - 1:0] wh_lanes,
    output wire [        `BMX_BEAT_OFFSET_W-1:0] wh_offset,
    output wire [             `BMX_STAGE_AW-1:0] wh_start
);

  localparam JOB_W = `BMX_JOB_W;
  localparam DATA_W = `BMX_DATA_W;
  localparam LANES = DATA_W / `BMX_ACC_W;
  localparam LANE_W = $clog2(LANES);
  localparam OFFSET_W = `BMX_BEAT_OFFSET_W;
  localparam WORD_W = `BMX_ACC_AW;
  localparam STAGE_AW = `BMX_STAGE_AW;
  localparam SIZE_W = `BMX_SIZE_W;
  localparam PART_W = OFFSET_W - LANE_W;
  localparam [SIZE_W-1:0] SIZE_BYTE = `BMX_SIZE_BYTE;
  localparam [SIZE_W-1:0] SIZE_HALF = `BMX_SIZE_HALF;
  localparam WORD_IN_W = JOB_W + 1 + WORD_W + 1 + DATA_W;
  localparam LAT_W = 5;
  localparam [LAT_W-1:0] LAT_STEPS = 23;
  localparam [LAT_W-1:0] LAT_CONVERT = 5;
  localparam [LAT_W-1:0] LAT_DIRECT = 2;
  localparam RING_AW = `BMX_CIN_AW;
  localparam RING_WORDS = 1 << RING_AW;
  localparam ROW_WORDS_W = `BMX_ROW_BEATS_W;

  // row contexts, one per row parity
  reg                    ctx_active_reg    [0:1];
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
      .s_data ({ep_job, ep_parity, ep_word, ep_fp, ep_data}),
      .m_valid(word_valid),
      .m_ready(word_pop),
      .m_data (word_head),
      /* verilator lint_off PINCONNECTEMPTY */
      // occupancy is not needed
      .level  ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign {wh_job, wh_ctx, wh_word, wh_fp, wh_data} = word_head;

  assign wh_size = ctx_size_reg[wh_ctx];
  wire wh_needed = (wh_word <= ctx_need_reg[wh_ctx]);
  assign wh_final = (wh_word == ctx_need_reg[wh_ctx]);

  // ring word of this accumulator word, shared by two or four words of a narrow format
  reg [RING_WORDS-1:0] ring_valid_reg;
  reg [WORD_W-1:0] wh_ring_word;
  reg [PART_W-1:0] wh_c_part;
  reg wh_ring_done;

  always @(*) begin
    case (wh_size)
      SIZE_BYTE: begin
        wh_ring_word = wh_word >> PART_W;
        wh_c_part = wh_word[PART_W-1:0];
        wh_ring_done = &wh_word[PART_W-1:0];
      end
      SIZE_HALF: begin
        wh_ring_word = wh_word >> 1;
        wh_c_part = {1'b0, wh_word[0]};
        wh_ring_done = wh_word[0];
      end
      default: begin
        wh_ring_word = wh_word;
        wh_c_part = {PART_W{1'b0}};
        wh_ring_done = 1'b1;
      end
    endcase
  end

  assign wh_ring = ctx_ring_reg[wh_ctx] + {{(RING_AW - WORD_W) {1'b0}}, wh_ring_word};
  wire wh_c_use = ctx_c_in_reg[wh_ctx] && wh_needed;
  wire wh_c_ready = !wh_c_use || ring_valid_reg[wh_ring];

  // conversion latency by job: words that need no scale, bias or c input skip
  // those steps, and integer words that stay integers skip the fp32
  // conversion too. A word waits until it would leave after every word ahead
  // of it, so words leave in order and one per cycle.
  assign wh_steps  = ctx_steps_reg[wh_ctx];
  assign wh_direct = !wh_steps && !wh_fp && !ctx_to_fp_reg[wh_ctx];
  wire [LAT_W-1:0] wh_latency = wh_steps ? LAT_STEPS : wh_direct ? LAT_DIRECT : LAT_CONVERT;
  reg [LAT_W-1:0] lat_left_reg;
  wire wh_in_order = (wh_latency > lat_left_reg);

  wire wh_poisoned = poison[wh_job];
  assign word_pop = word_valid && (wh_poisoned || (ctx_active_reg[wh_ctx] && wh_c_ready &&
      wh_in_order));
  wire word_use = word_valid && !wh_poisoned && ctx_active_reg[wh_ctx] && wh_c_ready && wh_in_order;
  assign word_enter  = word_use && wh_needed;

  // a direct word meets the output stages in its own cycle, so their input
  // is switched from the order check alone, which leaves no other word there;
  // the full entry condition would add the ring lookup to that path
  assign direct_path = word_valid && wh_direct && (lat_left_reg < LAT_DIRECT);

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      lat_left_reg <= {LAT_W{1'b0}};
    end else if (word_enter) begin
      lat_left_reg <= wh_latency - 1'b1;
    end else if (lat_left_reg != {LAT_W{1'b0}}) begin
      lat_left_reg <= lat_left_reg - 1'b1;
    end
  end

  wire ring_clear = word_use && wh_c_use && (wh_ring_done || wh_final);

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      ring_valid_reg <= {RING_WORDS{1'b0}};
    end else begin
      if (ring_clear) begin
        ring_valid_reg[wh_ring] <= 1'b0;
      end
      if (ring_write) begin
        ring_valid_reg[ring_write_addr] <= 1'b1;
      end
    end
  end
  wire wh_row_end = (wh_word == ctx_drain_reg[wh_ctx]);
  assign wh_first = (wh_word == {WORD_W{1'b0}});
  reg [OFFSET_W-1:0] wh_word_offset;

  always @(*) begin
    case (wh_size)
      SIZE_BYTE: wh_word_offset = {wh_word[PART_W-1:0], {LANE_W{1'b0}}};
      SIZE_HALF: wh_word_offset = {wh_word[0], {(LANE_W + 1) {1'b0}}};
      default:   wh_word_offset = {OFFSET_W{1'b0}};
    endcase
  end

  assign wh_offset = ctx_offset_reg[wh_ctx] + wh_word_offset;
  assign wh_lanes  = wh_final ? ~({LANES{1'b1}} << ctx_lanes_reg[wh_ctx] << 1) : {LANES{1'b1}};

  always @(posedge clk) begin : ctx_active_update
    integer c;
    if (!rst_n || flush) begin
      for (c = 0; c < 2; c = c + 1) begin
        ctx_active_reg[c] <= 1'b0;
      end
    end else begin
      for (c = 0; c < 2; c = c + 1) begin
        if (pre_go && (pre_ctx == c[0])) begin
          ctx_active_reg[c] <= 1'b1;
        end else if (word_use && wh_row_end && (wh_ctx == c[0])) begin
          ctx_active_reg[c] <= 1'b0;
        end else if (poison[ctx_job_reg[c]]) begin
          ctx_active_reg[c] <= 1'b0;
        end
      end
    end
  end

  // row context, loaded when the row starts
  always @(posedge clk) begin
    if (pre_go) begin
      ctx_job_reg[pre_ctx]        <= pre_job;
      ctx_offset_reg[pre_ctx]     <= pre_offset;
      ctx_size_reg[pre_ctx]       <= pre_size;
      ctx_need_reg[pre_ctx]       <= pre_need;
      ctx_drain_reg[pre_ctx]      <= pre_drain;
      ctx_lanes_reg[pre_ctx]      <= pre_lanes;
      ctx_start_reg[pre_ctx]      <= row_start;
      ctx_c_in_reg[pre_ctx]       <= pre_c_in;
      ctx_steps_reg[pre_ctx]      <= pre_steps;
      ctx_to_fp_reg[pre_ctx]      <= pre_to_fp;
      ctx_ring_reg[pre_ctx]       <= ring_read_ptr;
      ctx_ring_words_reg[pre_ctx] <= pre_ring_words;
    end
  end

  assign ctx_active   = {ctx_active_reg[1], ctx_active_reg[0]};
  assign ring_part    = wh_c_part;
  assign ring_use     = word_use && wh_c_use;
  assign ring_release = word_use && wh_c_use && wh_final;
  assign ring_words   = ctx_ring_words_reg[wh_ctx];
  assign wh_start     = ctx_start_reg[wh_ctx];

endmodule
