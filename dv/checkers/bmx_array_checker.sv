`include "bmx_defs.vh"

module bmx_array_checker #(
    parameter int ROWS = 32,
    parameter int COLS = 32,
    parameter int PAD  = 0
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic [          ROWS*8-1:0] arr_a_code,
    input logic [          COLS*8-1:0] arr_b_code,
    input logic [          ROWS*2-1:0] arr_a_fmt,
    input logic [            ROWS-1:0] arr_a_last,
    input logic [            ROWS-1:0] row_valid,
    input logic [ROWS*`BMX_GSUM_W-1:0] row_sum,
    input logic [            ROWS-1:0] row_nan,
    input logic [            ROWS-1:0] row_pinf,
    input logic [            ROWS-1:0] row_ninf,
    input logic [       ROWS*COLS-1:0] cell_done
);

  localparam int GROUP = `BMX_GROUP;
  localparam int SUM_W = `BMX_GSUM_W;
  localparam int LAT = `BMX_ARRAY_LAT;
  localparam int FIRST_OUT = LAT - (GROUP - 1);
  localparam int HISTORY = FIRST_OUT + COLS - 1;
  localparam int AGE_W = 6;
  localparam logic [AGE_W-1:0] AGE_FULL = AGE_W'(GROUP);

  generate
    if (PAD < 0) begin : g_latency
      $error("bmx_array needs %0d more cycles than BMX_ARRAY_LAT", -PAD);
    end
    if (COLS > GROUP) begin : g_width
      $error("bmx_array rows deliver one group per cycle only up to %0d columns", GROUP);
    end
  endgenerate

  // the group-end marker of lane 0, delayed by j cycles for B lane j
  logic [COLS-1:0] b_last;

  assign b_last[0] = arr_a_last[0];

  generate
    if (COLS > 1) begin : g_b_delay
      logic [COLS-2:0] delayed;

      always_ff @(posedge clk) begin
        if (!rst_n) delayed <= '0;
        else delayed <= b_last[COLS-2:0];
      end

      assign b_last[COLS-1:1] = delayed;
    end
  endgenerate

  genvar i;
  genvar j;
  generate
    for (i = 0; i < ROWS; i = i + 1) begin : g_a_lane
      logic [AGE_W-1:0] since_last;
      logic [AGE_W-1:0] fmt_age;
      logic [      1:0] fmt_previous;
      logic [GROUP-2:0] pending;
      logic             nonzero;

      assign nonzero = |arr_a_code[i*8+:8];

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          since_last <= AGE_FULL;
          fmt_age    <= AGE_FULL;
          pending    <= '0;
        end else begin
          fmt_previous <= arr_a_fmt[i*2+:2];
          since_last <= arr_a_last[i] ? '0 : (since_last == AGE_FULL) ? AGE_FULL : since_last + 1'b1;
          fmt_age <= (arr_a_fmt[i*2+:2] != fmt_previous) ? '0 :
              (fmt_age == AGE_FULL) ? AGE_FULL : fmt_age + 1'b1;
          pending <= arr_a_last[i] ? '0 : {pending[GROUP-3:0], nonzero};
        end
      end

      // groups on one lane are at least a group apart
      a_group_spacing :
      assert property (@(posedge clk) disable iff (!rst_n) arr_a_last[i] |-> since_last >= AGE_W'(GROUP - 1));

      // the format holds for the 32 steps of a group
      a_format_stable :
      assert property (@(posedge clk) disable iff (!rst_n) arr_a_last[i] |-> fmt_age >= AGE_W'(GROUP - 2) && arr_a_fmt[i*2+:2] == fmt_previous);

      // a nonzero code belongs to a group whose end follows within 31 cycles
      a_idle_zero :
      assert property (@(posedge clk) disable iff (!rst_n) pending[GROUP-2] |-> arr_a_last[i]);

      if (i < ROWS - 1) begin : g_skew
        a_last_skew :
        assert property (@(posedge clk) disable iff (!rst_n) arr_a_last[i] |=> arr_a_last[i+1]);
        a_last_skew_back :
        assert property (@(posedge clk) disable iff (!rst_n) arr_a_last[i+1] |-> $past(
            arr_a_last[i]
        ));
      end
    end

    for (j = 0; j < COLS; j = j + 1) begin : g_b_lane
      logic [GROUP-2:0] pending;

      always_ff @(posedge clk) begin
        if (!rst_n) pending <= '0;
        else pending <= b_last[j] ? '0 : {pending[GROUP-3:0], |arr_b_code[j*8+:8]};
      end

      b_idle_zero :
      assert property (@(posedge clk) disable iff (!rst_n) pending[GROUP-2] |-> b_last[j]);
    end

    for (i = 0; i < ROWS; i = i + 1) begin : g_row
      // lane i ends a group FIRST_OUT cycles before its column 0 result
      logic [HISTORY-1:0] history;
      logic               expect_valid;

      always_ff @(posedge clk) begin
        if (!rst_n) history <= '0;
        else history <= {history[HISTORY-2:0], arr_a_last[i]};
      end

      assign expect_valid = |history[HISTORY-1:FIRST_OUT-1];

      // one finished cell per row and cycle
      cell_done_onehot :
      assert property (@(posedge clk) disable iff (!rst_n) $onehot0(cell_done[i*COLS+:COLS]));

      // a result in exactly the cycle the group end sets, and in no other
      row_valid_timing :
      assert property (@(posedge clk) disable iff (!rst_n) row_valid[i] == expect_valid);

      row_flags_exclusive :
      assert property (@(posedge clk) disable iff (!rst_n) row_valid[i] |-> $onehot0(
          {row_nan[i], row_pinf[i], row_ninf[i]}
      ));

      row_known :
      assert property (@(posedge clk) disable iff (!rst_n) row_valid[i] |-> !$isunknown(
          {row_sum[i*SUM_W+:SUM_W], row_nan[i], row_pinf[i], row_ninf[i]}
      ));
    end
  endgenerate

endmodule

bind bmx_array bmx_array_checker #(
    .ROWS(ROWS),
    .COLS(COLS),
    .PAD (PAD)
) u_bmx_array_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .arr_a_code(arr_a_code),
    .arr_b_code(arr_b_code),
    .arr_a_fmt (arr_a_fmt),
    .arr_a_last(arr_a_last),
    .row_valid (row_valid),
    .row_sum   (row_sum),
    .row_nan   (row_nan),
    .row_pinf  (row_pinf),
    .row_ninf  (row_ninf),
    .cell_done (cell_done)
);
