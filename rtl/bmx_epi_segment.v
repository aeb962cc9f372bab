`include "bmx_defs.vh"

module bmx_epi_segment (
    input wire clk,
    input wire rst_n,

    input wire [`BMX_JOBS-1:0] poison,
    input wire                 flush,

    // segments from the address generator
    input  wire                    seg_valid,
    output wire                    seg_ready,
    input  wire [  `BMX_JOB_W-1:0] seg_job,
    input  wire [ `BMX_ADDR_W-1:0] seg_addr,
    input  wire [`BMX_BYTES_W-1:0] seg_bytes,
    input  wire                    seg_parity,
    input  wire                    seg_last,
    input  wire                    seg_vector,
    output wire                    seg_queued,

    // settings of the job at the queue head
    output wire [ `BMX_JOB_W-1:0] sq_job,
    input  wire [`BMX_SIZE_W-1:0] sq_size,
    input  wire                   sq_c_in,
    input  wire                   sq_scale_en,
    input  wire                   sq_bias_en,

    // row start conditions, with one active bit per row parity
    input wire       vector_write,
    input wire [1:0] ctx_active,
    input wire       row_room,

    // row at the head
    output wire                                          pre_valid,
    output wire                                          pre_go,
    output wire [                        `BMX_JOB_W-1:0] pre_job,
    output wire [                       `BMX_ADDR_W-1:0] pre_addr,
    output wire                                          pre_ctx,
    output wire                                          pre_last,
    output wire                                          pre_merge,
    output wire                                          pre_share,
    output wire [                       `BMX_SIZE_W-1:0] pre_size,
    output wire [                  `BMX_ROW_BEATS_W-1:0] pre_beats,
    output wire [                       `BMX_ACC_AW-1:0] pre_need,
    output wire [                       `BMX_ACC_AW-1:0] pre_drain,
    output wire [$clog2(`BMX_DATA_W / `BMX_ACC_W) - 1:0] pre_lanes,
    output wire                                          pre_c_in,
    output wire [                  `BMX_ROW_BEATS_W-1:0] pre_ring_words,
    output wire [                       `BMX_CIN_AW-1:0] ring_read_ptr
);

  localparam JOB_W = `BMX_JOB_W;
  localparam ADDR_W = `BMX_ADDR_W;
  localparam LANES = `BMX_DATA_W / `BMX_ACC_W;
  localparam LANE_W = $clog2(LANES);
  localparam BYTES_W = `BMX_BYTES_W;
  localparam OFFSET_W = `BMX_BEAT_OFFSET_W;
  localparam WORD_W = `BMX_ACC_AW;
  localparam TILE_WORD_W = $clog2(`BMX_ACC_WORDS_PER_TILE_ROW);
  localparam SIZE_W = `BMX_SIZE_W;
  localparam integer BEAT_LAST = `BMX_BEAT_BYTES - 1;
  localparam SEG_W = JOB_W + ADDR_W + BYTES_W + 1 + 1 + 1;
  localparam RING_AW = `BMX_CIN_AW;
  localparam ROW_WORDS_W = `BMX_ROW_BEATS_W;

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
      .s_data ({seg_job, seg_addr, seg_bytes, seg_parity, seg_last, seg_vector}),
      .m_valid(seg_head_valid),
      .m_ready(seg_head_pop),
      .m_data (seg_head),
      /* verilator lint_off PINCONNECTEMPTY */
      // occupancy is not needed
      .level  ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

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

  /* verilator lint_off UNUSEDSIGNAL */
  // a segment holds at most 512 elements and 65 beats, so the upper bits are zero
  wire [BYTES_W-1:0] sq_elems = sq_bytes >> sq_size;
  wire [BYTES_W-1:0] sq_elem_last = sq_elems - 1'b1;
  wire [BYTES_W-1:0] sq_byte_end = {{(BYTES_W - OFFSET_W) {1'b0}}, sq_addr[OFFSET_W-1:0]} +
      sq_bytes - 1'b1;
  wire [BYTES_W-1:0] sq_ring_words = (sq_bytes + BEAT_LAST[BYTES_W-1:0]) >> OFFSET_W;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ROW_WORDS_W-1:0] sq_vector_words = {1'b0, sq_elem_last[LANE_W+WORD_W-1:LANE_W]} + 1'b1;

  wire pre_poisoned = poison[pre_job_reg];
  reg [ROW_WORDS_W:0] vector_count_reg;
  wire vector_ready = !pre_vector_reg || (vector_count_reg == pre_vector_need_reg);
  assign pre_go = pre_valid_reg && !pre_poisoned && !ctx_active[pre_ctx_reg] && row_room && vector_ready;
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
      pre_c_in_reg <= sq_c_in;
      pre_ring_words_reg <= sq_ring_words[ROW_WORDS_W-1:0];
      pre_vector_reg <= sq_vector && (sq_scale_en || sq_bias_en);
      pre_vector_need_reg <= ((sq_scale_en && sq_bias_en) ? {sq_vector_words, 1'b0} :
          {1'b0, sq_vector_words});
    end
  end

  // column vector words of the block, counted as they arrive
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

  // rows that continue the previous one in memory share bursts. A row that starts inside the
  // previous row's last beat shares that beat too, unless it ends in it.
  reg prev_valid_reg;
  reg [JOB_W-1:0] prev_job_reg;
  reg [ADDR_W-1:0] prev_end_reg;
  reg prev_last_reg;

  wire pre_follows = prev_valid_reg && !prev_last_reg && (prev_job_reg == pre_job_reg) &&
      (prev_end_reg == pre_addr_reg);
  wire pre_inside = (pre_addr_reg[OFFSET_W-1:0] != {OFFSET_W{1'b0}});
  wire pre_long = (pre_beats_reg[ROW_WORDS_W-1:1] != {(ROW_WORDS_W - 1) {1'b0}});

  assign pre_merge = pre_follows && (!pre_inside || pre_long);
  assign pre_share = pre_follows && pre_inside && pre_long;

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

  assign seg_queued     = seg_head_valid;
  assign pre_valid      = pre_valid_reg;
  assign pre_job        = pre_job_reg;
  assign pre_addr       = pre_addr_reg;
  assign pre_ctx        = pre_ctx_reg;
  assign pre_last       = pre_last_reg;
  assign pre_size       = pre_size_reg;
  assign pre_beats      = pre_beats_reg;
  assign pre_need       = pre_need_reg;
  assign pre_drain      = pre_drain_reg;
  assign pre_lanes      = pre_lanes_reg;
  assign pre_c_in       = pre_c_in_reg;
  assign pre_ring_words = pre_ring_words_reg;
  assign ring_read_ptr  = ring_read_ptr_reg;

endmodule
