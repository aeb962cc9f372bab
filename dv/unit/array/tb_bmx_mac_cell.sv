`include "bmx_defs.vh"

module tb_bmx_mac_cell;
  import bmx_array_model_pkg::*;

  localparam longint CELL_LAT = 3;
  localparam int LO_W = SUM_W / 2;

  bit clk = 0;
  bit rst_n = 0;
  bit clear = 0;
  bit [7:0] a_code_in = 0;
  bit [1:0] a_fmt_in = 0;
  bit a_last_in = 0;
  bit [7:0] b_code_in = 0;

  wire [`BMX_CODE_W-1:0] a_code_out;
  wire [`BMX_GRP_FMT_W-1:0] a_fmt_out;
  wire a_last_out;
  wire [`BMX_CODE_W-1:0] b_code_out;
  wire done;
  wire [LO_W-1:0] sum_lo;
  wire [SUM_W-LO_W-1:0] sum_hi;
  wire sum_carry;
  wire sum_nan;
  wire sum_pinf;
  wire sum_ninf;

  always #1 clk = ~clk;

  bmx_mac_cell u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .a_code_in (a_code_in),
      .a_fmt_in  (a_fmt_in),
      .a_last_in (a_last_in),
      .b_code_in (b_code_in),
      .a_code_out(a_code_out),
      .a_fmt_out (a_fmt_out),
      .a_last_out(a_last_out),
      .b_code_out(b_code_out),
      .done      (done),
      .sum_lo    (sum_lo),
      .sum_hi    (sum_hi),
      .sum_carry (sum_carry),
      .sum_nan   (sum_nan),
      .sum_pinf  (sum_pinf),
      .sum_ninf  (sum_ninf)
  );

  // scoreboard
  typedef struct {
    longint  due;
    result_t result;
    string   what;
  } expect_t;

  expect_t expected[$];
  longint cycle = 0;
  int checked = 0;
  int errors = 0;

  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    bit [SUM_W-1:0] resolved;
    result_t got;
    resolved = {sum_hi + (SUM_W - LO_W)'(sum_carry), sum_lo};
    got = finish('{sum: sign_extend(resolved), nan: sum_nan, pinf: sum_pinf, ninf: sum_ninf});
    if (expected.size() != 0 && expected[0].due == cycle) begin
      expect_t e;
      e = expected.pop_front();
      checked++;
      if (!done) begin
        errors++;
        $display("ERROR cycle %0d: %s not done", cycle, e.what);
      end else if (got.nan != e.result.nan || got.pinf != e.result.pinf ||
                   got.ninf != e.result.ninf ||
                   (!e.result.nan && !e.result.pinf && !e.result.ninf && got.sum != e.result.sum)) begin
        errors++;
        if (errors < 20) begin
          $display("ERROR cycle %0d: %s gave %s, expected %s", cycle, e.what, describe(got),
                   describe(e.result));
        end
      end
    end else if (rst_n && done) begin
      errors++;
      $display("ERROR cycle %0d: done without a group", cycle);
    end
  end

  // drive one K step, and queue the group result when it ends
  result_t running = '{sum: 0, nan: 0, pinf: 0, ninf: 0};

  task automatic step(bit [7:0] a, bit [7:0] b, int fmt, bit last, string what);
    @(posedge clk);
    a_code_in <= a;
    b_code_in <= b;
    a_fmt_in  <= 2'(fmt);
    a_last_in <= last;
    running = add(running, product(a, b, fmt));
    if (last) begin
      expected.push_back('{due: cycle + 1 + CELL_LAT, result: finish(running), what: what});
      running = '{sum: 0, nan: 0, pinf: 0, ninf: 0};
    end
  endtask

  task automatic idle(int cycles);
    repeat (cycles) begin
      @(posedge clk);
      a_code_in <= 8'h00;
      b_code_in <= 8'h00;
      a_fmt_in  <= 2'($urandom_range(3));
      a_last_in <= 1'b0;
    end
  endtask

  initial begin
    int groups;
    int fmt;
    int length;
    array_group group;

    if (!$value$plusargs("groups=%d", groups)) groups = 4000;

    // reset with a stale product in the pipeline, then the two clear cycles
    a_code_in = 8'h7E;
    b_code_in = 8'h7E;
    a_fmt_in  = 2'(FMT_E4M3);
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
    clear <= 1'b1;
    a_code_in <= 8'h00;
    b_code_in <= 8'h00;
    repeat (2) @(posedge clk);
    clear <= 1'b0;

    // every code pair of every format, one product per group
    for (fmt = 0; fmt < 4; fmt++) begin
      for (int a = 0; a < code_count(fmt); a++) begin
        for (int b = 0; b < code_count(fmt); b++) begin
          step(8'(a), 8'(b), fmt, 1'b1, $sformatf("%s %02x x %02x", format_name(fmt), a, b));
        end
      end
      $display("swept %s: %0d pairs", format_name(fmt), code_count(fmt) * code_count(fmt));
    end

    // random groups of full and short length, back to back or with idle cycles
    group = new(1, 1);
    for (int g = 0; g < groups; g++) begin
      fmt = $urandom_range(3);
      group.fill(fmt, profile_e'($urandom_range(PROFILE_INF_ZERO)));
      length = ($urandom_range(3) == 0) ? $urandom_range(1, GROUP) : GROUP;
      for (int k = 0; k < length; k++) begin
        step(group.a[0][k], group.b[k][0], group.fmt, k == length - 1, $sformatf(
             "group %0d %s", g, format_name(group.fmt)));
      end
      if ($urandom_range(7) == 0) idle($urandom_range(1, 5));
    end

    idle(int'(CELL_LAT) + 2);
    if (expected.size() != 0) begin
      errors++;
      $display("ERROR: %0d results never came", expected.size());
    end
    if (errors == 0) $display("PASS tb_bmx_mac_cell: %0d results checked", checked);
    else $display("FAIL tb_bmx_mac_cell: %0d errors in %0d results", errors, checked);
    $finish;
  end

endmodule
