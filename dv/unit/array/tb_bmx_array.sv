`include "bmx_defs.vh"

module tb_bmx_array #(
    parameter int ROWS = 8,
    parameter int COLS = 8
);
  import bmx_array_model_pkg::*;

  localparam int LAT = `BMX_ARRAY_LAT;

  bit clk = 0;
  bit rst_n = 0;
  bit [ROWS*8-1:0] arr_a_code = '0;
  bit [COLS*8-1:0] arr_b_code = '0;
  bit [ROWS*2-1:0] arr_a_fmt = '0;
  bit [ROWS-1:0] arr_a_last = '0;

  wire [ROWS-1:0] row_valid;
  wire [ROWS*SUM_W-1:0] row_sum;
  wire [ROWS-1:0] row_nan;
  wire [ROWS-1:0] row_pinf;
  wire [ROWS-1:0] row_ninf;

  always #1 clk = ~clk;

  // a netlist laid out at reduced size has its shape built in
`ifdef BMX_GATE_NETLIST
  bmx_array u_dut (
`else
  bmx_array #(
      .ROWS(ROWS),
      .COLS(COLS)
  ) u_dut (
`endif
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
      .row_ninf  (row_ninf)
  );

  // stimulus
  array_schedule schedule;
  int cycle = -1;
  int checked = 0;
  int errors = 0;
  int outcome[4][4];
  bit running = 0;

  function automatic profile_e choose_profile();
    int roll;
    roll = $urandom_range(99);
    if (roll < 30) return PROFILE_RANDOM;
    if (roll < 55) return PROFILE_SPECIAL;
    if (roll < 65) return PROFILE_EXTREME;
    if (roll < 80) return PROFILE_SMALL;
    if (roll < 95) return PROFILE_SPARSE;
    return PROFILE_INF_ZERO;
  endfunction

  task automatic build(int group_count, int reset_count);
    array_group group;
    int t;
    int t0;
    int cut;
    int previous_fmt;
    int reset_at[$];
    int total;

    total = 8 + group_count * 48 + reset_count * 80 + ROWS + COLS + LAT + 64;
    schedule = new(ROWS, COLS, LAT, total);
    schedule.reset(0, 2);

    // groups that a mid-traffic reset will cut
    repeat (reset_count) reset_at.push_back($urandom_range(1, group_count - 1));

    group = new(ROWS, COLS);
    t = 3;
    previous_fmt = -1;
    for (int g = 0; g < group_count; g++) begin
      t0 = t + (($urandom_range(3) == 0) ? $urandom_range(1, 40) : 0);
      if (g == 0) begin
        group.fill(FMT_E5M2, PROFILE_INF_ZERO);
      end else begin
        group.fill($urandom_range(3), choose_profile());
        if ($urandom_range(4) == 0) begin
          group.mask($urandom_range(1, ROWS), $urandom_range(1, COLS), $urandom_range(1, GROUP));
        end
      end
      cut = schedule.cycles;
      foreach (reset_at[r]) begin
        if (reset_at[r] == g) cut = t0 + $urandom_range(0, ROWS + COLS + LAT + GROUP);
      end
      schedule.place(group, t0, g, previous_fmt);
      previous_fmt = group.fmt;
      t = t0 + GROUP;
      if (cut < schedule.cycles) begin
        // the next group may start in the first cycle after reset
        int length;
        length = $urandom_range(1, 3);
        schedule.reset(cut, cut + length - 1);
        if (t < cut + length)
          t = cut + length + (($urandom_range(1) != 0) ? 0 : $urandom_range(1, 8));
        previous_fmt = -1;
      end
    end
  endtask

  // drive like the feeder registers and check each row in every cycle
  always @(posedge clk) begin
    if (running) begin
      int c;
      c = cycle + 1;
      if (c < schedule.cycles) begin
        rst_n <= schedule.rst_n[c];
        for (int i = 0; i < ROWS; i++) begin
          arr_a_code[i*8+:8] <= schedule.a_code[c][i];
          arr_a_fmt[i*2+:2]  <= schedule.a_fmt[c][i];
          arr_a_last[i]      <= schedule.a_last[c][i];
        end
        for (int j = 0; j < COLS; j++) arr_b_code[j*8+:8] <= schedule.b_code[c][j];
      end
      if (cycle >= 0 && cycle < schedule.cycles) begin
        for (int i = 0; i < ROWS; i++) begin
          row_expect_t e;
          result_t got;
          e = schedule.expected[cycle][i];
          got = '{
              sum: sign_extend(row_sum[i*SUM_W+:SUM_W]),
              nan: row_nan[i],
              pinf: row_pinf[i],
              ninf: row_ninf[i]
          };
          if (row_valid[i] !== e.valid) begin
            errors++;
            if (errors < 20) begin
              $display("ERROR cycle %0d row %0d: row_valid %b, expected %b (group %0d)", cycle, i,
                       row_valid[i], e.valid, e.group);
            end
          end else if (e.valid) begin
            checked++;
            if (e.group == 0 && i == 0 && e.col == 0) begin
              $display("infinity times zero (E5M2 A(0,3) = +inf, B(3,0) = +0): cell (0,0) gave %s",
                       describe(got));
            end
            outcome[e.fmt][e.result.nan?1 : e.result.pinf?2 : e.result.ninf?3 : 0]++;
            if (got.nan !== e.result.nan || got.pinf !== e.result.pinf ||
                got.ninf !== e.result.ninf ||
                (!e.result.nan && !e.result.pinf && !e.result.ninf && got.sum !== e.result.sum)) begin
              errors++;
              if (errors < 20) begin
                $display("ERROR cycle %0d row %0d group %0d %s: got %s, expected %s", cycle, i,
                         e.group, format_name(e.fmt), describe(got), describe(e.result));
              end
            end
          end
        end
      end
      cycle <= cycle + 1;
    end
  end

  initial begin
    int group_count;
    int reset_count;
    if (!$value$plusargs("groups=%d", group_count)) group_count = 600;
    if (!$value$plusargs("resets=%d", reset_count)) reset_count = 3;
    build(group_count, reset_count);
    $display(
        "tb_bmx_array %0dx%0d: %0d groups, %0d format changes, %0d resets, %0d results lost to reset",
        ROWS, COLS, schedule.groups, schedule.format_changes, schedule.resets, schedule.lost);
    running = 1;
    while (cycle < schedule.cycles) @(posedge clk);
    for (int f = 0; f < 4; f++) begin
      $display("  %s: %0d finite, %0d NaN, %0d +inf, %0d -inf", format_name(f), outcome[f][0],
               outcome[f][1], outcome[f][2], outcome[f][3]);
    end
    if (errors == 0)
      $display("PASS tb_bmx_array %0dx%0d: %0d results checked", ROWS, COLS, checked);
    else $display("FAIL tb_bmx_array %0dx%0d: %0d errors", ROWS, COLS, errors);
    $finish;
  end

endmodule
