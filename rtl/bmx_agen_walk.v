`include "bmx_defs.vh"

module bmx_agen_walk (
    input wire clk,
    input wire rst_n,
    input wire flush,

    input wire [`BMX_JOBS-1:0] poison,

    // run from the setup stage
    input  wire                         run_load,
    input  wire [       `BMX_JOB_W-1:0] run_job,
    input  wire [      `BMX_KIND_W-1:0] run_kind,
    input  wire                         run_half,
    input  wire [     `BMX_PITCH_W-1:0] run_pitch,
    input  wire [     `BMX_BANK_AW-1:0] run_base,
    input  wire [`BMX_PANEL_ROWS_W-1:0] run_rows,
    input  wire [`BMX_PANEL_ROWS_W-1:0] run_row_bytes,
    input  wire [       `BMX_DIM_W-1:0] run_start_idx,
    input  wire [    `BMX_STRIDE_W-1:0] run_stride,
    input  wire                         run_coalesce,
    input  wire [      `BMX_ADDR_W-1:0] run_ptr,
    input  wire [    `BMX_ADDR_W/2-1:0] run_addr_low,
    input  wire                         run_addr_carry,
    output wire                         run_busy,
    output wire                         run_busy_half,

    // row pointer after the last row of a run
    output wire                   end_valid,
    output wire [ `BMX_JOB_W-1:0] end_job,
    output wire [`BMX_KIND_W-1:0] end_kind,
    output wire [ `BMX_DIM_W-1:0] end_idx,
    output wire [`BMX_ADDR_W-1:0] end_ptr,

    // requests
    output wire                        rq_valid,
    input  wire                        rq_ready,
    output wire [     `BMX_ADDR_W-1:0] rq_addr,
    output wire [    `BMX_BYTES_W-1:0] rq_bytes,
    output wire [      `BMX_JOB_W-1:0] rq_job,
    output wire [     `BMX_DEST_W-1:0] rq_dest,
    output wire [`BMX_DEST_ADDR_W-1:0] rq_dest_addr,
    output wire [    `BMX_PITCH_W-1:0] rq_pitch,
    output wire [`BMX_HALF_BANK_W-1:0] rq_wrap_bank,
    output wire                        rq_last,
    output wire                        rq_half,
    output wire [     `BMX_KIND_W-1:0] rq_kind,
    output wire [    `BMX_ISSUE_W-1:0] rq_count,

    output wire walk_idle
);

  localparam ADDR_W = `BMX_ADDR_W;
  localparam DIM_W = `BMX_DIM_W;
  localparam STRIDE_W = `BMX_STRIDE_W;
  localparam JOB_W = `BMX_JOB_W;
  localparam KIND_W = `BMX_KIND_W;
  localparam PITCH_W = `BMX_PITCH_W;
  localparam BANK_W = `BMX_HALF_BANK_W;
  localparam WORD_W = `BMX_BANK_AW;
  localparam ROWS_W = `BMX_PANEL_ROWS_W;
  localparam BYTES_W = `BMX_BYTES_W;
  localparam COUNT_W = `BMX_ISSUE_W;
  localparam DEST_ADDR_W = `BMX_DEST_ADDR_W;
  localparam HALF_W = ADDR_W / 2;
  localparam PAGE_W = `BMX_PAGE_W;
  localparam OFFSET_W = `BMX_BEAT_OFFSET_W;
  localparam PAGE_BEATS_W = PAGE_W - OFFSET_W + 1;
  localparam SCALE_WORD_W = `BMX_SCALE_WORD_W;
  localparam RUN_W = 5;
  localparam RUN_MAX = `BMX_MAX_BURST;
  localparam [DEST_ADDR_W-1:0] SCALE_GROUP_STEP = 16;

  // run fields
  reg                   active_reg;
  reg                   close_reg;
  reg [      JOB_W-1:0] job_reg;
  reg [     KIND_W-1:0] kind_reg;
  reg                   half_reg;
  reg [    PITCH_W-1:0] pitch_reg;
  reg [     ROWS_W-1:0] left_reg;
  reg [     ROWS_W-1:0] row_bytes_reg;
  reg [   STRIDE_W-1:0] stride_reg;
  reg [      DIM_W-1:0] end_idx_reg;
  reg                   coalesce_reg;
  reg                   unaligned_reg;
  reg [      RUN_W-1:0] multiple_reg      [1:RUN_MAX];

  // row pointer and first byte of the next row, each as low half, high half and the
  // carry still owed to the high half
  reg [     HALF_W-1:0] ptr_lo_reg;
  reg [     HALF_W-1:0] ptr_hi_reg;
  reg                   ptr_carry_reg;
  reg [     HALF_W-1:0] addr_lo_reg;
  reg [     HALF_W-1:0] addr_hi_reg;
  reg                   addr_carry_reg;

  // placement of the next row
  reg [     BANK_W-1:0] row_mod_reg;
  reg [     BANK_W-1:0] bank_reg;
  reg [     WORD_W-1:0] word_reg;
  reg [DEST_ADDR_W-1:0] scale_dest_reg;
  reg [    COUNT_W-1:0] count_reg;

  // request register
  reg                   out_valid_reg;
  reg [     ADDR_W-1:0] out_addr_reg;
  reg [    BYTES_W-1:0] out_bytes_reg;
  reg [      JOB_W-1:0] out_job_reg;
  reg [`BMX_DEST_W-1:0] out_dest_reg;
  reg [DEST_ADDR_W-1:0] out_dest_addr_reg;
  reg [    PITCH_W-1:0] out_pitch_reg;
  reg [     BANK_W-1:0] out_wrap_reg;
  reg                   out_last_reg;
  reg                   out_half_reg;
  reg [     KIND_W-1:0] out_kind_reg;
  reg [    COUNT_W-1:0] out_count_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  // observed by the bound checker
  reg [      RUN_W-1:0] out_rows_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar g;

  wire scale = kind_reg[`BMX_KIND_SCALE_BIT];
  wire poisoned = poison[job_reg];
  wire out_poisoned = poison[out_job_reg];
  wire out_free = !out_valid_reg || rq_ready || out_poisoned;
  wire step = active_reg && !poisoned && out_free;
  wire [BANK_W-1:0] wrap = kind_reg[`BMX_KIND_B_BIT] ? `BMX_B_BANK_OFFSET : `BMX_A_BANK_OFFSET;

  // words up to the next 4 KiB boundary and up to a full burst
  wire [PAGE_BEATS_W-1:0] page_room = {1'b0, ~addr_lo_reg[PAGE_W-1:OFFSET_W]} +
      {{(PAGE_BEATS_W - 1) {1'b0}}, !unaligned_reg};
  wire [RUN_W-1:0] burst_room = unaligned_reg ? RUN_MAX[RUN_W-1:0] - 1'b1 : RUN_MAX[RUN_W-1:0];
  wire [RUN_W-1:0] room = (page_room < {{(PAGE_BEATS_W - RUN_W) {1'b0}}, burst_room}) ? page_room[RUN_W-1:0] : burst_room;

  // whole rows that fit in the room; the multiples of the pitch are kept per run so that
  // no product is formed here
  reg [RUN_MAX:1] fit;
  reg [RUN_W-1:0] fit_rows;
  reg [RUN_W-1:0] fit_words;

  generate
    for (g = 1; g <= RUN_MAX; g = g + 1) begin : g_fit
      always @(*) begin
        fit[g] = (multiple_reg[g] <= room);
      end
    end
  endgenerate

  always @(*) begin : fit_pick
    integer fit_index;
    fit_rows  = {RUN_W{1'b0}};
    fit_words = {RUN_W{1'b0}};
    for (fit_index = 1; fit_index <= RUN_MAX; fit_index = fit_index + 1) begin
      if (fit[fit_index] && ((fit_index == RUN_MAX) || !fit[fit_index+1])) begin
        fit_rows  = fit_index[RUN_W-1:0];
        fit_words = multiple_reg[fit_index];
      end
    end
  end

  // the run's remaining rows go out together once they fit, and a row that fits nowhere
  // (longer than the room) goes out alone
  wire left_small = (left_reg[ROWS_W-1:RUN_W] == {(ROWS_W - RUN_W) {1'b0}});
  wire [RUN_W-1:0] left_rows = left_reg[RUN_W-1:0];
  wire take_rest = left_small && (left_rows <= fit_rows);
  wire fits_none = (fit_rows == {RUN_W{1'b0}});
  reg [RUN_W-1:0] rest_words;

  always @(*) begin : rest_pick
    integer rest_index;
    rest_words = {RUN_W{1'b0}};
    for (rest_index = 1; rest_index <= RUN_MAX; rest_index = rest_index + 1) begin
      if (left_rows == rest_index[RUN_W-1:0]) begin
        rest_words = multiple_reg[rest_index];
      end
    end
  end

  reg [RUN_W-1:0] req_rows;
  reg [RUN_W-1:0] req_words;
  reg req_last;

  always @(*) begin
    if (!coalesce_reg) begin
      req_rows  = {{(RUN_W - 1) {1'b0}}, 1'b1};
      req_words = {RUN_W{1'b0}};
      req_last  = (left_reg == {{(ROWS_W - 1) {1'b0}}, 1'b1});
    end else if (take_rest) begin
      req_rows  = left_rows;
      req_words = rest_words;
      req_last  = 1'b1;
    end else if (fits_none) begin
      req_rows  = {{(RUN_W - 1) {1'b0}}, 1'b1};
      req_words = pitch_reg;
      req_last  = (left_reg == {{(ROWS_W - 1) {1'b0}}, 1'b1});
    end else begin
      req_rows  = fit_rows;
      req_words = fit_words;
      req_last  = 1'b0;
    end
  end

  wire [BYTES_W-1:0] req_bytes = coalesce_reg ? {{(BYTES_W - RUN_W - OFFSET_W) {1'b0}}, req_words, {OFFSET_W{1'b0}}} :
      {{(BYTES_W - ROWS_W) {1'b0}}, row_bytes_reg};

  // pointer step: a row stride, or the words of a coalesced request, split at bit 24 with the
  // high carry paid one step later, and carry-select at bit 12 in the low half
  wire [PAGE_W-1:0] step_low = coalesce_reg ? {{(PAGE_W - RUN_W - OFFSET_W) {1'b0}}, req_words, {OFFSET_W{1'b0}}} :
      stride_reg[PAGE_W-1:0];
  wire [HALF_W-PAGE_W-1:0] step_mid = stride_reg[HALF_W-1:PAGE_W];
  wire [STRIDE_W-HALF_W-1:0] step_high = stride_reg[STRIDE_W-1:HALF_W];

  wire [PAGE_W:0] ptr_low_sum = {1'b0, ptr_lo_reg[PAGE_W-1:0]} + {1'b0, step_low};
  wire [HALF_W-PAGE_W:0] ptr_mid_sum = {1'b0, ptr_lo_reg[HALF_W-1:PAGE_W]} + {1'b0, step_mid};
  wire [HALF_W-PAGE_W:0] ptr_mid_inc = {1'b0, ptr_lo_reg[HALF_W-1:PAGE_W]} + {1'b0, step_mid} +
      {{(HALF_W - PAGE_W) {1'b0}}, 1'b1};
  wire [HALF_W-PAGE_W:0] ptr_mid_next = ptr_low_sum[PAGE_W] ? ptr_mid_inc : ptr_mid_sum;
  wire [HALF_W-1:0] ptr_hi_next = ptr_hi_reg + {{(HALF_W - STRIDE_W + HALF_W) {1'b0}}, step_high} +
      {{(HALF_W - 1) {1'b0}}, ptr_carry_reg};

  wire [PAGE_W:0] addr_low_sum = {1'b0, addr_lo_reg[PAGE_W-1:0]} + {1'b0, step_low};
  wire [HALF_W-PAGE_W:0] addr_mid_sum = {1'b0, addr_lo_reg[HALF_W-1:PAGE_W]} + {1'b0, step_mid};
  wire [HALF_W-PAGE_W:0] addr_mid_inc = {1'b0, addr_lo_reg[HALF_W-1:PAGE_W]} + {1'b0, step_mid} +
      {{(HALF_W - PAGE_W) {1'b0}}, 1'b1};
  wire [HALF_W-PAGE_W:0] addr_mid_next = addr_low_sum[PAGE_W] ? addr_mid_inc : addr_mid_sum;
  wire [HALF_W-1:0] addr_hi_next = addr_hi_reg + {{(HALF_W - STRIDE_W + HALF_W) {1'b0}}, step_high} +
      {{(HALF_W - 1) {1'b0}}, addr_carry_reg};

  // placement after the rows of this request
  wire [RUN_W-1:0] row_mod_sum = {{(RUN_W - BANK_W) {1'b0}}, row_mod_reg} + req_rows;
  wire [RUN_W-BANK_W-1:0] row_wraps = row_mod_sum[RUN_W-1:BANK_W];
  wire [WORD_W-1:0] pitch_word = {{(WORD_W - PITCH_W) {1'b0}}, pitch_reg};
  wire [WORD_W-1:0] word_step = row_wraps[1] ? {pitch_word[WORD_W-2:0], 1'b0} :
      (row_wraps[0] ? pitch_word : {WORD_W{1'b0}});
  wire [DEST_ADDR_W-1:0] dest = scale ? scale_dest_reg : {half_reg, bank_reg, word_reg};

  // run control
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      active_reg <= 1'b0;
      close_reg  <= 1'b0;
    end else begin
      close_reg <= 1'b0;
      if (run_load) begin
        active_reg <= 1'b1;
      end else if (active_reg && poisoned) begin
        active_reg <= 1'b0;
      end else begin
        if (step && req_last) begin
          active_reg <= 1'b0;
          close_reg  <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (run_load) begin
      job_reg <= run_job;
      kind_reg <= run_kind;
      half_reg <= run_half;
      pitch_reg <= run_pitch;
      left_reg <= run_rows;
      row_bytes_reg <= run_row_bytes;
      stride_reg <= run_stride;
      end_idx_reg <= run_start_idx + {{(DIM_W - ROWS_W) {1'b0}}, run_rows};
      coalesce_reg <= run_coalesce;
      ptr_lo_reg <= run_ptr[HALF_W-1:0];
      ptr_hi_reg <= run_ptr[ADDR_W-1:HALF_W];
      ptr_carry_reg <= 1'b0;
      addr_lo_reg <= run_addr_low;
      addr_hi_reg <= run_ptr[ADDR_W-1:HALF_W];
      addr_carry_reg <= run_addr_carry;
      unaligned_reg <= (run_addr_low[OFFSET_W-1:0] != {OFFSET_W{1'b0}});
      row_mod_reg <= {BANK_W{1'b0}};
      bank_reg <= run_kind[`BMX_KIND_B_BIT] ? `BMX_B_BANK_OFFSET : `BMX_A_BANK_OFFSET;
      word_reg <= run_base;
      scale_dest_reg <= {{(DEST_ADDR_W - SCALE_WORD_W - 1) {1'b0}}, run_half, {SCALE_WORD_W{1'b0}}};
      count_reg <= {COUNT_W{1'b0}};
    end else if (step) begin
      ptr_lo_reg     <= {ptr_mid_next[HALF_W-PAGE_W-1:0], ptr_low_sum[PAGE_W-1:0]};
      ptr_hi_reg     <= ptr_hi_next;
      ptr_carry_reg  <= ptr_mid_next[HALF_W-PAGE_W];
      addr_lo_reg    <= {addr_mid_next[HALF_W-PAGE_W-1:0], addr_low_sum[PAGE_W-1:0]};
      addr_hi_reg    <= addr_hi_next;
      addr_carry_reg <= addr_mid_next[HALF_W-PAGE_W];
      left_reg       <= left_reg - {{(ROWS_W - RUN_W) {1'b0}}, req_rows};
      row_mod_reg    <= row_mod_sum[BANK_W-1:0];
      bank_reg       <= bank_reg + req_rows[BANK_W-1:0];
      word_reg       <= word_reg + word_step;
      scale_dest_reg <= scale_dest_reg + SCALE_GROUP_STEP;
      count_reg      <= count_reg + 1'b1;
    end
  end

  // multiples of the pitch for the run, all ones past a full burst
  generate
    for (g = 1; g <= RUN_MAX; g = g + 1) begin : g_multiple
      wire [PITCH_W+RUN_W-1:0] product = run_pitch * g[RUN_W-1:0];

      always @(posedge clk) begin
        if (run_load) begin
          multiple_reg[g] <= (product > RUN_MAX) ? {RUN_W{1'b1}} : product[RUN_W-1:0];
        end
      end
    end
  endgenerate

  // request register
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      out_valid_reg <= 1'b0;
    end else if (out_free) begin
      out_valid_reg <= step;
    end
  end

  always @(posedge clk) begin
    if (step) begin
      out_addr_reg      <= {addr_hi_reg + {{(HALF_W - 1) {1'b0}}, addr_carry_reg}, addr_lo_reg};
      out_bytes_reg     <= req_bytes;
      out_job_reg       <= job_reg;
      out_dest_addr_reg <= dest;
      out_last_reg      <= req_last;
      out_half_reg      <= half_reg;
      out_kind_reg      <= kind_reg;
      out_count_reg     <= count_reg + 1'b1;
      out_rows_reg      <= req_rows;
      case (kind_reg)
        `BMX_LD_A: out_dest_reg <= `BMX_DEST_SPAD_A;
        `BMX_LD_B: out_dest_reg <= `BMX_DEST_SPAD_B;
        `BMX_LD_SCALE_A: out_dest_reg <= `BMX_DEST_SCALE_A;
        default: out_dest_reg <= `BMX_DEST_SCALE_B;
      endcase
      out_pitch_reg <= scale ? {PITCH_W{1'b0}} : pitch_reg;
      out_wrap_reg  <= scale ? {BANK_W{1'b0}} : wrap;
    end
  end

  assign run_busy = active_reg || close_reg;
  assign run_busy_half = half_reg;

  assign end_valid = close_reg;
  assign end_job = job_reg;
  assign end_kind = kind_reg;
  assign end_idx = end_idx_reg;
  assign end_ptr = {ptr_hi_reg + {{(HALF_W - 1) {1'b0}}, ptr_carry_reg}, ptr_lo_reg};

  assign rq_valid = out_valid_reg && !out_poisoned;
  assign rq_addr = out_addr_reg;
  assign rq_bytes = out_bytes_reg;
  assign rq_job = out_job_reg;
  assign rq_dest = out_dest_reg;
  assign rq_dest_addr = out_dest_addr_reg;
  assign rq_pitch = out_pitch_reg;
  assign rq_wrap_bank = out_wrap_reg;
  assign rq_last = out_last_reg;
  assign rq_half = out_half_reg;
  assign rq_kind = out_kind_reg;
  assign rq_count = out_count_reg;

  assign walk_idle = !active_reg && !close_reg && !out_valid_reg;

endmodule
