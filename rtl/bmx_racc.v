`include "bmx_defs.vh"

module bmx_racc #(
    parameter ROWS = 32
) (
    input wire                 clk,
    input wire                 rst_n,
    input wire [`BMX_JOBS-1:0] poison,
    input wire                 flush,

    // group sums from the array
    /* verilator lint_off UNUSEDSIGNAL */
    // timing comes from grp_valid, row_valid is only checked by assertion
    input wire [            ROWS-1:0] row_valid,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [ROWS*`BMX_GSUM_W-1:0] row_sum,
    input wire [            ROWS-1:0] row_nan,
    input wire [            ROWS-1:0] row_pinf,
    input wire [            ROWS-1:0] row_ninf,

    // group control
    input wire                         grp_valid,
    input wire [       `BMX_JOB_W-1:0] grp_job,
    input wire [      `BMX_SLOT_W-1:0] grp_slot,
    input wire                         grp_first,
    input wire                         grp_last,
    input wire [   `BMX_GRP_FMT_W-1:0] grp_fmt,
    input wire [ROWS*`BMX_SCALE_W-1:0] grp_ascale,
    input wire [     `BMX_SCALE_W-1:0] grp_bscale,

    // drain
    input  wire                    dr_valid,
    output wire                    dr_ready,
    input  wire [  `BMX_JOB_W-1:0] dr_job,
    input  wire [ `BMX_SLOT_W-1:0] dr_slot0,
    input  wire [`BMX_BLOCK_W-1:0] dr_bn,
    input  wire [`BMX_VALID_W-1:0] dr_mv,
    output wire                    dr_done,

    // epilogue
    output wire                   ep_valid,
    input  wire                   ep_ready,
    output wire [ `BMX_JOB_W-1:0] ep_job,
    output wire [ `BMX_ROW_W-1:0] ep_row,
    output wire [`BMX_ACC_AW-1:0] ep_word,
    output wire                   ep_fp,
    output wire [`BMX_DATA_W-1:0] ep_data,
    output wire                   ep_last,

    output wire racc_idle
);

  localparam LAT = `BMX_ARRAY_LAT;
  localparam SUM_W = `BMX_GSUM_W;
  localparam DATA_W = `BMX_DATA_W;
  localparam JOB_W = `BMX_JOB_W;
  localparam SLOT_W = `BMX_SLOT_W;
  localparam SLOTS = `BMX_SLOTS;
  localparam ACC_AW = `BMX_ACC_AW;
  localparam FMT_W = `BMX_GRP_FMT_W;
  localparam SCALE_W = `BMX_SCALE_W;
  localparam PHASE_W = `BMX_PHASE_W;
  // a column scale is needed one cycle after its group sum
  localparam TK_CHAIN = LAT + ROWS;
  localparam BS_CHAIN = LAT + ROWS + 1;

  // a group's A scales are needed until the last row takes them, and groups
  // start at least one group length apart
  localparam SCALE_SETS = (LAT + ROWS - 1) / `BMX_GROUP + 1;
  localparam SCALE_IDX_W = (SCALE_SETS > 2) ? $clog2(SCALE_SETS) : 1;
  localparam SCALE_DEPTH = 1 << SCALE_IDX_W;

  localparam TK_W = JOB_W + SLOT_W + 1 + 1 + FMT_W + SCALE_IDX_W;

  // frame counter, unit i runs i cycles behind
  reg [PHASE_W-1:0] frame_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      frame_reg <= {PHASE_W{1'b0}};
    end else begin
      frame_reg <= frame_reg + 1'b1;
    end
  end

  // A scale sets
  reg [ SCALE_IDX_W-1:0] scale_ptr_reg;
  reg [ROWS*SCALE_W-1:0] scale_set_reg [0:SCALE_DEPTH-1];

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      scale_ptr_reg <= {SCALE_IDX_W{1'b0}};
    end else if (grp_valid) begin
      scale_ptr_reg <= scale_ptr_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (grp_valid) begin
      scale_set_reg[scale_ptr_reg] <= grp_ascale;
    end
  end

  // accumulator type of each slot, for the drain
  reg [SLOTS-1:0] slot_fp_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      slot_fp_reg <= {SLOTS{1'b0}};
    end else if (grp_valid) begin
      slot_fp_reg[grp_slot] <= (grp_fmt != `BMX_GRP_INT8);
    end
  end

  // group control and column scales travel down the rows one stage per row
  wire [TK_CHAIN-1:0] tk_valid_stage;
  wire [    TK_W-1:0] tk_data_stage  [0:TK_CHAIN-1];
  wire [ SCALE_W-1:0] bscale_stage   [0:BS_CHAIN-1];

  assign tk_valid_stage[0] = grp_valid;
  assign tk_data_stage[0]  = {grp_job, grp_slot, grp_first, grp_last, grp_fmt, scale_ptr_reg};
  assign bscale_stage[0]   = grp_bscale;

  genvar stage;
  generate
    for (stage = 1; stage < TK_CHAIN; stage = stage + 1) begin : g_tk_chain
      reg            tk_valid_reg;
      reg [TK_W-1:0] tk_data_reg;

      always @(posedge clk) begin
        if (!rst_n || flush) begin
          tk_valid_reg <= 1'b0;
        end else begin
          tk_valid_reg <= tk_valid_stage[stage-1];
        end
      end

      always @(posedge clk) begin
        tk_data_reg <= tk_data_stage[stage-1];
      end

      assign tk_valid_stage[stage] = tk_valid_reg;
      assign tk_data_stage[stage]  = tk_data_reg;
    end

    for (stage = 1; stage < BS_CHAIN; stage = stage + 1) begin : g_bs_chain
      reg [SCALE_W-1:0] bscale_reg;

      always @(posedge clk) begin
        bscale_reg <= bscale_stage[stage-1];
      end

      assign bscale_stage[stage] = bscale_reg;
    end
  endgenerate

  // row units
  wire [       ROWS-1:0] unit_idle;
  wire [ ROWS*SLOTS-1:0] unit_final;
  wire [ROWS*DATA_W-1:0] unit_rd_data;
  wire [       ROWS-1:0] drain_read;
  wire [     ACC_AW-1:0] drain_addr;
  wire                   final_clear;
  wire [      SLOTS-1:0] final_clear_mask;

  genvar row;
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_row
      wire [       TK_W-1:0] tk = tk_data_stage[LAT+row];
      wire [SCALE_IDX_W-1:0] tk_scale_idx = tk[SCALE_IDX_W-1:0];
      wire [    PHASE_W-1:0] phase = frame_reg - row[PHASE_W-1:0];

      bmx_row_acc u_unit (
          .clk             (clk),
          .rst_n           (rst_n),
          .flush           (flush),
          .poison          (poison),
          .frame_phase     (phase),
          .tk_valid        (tk_valid_stage[LAT+row]),
          .tk_job          (tk[TK_W-1-:JOB_W]),
          .tk_slot         (tk[SCALE_IDX_W+FMT_W+2+:SLOT_W]),
          .tk_first        (tk[SCALE_IDX_W+FMT_W+1]),
          .tk_last         (tk[SCALE_IDX_W+FMT_W]),
          .tk_fmt          (tk[SCALE_IDX_W+:FMT_W]),
          .tk_ascale       (scale_set_reg[tk_scale_idx][SCALE_W*row+:SCALE_W]),
          .row_sum         (row_sum[SUM_W*row+:SUM_W]),
          .row_nan         (row_nan[row]),
          .row_pinf        (row_pinf[row]),
          .row_ninf        (row_ninf[row]),
          .col_bscale      (bscale_stage[LAT+row+1]),
          .drain_read      (drain_read[row]),
          .drain_addr      (drain_addr),
          .rd_data         (unit_rd_data[DATA_W*row+:DATA_W]),
          .final_clear     (final_clear),
          .final_clear_mask(final_clear_mask),
          .slot_final      (unit_final[SLOTS*row+:SLOTS]),
          .idle            (unit_idle[row])
      );
    end
  endgenerate

  // drain
  wire drain_idle;

  bmx_racc_drain #(
      .ROWS(ROWS)
  ) u_drain (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush           (flush),
      .poison          (poison),
      .frame_odd       (frame_reg[0]),
      .dr_valid        (dr_valid),
      .dr_ready        (dr_ready),
      .dr_job          (dr_job),
      .dr_slot0        (dr_slot0),
      .dr_bn           (dr_bn),
      .dr_mv           (dr_mv),
      .dr_done         (dr_done),
      .slot_fp         (slot_fp_reg),
      .unit_final      (unit_final),
      .drain_read      (drain_read),
      .drain_addr      (drain_addr),
      .final_clear     (final_clear),
      .final_clear_mask(final_clear_mask),
      .unit_rd_data    (unit_rd_data),
      .ep_valid        (ep_valid),
      .ep_ready        (ep_ready),
      .ep_job          (ep_job),
      .ep_row          (ep_row),
      .ep_word         (ep_word),
      .ep_fp           (ep_fp),
      .ep_data         (ep_data),
      .ep_last         (ep_last),
      .idle            (drain_idle)
  );

  assign racc_idle = !(|tk_valid_stage[TK_CHAIN-1:1]) && (&unit_idle) && drain_idle;

endmodule
