`include "bmx_att_defs.vh"

module bmx_att_out_factor (
    input wire clk,
    input wire rst_n,

    input wire [`BMX_JOBS-1:0] poison,
    input wire                 flush,

    // row statistics, held by the softmax unit until taken
    input  wire                                st_valid,
    output wire                                st_ready,
    input  wire [`BMX_ATT_ROWS*`BMX_ACC_W-1:0] st_l,
    input  wire [           `BMX_ATT_ROWS-1:0] st_seen,
    input  wire [           `BMX_ATT_ROWS-1:0] st_nan,

    // fields of the statistics' job
    input wire [    `BMX_JOB_W-1:0] st_job,
    input wire [`BMX_ATT_ROW_W-1:0] st_last_row,
    input wire                      st_partial,
    input wire [    `BMX_ACC_W-1:0] st_v_scale,

    // the partial statistics of the held job have been written out
    input  wire stats_taken,
    output wire stats_hold,

    // factor of each row, one entry per row index, taken once
    input  wire [`BMX_ATT_ROW_W-1:0] fq_row,
    output wire                      fq_valid,
    input  wire                      fq_pop,
    output wire [    `BMX_JOB_W-1:0] fq_job,
    output wire                      fq_zero,
    output wire [    `BMX_ACC_W-1:0] fq_factor,

    output wire factor_idle
);

  localparam W = `BMX_ACC_W;
  localparam JOB_W = `BMX_JOB_W;
  localparam ROW_W = `BMX_ATT_ROW_W;
  localparam ROWS = `BMX_ATT_ROWS;
  localparam CORES = 2;
  localparam MUL_LAT = 4;

  localparam STATE_W = 2;
  localparam [STATE_W-1:0] F_IDLE = 2'd0;
  localparam [STATE_W-1:0] F_ROW = 2'd1;
  localparam [STATE_W-1:0] F_HOLD = 2'd2;

  reg [STATE_W-1:0] state_reg;
  reg [STATE_W-1:0] state_next;
  reg [ROW_W-1:0] row_reg;
  reg release_reg;
  reg [JOB_W-1:0] job_reg;
  reg [ROW_W-1:0] last_row_reg;
  reg partial_reg;
  reg [W-1:0] v_scale_reg;

  // factor store, one entry per row index, busy from dispatch to write
  reg [ROWS-1:0] entry_valid_reg;
  reg [ROWS-1:0] entry_busy_reg;
  reg [ROWS-1:0] entry_zero_reg;
  reg [JOB_W-1:0] entry_job_reg[0:ROWS-1];
  reg [W-1:0] entry_factor_reg[0:ROWS-1];

  // row class, an unseen row ahead of a NaN row
  wire row_seen = st_seen[row_reg];
  wire row_nan = st_nan[row_reg];
  wire row_plain = partial_reg || !row_seen || row_nan;
  wire [W-1:0] plain_factor = !row_seen ? {W{1'b0}} : row_nan ? `BMX_ATT_FP32_QNAN : v_scale_reg;
  wire row_last = (row_reg == last_row_reg);
  wire row_free = !entry_valid_reg[row_reg] && !entry_busy_reg[row_reg];
  wire lost = (state_reg != F_IDLE) && !st_valid;

  // two reciprocal cores take rows in turn, each with its own row, job and V
  // scale, because a core may still work for the previous job
  wire [CORES-1:0] core_busy;
  wire [CORES-1:0] core_done;
  wire [CORES-1:0] core_clear;
  wire [CORES-1:0] core_start;
  wire [W-1:0] core_value[0:CORES-1];
  reg [ROW_W-1:0] core_row_reg[0:CORES-1];
  reg [JOB_W-1:0] core_job_reg[0:CORES-1];
  reg [W-1:0] core_scale_reg[0:CORES-1];

  wire dispatch = (state_reg == F_ROW) && !lost && row_free;
  wire plain_write = dispatch && row_plain;
  wire core_pick = core_busy[0];
  wire core_take = dispatch && !row_plain && !core_busy[core_pick];
  wire row_done = plain_write || core_take;

  genvar c;
  generate
    for (c = 0; c < CORES; c = c + 1) begin : g_core
      assign core_start[c] = core_take && (core_pick == c[0]);
      assign core_clear[c] = core_busy[c] && poison[core_job_reg[c]];

      bmx_att_out_rcp u_rcp (
          .clk      (clk),
          .rst_n    (rst_n),
          .clear    (flush || core_clear[c]),
          .start    (core_start[c]),
          .in_value (st_l[W*row_reg+:W]),
          .busy     (core_busy[c]),
          .done     (core_done[c]),
          .out_value(core_value[c])
      );

      always @(posedge clk) begin
        if (core_start[c]) begin
          core_row_reg[c]   <= row_reg;
          core_job_reg[c]   <= job_reg;
          core_scale_reg[c] <= v_scale_reg;
        end
      end
    end
  endgenerate

  // V scale times the reciprocal; the cores start apart, so they finish apart
  wire             done_any = |core_done;
  wire             done_core = core_done[1];
  reg  [    W-1:0] mul_a_reg;
  reg  [    W-1:0] mul_b_reg;
  reg  [MUL_LAT:0] mul_valid_reg;
  reg  [ROW_W-1:0] mul_row_reg              [0:MUL_LAT];
  reg  [JOB_W-1:0] mul_job_reg              [0:MUL_LAT];
  wire [    W-1:0] factor_value;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      mul_valid_reg <= {(MUL_LAT + 1) {1'b0}};
    end else begin
      mul_valid_reg <= {mul_valid_reg[MUL_LAT-1:0], done_any};
    end
  end

  always @(posedge clk) begin : mul_tags
    integer s;
    if (done_any) begin
      mul_a_reg      <= core_scale_reg[done_core];
      mul_b_reg      <= core_value[done_core];
      mul_row_reg[0] <= core_row_reg[done_core];
      mul_job_reg[0] <= core_job_reg[done_core];
    end
    for (s = 1; s <= MUL_LAT; s = s + 1) begin
      mul_row_reg[s] <= mul_row_reg[s-1];
      mul_job_reg[s] <= mul_job_reg[s-1];
    end
  end

  bmx_epi_fp_mul u_mul (
      .clk        (clk),
      .in_a       (mul_a_reg),
      .in_b       (mul_b_reg),
      .out_product(factor_value)
  );

  wire mul_out = mul_valid_reg[MUL_LAT];
  wire [ROW_W-1:0] mul_out_row = mul_row_reg[MUL_LAT];
  wire [JOB_W-1:0] mul_out_job = mul_job_reg[MUL_LAT];

  // store updates
  always @(posedge clk) begin : store_update
    integer r;
    for (r = 0; r < ROWS; r = r + 1) begin
      if (!rst_n || flush) begin
        entry_valid_reg[r] <= 1'b0;
        entry_busy_reg[r]  <= 1'b0;
      end else begin
        if (plain_write && (row_reg == r[ROW_W-1:0])) begin
          entry_valid_reg[r] <= 1'b1;
        end else if (mul_out && (mul_out_row == r[ROW_W-1:0])) begin
          entry_valid_reg[r] <= !poison[mul_out_job];
        end else if (fq_pop && (fq_row == r[ROW_W-1:0])) begin
          entry_valid_reg[r] <= 1'b0;
        end else if (poison[entry_job_reg[r]]) begin
          entry_valid_reg[r] <= 1'b0;
        end
        if (core_take && (row_reg == r[ROW_W-1:0])) begin
          entry_busy_reg[r] <= 1'b1;
        end else if (mul_out && (mul_out_row == r[ROW_W-1:0])) begin
          entry_busy_reg[r] <= 1'b0;
        end else if ((core_clear[0] && (core_row_reg[0] == r[ROW_W-1:0])) ||
                     (core_clear[1] && (core_row_reg[1] == r[ROW_W-1:0]))) begin
          entry_busy_reg[r] <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin : store_write
    integer r;
    for (r = 0; r < ROWS; r = r + 1) begin
      if (plain_write && (row_reg == r[ROW_W-1:0])) begin
        entry_job_reg[r]    <= job_reg;
        entry_zero_reg[r]   <= !row_seen;
        entry_factor_reg[r] <= plain_factor;
      end else if (mul_out && (mul_out_row == r[ROW_W-1:0])) begin
        entry_job_reg[r]    <= mul_out_job;
        entry_zero_reg[r]   <= 1'b0;
        entry_factor_reg[r] <= factor_value;
      end
    end
  end

  // a held statistics entry is released once its rows are dispatched, or for
  // a partial job once its statistics are written
  wire release_now = (row_done && row_last && !partial_reg) ||
      ((state_reg == F_HOLD) && !lost && stats_taken);
  wire take = (state_reg == F_IDLE) && st_valid && !release_reg;

  always @(*) begin
    state_next = state_reg;
    case (state_reg)
      F_IDLE: begin
        if (take) begin
          state_next = F_ROW;
        end
      end
      F_ROW: begin
        if (row_done && row_last) begin
          state_next = partial_reg ? F_HOLD : F_IDLE;
        end
      end
      default: begin
        if (release_now) begin
          state_next = F_IDLE;
        end
      end
    endcase
    if (lost) begin
      state_next = F_IDLE;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      state_reg   <= F_IDLE;
      release_reg <= 1'b0;
    end else begin
      state_reg   <= state_next;
      release_reg <= release_now;
    end
  end

  always @(posedge clk) begin
    if (take) begin
      job_reg      <= st_job;
      last_row_reg <= st_last_row;
      partial_reg  <= st_partial;
      v_scale_reg  <= st_v_scale;
      row_reg      <= {ROW_W{1'b0}};
    end else if (row_done) begin
      row_reg <= row_reg + 1'b1;
    end
  end

  assign st_ready = release_reg;
  assign stats_hold = (state_reg == F_HOLD);
  assign fq_valid = entry_valid_reg[fq_row];
  assign fq_job = entry_job_reg[fq_row];
  assign fq_zero = entry_zero_reg[fq_row];
  assign fq_factor = entry_factor_reg[fq_row];
  assign factor_idle = (state_reg == F_IDLE) && !release_reg && !(|core_busy) && !(|core_done) &&
      !(|mul_valid_reg) && !(|entry_valid_reg) && !(|entry_busy_reg);

endmodule
