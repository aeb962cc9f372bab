`include "bmx_defs.vh"

module bmx_row_acc_formal (
    input wire clk,
    input wire rst_n,

    input wire [          2:0] phase_start,
    input wire [`BMX_JOBS-1:0] poison,
    input wire                 flush,

    input wire                   tk_valid,
    input wire [ `BMX_JOB_W-1:0] tk_job,
    input wire [`BMX_SLOT_W-1:0] tk_slot,
    input wire                   tk_first,
    input wire                   tk_last,
    input wire [            1:0] tk_fmt,
    input wire [            7:0] tk_ascale,
    input wire [`BMX_GSUM_W-1:0] row_sum,
    input wire                   row_nan,
    input wire                   row_pinf,
    input wire                   row_ninf,
    input wire [            7:0] col_bscale,

    input wire                   drain_read,
    input wire [`BMX_ACC_AW-1:0] drain_addr,
    input wire                   final_clear,
    input wire [ `BMX_SLOTS-1:0] final_clear_mask
);

  localparam GROUP = `BMX_GROUP;
  localparam [2:0] READ_PHASE = 3'd6;
  localparam [2:0] WRITE_PHASE = 3'd0;

  wire [`BMX_DATA_W-1:0] rd_data;
  wire [ `BMX_SLOTS-1:0] slot_final;
  wire                   idle;

  // frame counter of this unit, any phase at reset
  reg  [            2:0] phase_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      phase_reg <= phase_start;
    end else begin
      phase_reg <= phase_reg + 3'd1;
    end
  end

  bmx_row_acc dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush           (flush),
      .poison          (poison),
      .frame_phase     (phase_reg),
      .tk_valid        (tk_valid),
      .tk_job          (tk_job),
      .tk_slot         (tk_slot),
      .tk_first        (tk_first),
      .tk_last         (tk_last),
      .tk_fmt          (tk_fmt),
      .tk_ascale       (tk_ascale),
      .row_sum         (row_sum),
      .row_nan         (row_nan),
      .row_pinf        (row_pinf),
      .row_ninf        (row_ninf),
      .col_bscale      (col_bscale),
      .drain_read      (drain_read),
      .drain_addr      (drain_addr),
      .rd_data         (rd_data),
      .final_clear     (final_clear),
      .final_clear_mask(final_clear_mask),
      .slot_final      (slot_final),
      .idle            (idle)
  );

  // reset in the first cycle
  `include "bmx_formal_reset.vh"

  // groups at least a group length apart, drain reads in odd frame phases
  // (the drain's own proof), a flush only while idle
  reg [5:0] since_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      since_reg <= GROUP[5:0];
    end else if (tk_valid) begin
      since_reg <= 6'd1;
    end else if (since_reg != GROUP[5:0]) begin
      since_reg <= since_reg + 6'd1;
    end
  end

  always @(*) begin
    if (rst_n) begin
      assume (!tk_valid || since_reg == GROUP[5:0]);
      assume (!drain_read || phase_reg[0]);
      assume (!flush || idle);
    end
  end

  wire rmw_read = dut.rmw_read;
  wire rmw_write = dut.rmw_write;

  always @(posedge clk) begin
    if (rst_n && !init_reg) begin
      // read-modify-write in its two fixed phases, so never against the drain
      a_rmw_read_phase : assert (!rmw_read || phase_reg == READ_PHASE);
      a_rmw_write_phase : assert (!rmw_write || phase_reg == WRITE_PHASE);
      a_port_exclusive :
      assert (!(drain_read && (rmw_read || rmw_write)) && !(rmw_read && rmw_write));
    end
  end

endmodule
