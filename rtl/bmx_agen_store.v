`include "bmx_defs.vh"

module bmx_agen_store (
    input wire clk,
    input wire rst_n,

    input wire                   ctx_valid,
    input wire [ `BMX_JOB_W-1:0] ctx_job,
    /* verilator lint_off UNUSEDSIGNAL */
    // only the descriptor fields of this walker are kept
    input wire [`BMX_DESC_W-1:0] ctx_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [  `BMX_JOBS-1:0] poison,
    input wire                   flush,

    input  wire                       st_valid,
    output wire                       st_ready,
    input  wire [     `BMX_JOB_W-1:0] st_job,
    input  wire [`BMX_TILE_IDX_W-1:0] st_tm,
    input  wire [`BMX_TILE_IDX_W-1:0] st_tn0,
    input  wire [   `BMX_BLOCK_W-1:0] st_bn,
    input  wire                       st_first,

    output wire                        cq_valid,
    input  wire                        cq_ready,
    output wire [     `BMX_ADDR_W-1:0] cq_addr,
    output wire [    `BMX_BYTES_W-1:0] cq_bytes,
    output wire [      `BMX_JOB_W-1:0] cq_job,
    output wire [     `BMX_DEST_W-1:0] cq_dest,
    output wire [`BMX_DEST_ADDR_W-1:0] cq_dest_addr,

    input wire                        cin_free_valid,
    input wire [`BMX_ROW_BEATS_W-1:0] cin_free_words,
    input wire                        vec_idle,

    output wire                    seg_valid,
    input  wire                    seg_ready,
    output wire [  `BMX_JOB_W-1:0] seg_job,
    output wire [ `BMX_ADDR_W-1:0] seg_addr,
    output wire [`BMX_BYTES_W-1:0] seg_bytes,
    output wire [  `BMX_ROW_W-1:0] seg_row,
    output wire                    seg_last,
    output wire                    seg_vector,

    output wire store_idle
);

  localparam ADDR_W = `BMX_ADDR_W;
  localparam DIM_W = `BMX_DIM_W;
  localparam STRIDE_W = `BMX_STRIDE_W;
  localparam JOB_W = `BMX_JOB_W;
  localparam TILE_W = `BMX_TILE_IDX_W;
  localparam JOBS = `BMX_JOBS;
  localparam BLOCK_W = `BMX_BLOCK_W;
  localparam EDGE_W = `BMX_ROW_W;
  localparam VALID_W = `BMX_VALID_W;
  localparam COLS_W = BLOCK_W + EDGE_W;
  localparam SIZE_W = `BMX_SIZE_W;
  localparam WORD_SHIFT = 2;
  localparam CMD_W = JOB_W + 2 * TILE_W + BLOCK_W + 1;
  localparam DEST_ADDR_W = `BMX_DEST_ADDR_W;
  localparam RING_AW = `BMX_CIN_AW;
  localparam [RING_AW:0] RING_WORDS = 1 << RING_AW;
  localparam ROW_WORDS_W = `BMX_ROW_BEATS_W;
  localparam [RING_AW:0] RING_MARGIN = 64;
  localparam [DEST_ADDR_W-1:0] BIAS_WORD = 1 << `BMX_VEC_AW;
  localparam BYTES_W = `BMX_BYTES_W;
  localparam OFFSET_W = `BMX_BEAT_OFFSET_W;
  localparam OFF_W = TILE_W + EDGE_W + WORD_SHIFT;
  localparam [DIM_W-1:0] TILE_ROWS = `BMX_ROWS;
  localparam [VALID_W-1:0] FULL_TILE = `BMX_ROWS;
  localparam integer BEAT_LAST = `BMX_BEAT_BYTES - 1;
  localparam HALF_W = ADDR_W / 2;

  // per-job descriptor fields
  reg  [         DIM_W-1:0] m_reg                                    [0:JOBS-1];
  reg  [         DIM_W-1:0] n_reg                                    [0:JOBS-1];
  reg  [        SIZE_W-1:0] size_reg                                 [0:JOBS-1];
  reg  [        ADDR_W-1:0] c_base_reg                               [0:JOBS-1];
  reg  [      STRIDE_W-1:0] c_stride_reg                             [0:JOBS-1];
  reg                       c_in_reg                                 [0:JOBS-1];
  reg                       scale_en_reg                             [0:JOBS-1];
  reg                       bias_en_reg                              [0:JOBS-1];
  reg  [        ADDR_W-1:0] scale_base_reg                           [0:JOBS-1];
  reg  [        ADDR_W-1:0] bias_base_reg                            [0:JOBS-1];

  // tile-row pointers: start of the current block row and the row after the last store
  reg  [        TILE_W-1:0] first_idx_reg                            [0:JOBS-1];
  reg  [        ADDR_W-1:0] first_ptr_reg                            [0:JOBS-1];
  reg  [        TILE_W-1:0] end_idx_reg                              [0:JOBS-1];
  reg  [        ADDR_W-1:0] end_ptr_reg                              [0:JOBS-1];
  reg  [        TILE_W-1:0] last_idx_reg                             [0:JOBS-1];
  reg                       returned_reg                             [0:JOBS-1];

  wire [`BMX_OUT_FMT_W-1:0] ctx_out_fmt = ctx_desc[`BMX_CTL_OUT_FMT];
  reg  [        SIZE_W-1:0] ctx_size;

  // log2 of the output element bytes
  always @(*) begin
    case (ctx_out_fmt)
      `BMX_OUT_FP32, `BMX_OUT_INT32: ctx_size = `BMX_SIZE_WORD;
      `BMX_OUT_BF16: ctx_size = `BMX_SIZE_HALF;
      default: ctx_size = `BMX_SIZE_BYTE;
    endcase
  end

  always @(posedge clk) begin
    if (ctx_valid) begin
      m_reg[ctx_job]          <= ctx_desc[`BMX_DESC_M];
      n_reg[ctx_job]          <= ctx_desc[`BMX_DESC_N];
      size_reg[ctx_job]       <= ctx_size;
      c_base_reg[ctx_job]     <= {ctx_desc[`BMX_DESC_C_HI], ctx_desc[`BMX_DESC_C_LO]};
      c_stride_reg[ctx_job]   <= ctx_desc[`BMX_DESC_C_STRIDE];
      c_in_reg[ctx_job]       <= ctx_desc[`BMX_CTL_C_IN];
      scale_en_reg[ctx_job]   <= ctx_desc[`BMX_CTL_COL_SCALE];
      bias_en_reg[ctx_job]    <= ctx_desc[`BMX_CTL_BIAS];
      scale_base_reg[ctx_job] <= {ctx_desc[`BMX_DESC_CS_HI], ctx_desc[`BMX_DESC_CS_LO]};
      bias_base_reg[ctx_job]  <= {ctx_desc[`BMX_DESC_BIAS_HI], ctx_desc[`BMX_DESC_BIAS_LO]};
    end
  end

  // command queue
  wire             cmd_valid;
  wire             cmd_pop;
  wire [CMD_W-1:0] cmd_data;

  bmx_fifo #(
      .WIDTH(CMD_W),
      .DEPTH(2),
      .PTR_W(1)
  ) u_cmd_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .flush  (flush),
      .s_valid(st_valid),
      .s_ready(st_ready),
      .s_data ({st_job, st_tm, st_tn0, st_bn, st_first}),
      .m_valid(cmd_valid),
      .m_ready(cmd_pop),
      .m_data (cmd_data),
      /* verilator lint_off PINCONNECTEMPTY */
      // occupancy is not needed
      .level  ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  wire [  JOB_W-1:0] cmd_job;
  wire [ TILE_W-1:0] cmd_tm;
  wire [ TILE_W-1:0] cmd_tn0;
  wire [BLOCK_W-1:0] cmd_bn;
  wire               cmd_first;

  assign {cmd_job, cmd_tm, cmd_tn0, cmd_bn, cmd_first} = cmd_data;

  // setup: rows, segment bytes and column offset
  reg s1_valid_reg;
  reg [JOB_W-1:0] s1_job_reg;
  reg [TILE_W-1:0] s1_tm_reg;
  reg [VALID_W-1:0] s1_rows_reg;
  reg [BYTES_W-1:0] s1_bytes_reg;
  reg [OFF_W-1:0] s1_col_off_reg;
  reg [STRIDE_W-1:0] s1_stride_reg;
  reg s1_vector_reg;
  reg s1_c_in_reg;
  reg scale_todo_reg;
  reg bias_todo_reg;
  reg [HALF_W-1:0] s1_scale_lo_reg;
  reg [HALF_W-1:0] s1_scale_hi_reg;
  reg s1_scale_carry_reg;
  reg [HALF_W-1:0] s1_bias_lo_reg;
  reg [HALF_W-1:0] s1_bias_hi_reg;
  reg s1_bias_carry_reg;
  reg [BYTES_W-1:0] s1_vector_bytes_reg;

  wire [DIM_W-1:0] cmd_m_left = m_reg[cmd_job] - {cmd_tm, {EDGE_W{1'b0}}};
  wire [DIM_W-1:0] cmd_n_left = n_reg[cmd_job] - {cmd_tn0, {EDGE_W{1'b0}}};
  wire [DIM_W-1:0] cmd_n_span = {{(DIM_W - COLS_W) {1'b0}}, cmd_bn, {EDGE_W{1'b0}}};
  wire [VALID_W-1:0] cmd_rows = (cmd_m_left < TILE_ROWS) ? cmd_m_left[VALID_W-1:0] : FULL_TILE;
  wire [COLS_W-1:0] cmd_cols = (cmd_n_left < cmd_n_span) ? cmd_n_left[COLS_W-1:0] :
      cmd_n_span[COLS_W-1:0];
  wire [SIZE_W-1:0] cmd_size = size_reg[cmd_job];
  wire [BYTES_W-1:0] cmd_bytes = {{(BYTES_W - COLS_W) {1'b0}}, cmd_cols} << cmd_size;
  wire [OFF_W-1:0] cmd_col_off = {{WORD_SHIFT{1'b0}}, cmd_tn0, {EDGE_W{1'b0}}} << cmd_size;

  wire [BYTES_W-1:0] cmd_vector_bytes = {
    {(BYTES_W - COLS_W - WORD_SHIFT) {1'b0}}, cmd_cols, {WORD_SHIFT{1'b0}}
  };
  wire [HALF_W-1:0] cmd_vector_off = {
    {(HALF_W - OFF_W) {1'b0}}, cmd_tn0, {(EDGE_W + WORD_SHIFT) {1'b0}}
  };
  wire cmd_vector = cmd_first && (scale_en_reg[cmd_job] || bias_en_reg[cmd_job]);

  wire walk_active;
  wire s1_take = s1_valid_reg && !walk_active && !scale_todo_reg && !bias_todo_reg;
  wire s1_move = !s1_valid_reg || s1_take || poison[s1_job_reg];
  wire cmd_load = cmd_valid && s1_move && !poison[cmd_job];
  wire s1_load = s1_take && !poison[s1_job_reg];
  assign cmd_pop = cmd_valid && (s1_move || poison[cmd_job]);

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      s1_valid_reg <= 1'b0;
    end else if (s1_move) begin
      s1_valid_reg <= cmd_load;
    end
  end

  always @(posedge clk) begin
    if (cmd_load) begin
      s1_job_reg <= cmd_job;
      s1_tm_reg <= cmd_tm;
      s1_rows_reg <= cmd_rows;
      s1_bytes_reg <= cmd_bytes;
      s1_col_off_reg <= cmd_col_off;
      s1_stride_reg <= c_stride_reg[cmd_job];
      s1_vector_reg <= cmd_vector;
      s1_c_in_reg <= c_in_reg[cmd_job];
      {s1_scale_carry_reg, s1_scale_lo_reg} <= {1'b0, scale_base_reg[cmd_job][HALF_W-1:0]} +
          {1'b0, cmd_vector_off};
      s1_scale_hi_reg <= scale_base_reg[cmd_job][ADDR_W-1:HALF_W];
      {s1_bias_carry_reg, s1_bias_lo_reg} <= {1'b0, bias_base_reg[cmd_job][HALF_W-1:0]} +
          {1'b0, cmd_vector_off};
      s1_bias_hi_reg <= bias_base_reg[cmd_job][ADDR_W-1:HALF_W];
      s1_vector_bytes_reg <= cmd_vector_bytes;
    end
  end

  reg out_valid_reg;

  // column vectors of a new block, read once the epilogue has finished with the previous block
  wire read_free;
  wire vector_go = s1_valid_reg && !poison[s1_job_reg] && (scale_todo_reg || bias_todo_reg) &&
      !walk_active && !out_valid_reg && vec_idle && read_free;
  wire vector_scale = scale_todo_reg;

  // vector address, the carry into the high half paid on the way out
  wire [HALF_W-1:0] vector_hi = vector_scale ? s1_scale_hi_reg : s1_bias_hi_reg;
  wire vector_carry = vector_scale ? s1_scale_carry_reg : s1_bias_carry_reg;
  wire [ADDR_W-1:0] vector_addr = {
    vector_hi + {{(HALF_W - 1) {1'b0}}, vector_carry},
    vector_scale ? s1_scale_lo_reg : s1_bias_lo_reg
  };

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      scale_todo_reg <= 1'b0;
      bias_todo_reg  <= 1'b0;
    end else if (cmd_load) begin
      scale_todo_reg <= cmd_vector && scale_en_reg[cmd_job];
      bias_todo_reg  <= cmd_vector && bias_en_reg[cmd_job];
    end else if (s1_valid_reg && poison[s1_job_reg]) begin
      scale_todo_reg <= 1'b0;
      bias_todo_reg  <= 1'b0;
    end else if (vector_go) begin
      if (vector_scale) begin
        scale_todo_reg <= 1'b0;
      end else begin
        bias_todo_reg <= 1'b0;
      end
    end
  end

  // pointer choice: the next tile row, a return to the block row start, or the C base
  wire s1_at_end = (s1_tm_reg == end_idx_reg[s1_job_reg]);
  wire s1_new_row = s1_at_end && returned_reg[s1_job_reg] && (s1_tm_reg == last_idx_reg[s1_job_reg]);
  wire s1_at_first = (s1_tm_reg == first_idx_reg[s1_job_reg]);
  wire s1_at_base = (s1_tm_reg == {TILE_W{1'b0}});
  wire [ADDR_W-1:0] s1_ptr = s1_at_end ? end_ptr_reg[s1_job_reg] :
      s1_at_first ? first_ptr_reg[s1_job_reg] : c_base_reg[s1_job_reg];

  // segment walker
  reg walk_active_reg;
  reg walk_prime_reg;
  reg walk_close_reg;
  reg [JOB_W-1:0] walk_job_reg;
  reg [TILE_W-1:0] walk_tm_reg;
  reg [VALID_W-1:0] walk_rows_reg;
  reg [EDGE_W-1:0] walk_row_reg;
  reg [BYTES_W-1:0] walk_bytes_reg;
  reg [OFF_W-1:0] walk_col_off_reg;
  reg [STRIDE_W-1:0] walk_stride_reg;
  reg [HALF_W-1:0] walk_ptr_lo_reg;
  reg [HALF_W-1:0] walk_ptr_hi_reg;
  reg walk_ptr_carry_reg;
  reg [HALF_W-1:0] walk_addr_lo_reg;
  reg [HALF_W-1:0] walk_addr_hi_reg;
  reg walk_addr_carry_reg;
  reg walk_vector_reg;
  reg walk_c_in_reg;
  reg [ROW_WORDS_W-1:0] walk_words_reg;

  reg [JOB_W-1:0] out_job_reg;
  reg [ADDR_W-1:0] out_addr_reg;
  reg [BYTES_W-1:0] out_bytes_reg;
  reg [EDGE_W-1:0] out_row_reg;
  reg out_last_reg;
  reg out_vector_reg;

  wire out_poisoned = poison[out_job_reg];
  wire out_free = !out_valid_reg || seg_ready || out_poisoned;
  wire walk_poisoned = poison[walk_job_reg];
  /* verilator lint_off UNUSEDSIGNAL */
  // a c row is at most 2 KiB, so the upper bits are zero
  wire [BYTES_W-1:0] s1_words = (s1_bytes_reg + BEAT_LAST[BYTES_W-1:0]) >> OFFSET_W;
  /* verilator lint_on UNUSEDSIGNAL */
  wire walk_last = ({1'b0, walk_row_reg} == walk_rows_reg - 1'b1);
  // a c row is read only when the ring has room for it and for one row freed out of order
  reg [RING_AW:0] ring_free_reg;
  reg [RING_AW-1:0] ring_write_ptr_reg;
  wire [RING_AW:0] walk_ring_words = {{(RING_AW + 1 - ROW_WORDS_W) {1'b0}}, walk_words_reg};
  wire [RING_AW:0] freed_ring_words = {{(RING_AW + 1 - ROW_WORDS_W) {1'b0}}, cin_free_words};
  wire ring_room = (ring_free_reg >= (walk_ring_words + RING_MARGIN));
  wire walk_c_ok = !walk_c_in_reg || (read_free && ring_room);
  wire walk_step = walk_active_reg && !walk_prime_reg && !walk_poisoned && out_free && walk_c_ok;
  wire ring_take = walk_step && walk_c_in_reg;

  // row pointer and first byte of the row as low half, high half and the carry still owed to
  // the high half, so that a step holds one 24-bit add
  wire [HALF_W:0] walk_ptr_low_sum = {1'b0, walk_ptr_lo_reg} + {1'b0, walk_stride_reg[HALF_W-1:0]};
  wire [HALF_W-1:0] walk_ptr_hi_next = walk_ptr_hi_reg +
      {{(2 * HALF_W - STRIDE_W) {1'b0}}, walk_stride_reg[STRIDE_W-1:HALF_W]} +
      {{(HALF_W - 1) {1'b0}}, walk_ptr_carry_reg};
  wire [HALF_W:0] walk_addr_low_sum = {1'b0, walk_addr_lo_reg} +
      {1'b0, walk_stride_reg[HALF_W-1:0]};
  wire [HALF_W-1:0] walk_addr_hi_next = walk_addr_hi_reg +
      {{(2 * HALF_W - STRIDE_W) {1'b0}}, walk_stride_reg[STRIDE_W-1:HALF_W]} +
      {{(HALF_W - 1) {1'b0}}, walk_addr_carry_reg};
  wire [HALF_W:0] walk_prime_sum = {1'b0, walk_ptr_lo_reg} +
      {{(HALF_W - OFF_W + 1) {1'b0}}, walk_col_off_reg};
  wire [ADDR_W-1:0] walk_ptr = {
    walk_ptr_hi_reg + {{(HALF_W - 1) {1'b0}}, walk_ptr_carry_reg}, walk_ptr_lo_reg
  };
  wire [ADDR_W-1:0] walk_addr = {
    walk_addr_hi_reg + {{(HALF_W - 1) {1'b0}}, walk_addr_carry_reg}, walk_addr_lo_reg
  };

  // the walker stays busy for one cycle after its last row to write the resolved end pointer
  assign walk_active = walk_active_reg || walk_close_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      walk_active_reg <= 1'b0;
      walk_prime_reg  <= 1'b0;
      walk_close_reg  <= 1'b0;
    end else if (s1_load) begin
      walk_active_reg <= 1'b1;
      walk_prime_reg  <= 1'b1;
      walk_close_reg  <= 1'b0;
    end else if (walk_active_reg && walk_poisoned) begin
      walk_active_reg <= 1'b0;
      walk_close_reg  <= 1'b0;
    end else begin
      walk_close_reg <= walk_step && walk_last;
      if (walk_prime_reg) begin
        walk_prime_reg <= 1'b0;
      end
      if (walk_step && walk_last) begin
        walk_active_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (s1_load) begin
      walk_job_reg       <= s1_job_reg;
      walk_tm_reg        <= s1_tm_reg;
      walk_rows_reg      <= s1_rows_reg;
      walk_row_reg       <= {EDGE_W{1'b0}};
      walk_bytes_reg     <= s1_bytes_reg;
      walk_col_off_reg   <= s1_col_off_reg;
      walk_stride_reg    <= s1_stride_reg;
      walk_ptr_lo_reg    <= s1_ptr[HALF_W-1:0];
      walk_ptr_hi_reg    <= s1_ptr[ADDR_W-1:HALF_W];
      walk_ptr_carry_reg <= 1'b0;
      walk_vector_reg    <= s1_vector_reg;
      walk_c_in_reg      <= s1_c_in_reg;
      walk_words_reg     <= s1_words[ROW_WORDS_W-1:0];
    end else if (walk_prime_reg) begin
      walk_addr_lo_reg    <= walk_prime_sum[HALF_W-1:0];
      walk_addr_hi_reg    <= walk_ptr_hi_reg;
      walk_addr_carry_reg <= walk_prime_sum[HALF_W];
    end else if (walk_step) begin
      walk_row_reg        <= walk_row_reg + 1'b1;
      walk_ptr_lo_reg     <= walk_ptr_low_sum[HALF_W-1:0];
      walk_ptr_hi_reg     <= walk_ptr_hi_next;
      walk_ptr_carry_reg  <= walk_ptr_low_sum[HALF_W];
      walk_addr_lo_reg    <= walk_addr_low_sum[HALF_W-1:0];
      walk_addr_hi_reg    <= walk_addr_hi_next;
      walk_addr_carry_reg <= walk_addr_low_sum[HALF_W];
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      ring_free_reg      <= RING_WORDS;
      ring_write_ptr_reg <= {RING_AW{1'b0}};
    end else begin
      ring_free_reg <= ring_free_reg + (cin_free_valid ? freed_ring_words : {(RING_AW + 1) {1'b0}}) -
          (ring_take ? walk_ring_words : {(RING_AW + 1) {1'b0}});
      if (ring_take) begin
        ring_write_ptr_reg <= ring_write_ptr_reg + walk_ring_words[RING_AW-1:0];
      end
    end
  end

  // read request register, shared by the c rows and the column vectors
  reg read_valid_reg;
  reg [JOB_W-1:0] read_job_reg;
  reg [ADDR_W-1:0] read_addr_reg;
  reg [BYTES_W-1:0] read_bytes_reg;
  reg [`BMX_DEST_W-1:0] read_dest_reg;
  reg [DEST_ADDR_W-1:0] read_dest_addr_reg;

  wire read_poisoned = poison[read_job_reg];
  assign read_free = !read_valid_reg || cq_ready || read_poisoned;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      read_valid_reg <= 1'b0;
    end else if (read_free) begin
      read_valid_reg <= vector_go || ring_take;
    end
  end

  always @(posedge clk) begin
    if (vector_go) begin
      read_job_reg       <= s1_job_reg;
      read_addr_reg      <= vector_addr;
      read_bytes_reg     <= s1_vector_bytes_reg;
      read_dest_reg      <= `BMX_DEST_VECTOR;
      read_dest_addr_reg <= vector_scale ? {DEST_ADDR_W{1'b0}} : BIAS_WORD;
    end else if (ring_take) begin
      read_job_reg       <= walk_job_reg;
      read_addr_reg      <= walk_addr;
      read_bytes_reg     <= walk_bytes_reg;
      read_dest_reg      <= `BMX_DEST_C_IN;
      read_dest_addr_reg <= {{(DEST_ADDR_W - RING_AW) {1'b0}}, ring_write_ptr_reg};
    end
  end

  assign cq_valid     = read_valid_reg && !read_poisoned;
  assign cq_job       = read_job_reg;
  assign cq_addr      = read_addr_reg;
  assign cq_bytes     = read_bytes_reg;
  assign cq_dest      = read_dest_reg;
  assign cq_dest_addr = read_dest_addr_reg;

  // block row tracking
  always @(posedge clk) begin
    if (ctx_valid) begin
      first_idx_reg[ctx_job] <= {TILE_W{1'b0}};
      first_ptr_reg[ctx_job] <= {ctx_desc[`BMX_DESC_C_HI], ctx_desc[`BMX_DESC_C_LO]};
      end_idx_reg[ctx_job]   <= {TILE_W{1'b0}};
      end_ptr_reg[ctx_job]   <= {ctx_desc[`BMX_DESC_C_HI], ctx_desc[`BMX_DESC_C_LO]};
      last_idx_reg[ctx_job]  <= {TILE_W{1'b0}};
    end
    if (s1_load && s1_new_row) begin
      first_idx_reg[s1_job_reg] <= s1_tm_reg;
      first_ptr_reg[s1_job_reg] <= s1_ptr;
    end
    if (walk_close_reg) begin
      end_idx_reg[walk_job_reg] <= walk_tm_reg + 1'b1;
      end_ptr_reg[walk_job_reg] <= walk_ptr;
      if (!returned_reg[walk_job_reg]) begin
        last_idx_reg[walk_job_reg] <= walk_tm_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin : returned_update
    integer j;
    if (!rst_n || flush) begin
      for (j = 0; j < JOBS; j = j + 1) begin
        returned_reg[j] <= 1'b0;
      end
    end else begin
      if (s1_load && s1_new_row) begin
        returned_reg[s1_job_reg] <= 1'b0;
      end else if (s1_load && !s1_at_end && (s1_at_first || s1_at_base)) begin
        returned_reg[s1_job_reg] <= 1'b1;
      end
      if (ctx_valid) begin
        returned_reg[ctx_job] <= 1'b0;
      end
    end
  end

  // segment register
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      out_valid_reg <= 1'b0;
    end else if (out_free) begin
      out_valid_reg <= walk_step;
    end
  end

  always @(posedge clk) begin
    if (walk_step) begin
      out_job_reg <= walk_job_reg;
      out_addr_reg <= walk_addr;
      out_bytes_reg <= walk_bytes_reg;
      out_row_reg <= walk_row_reg;
      out_last_reg <= walk_last;
      out_vector_reg <= walk_vector_reg && (walk_row_reg == {EDGE_W{1'b0}});
    end
  end

  assign seg_valid = out_valid_reg && !out_poisoned;
  assign seg_job = out_job_reg;
  assign seg_addr = out_addr_reg;
  assign seg_bytes = out_bytes_reg;
  assign seg_row = out_row_reg;
  assign seg_last = out_last_reg;
  assign seg_vector = out_vector_reg;

  assign store_idle = !cmd_valid && !s1_valid_reg && !walk_active && !out_valid_reg &&
      !read_valid_reg;

endmodule
