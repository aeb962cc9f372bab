`include "bmx_defs.vh"

module bmx_array #(
    parameter ROWS = 32,
    parameter COLS = 32
) (
    input wire clk,
    input wire rst_n,

    // skewed operands
    input wire [   ROWS*`BMX_CODE_W-1:0] arr_a_code,
    input wire [   COLS*`BMX_CODE_W-1:0] arr_b_code,
    input wire [ROWS*`BMX_GRP_FMT_W-1:0] arr_a_fmt,
    input wire [  ROWS-1:0] arr_a_last,

    // finished groups, one row unit each
    output wire [            ROWS-1:0] row_valid,
    output wire [ROWS*`BMX_GSUM_W-1:0] row_sum,
    output wire [            ROWS-1:0] row_nan,
    output wire [            ROWS-1:0] row_pinf,
    output wire [            ROWS-1:0] row_ninf
);

  localparam CODE_W = `BMX_CODE_W;
  localparam FMT_W = `BMX_GRP_FMT_W;
  localparam SUM_W = `BMX_GSUM_W;
  localparam LO_W = SUM_W / 2;
  localparam HI_W = SUM_W - LO_W;
  localparam SEG_COLS = 8;
  localparam SEGMENTS = (COLS + SEG_COLS - 1) / SEG_COLS;

  // Column 0 of row 0 leaves GROUP + 3 + SEGMENTS cycles after the first K step
  // enters: 31 more K steps, three cell stages, one collection stage per segment
  // and the carry resolve. Input stages make up the rest of BMX_ARRAY_LAT.
  localparam PIPE_LAT = `BMX_GROUP + 3 + SEGMENTS;
  localparam PAD = `BMX_ARRAY_LAT - PIPE_LAT;
  localparam A_W = ROWS * (CODE_W + FMT_W + 1);
  localparam B_W = COLS * CODE_W;

  // latency padding
  wire [A_W-1:0] a_in;
  wire [B_W-1:0] b_in;

  generate
    if (PAD > 0) begin : g_pad
      reg  [PAD*A_W-1:0] pad_a_reg;
      reg  [PAD*B_W-1:0] pad_b_reg;
      wire [PAD*A_W-1:0] pad_a_next;
      wire [PAD*B_W-1:0] pad_b_next;

      if (PAD == 1) begin : g_single
        assign pad_a_next = {arr_a_last, arr_a_fmt, arr_a_code};
        assign pad_b_next = arr_b_code;
      end else begin : g_shift
        assign pad_a_next = {pad_a_reg[(PAD-1)*A_W-1:0], arr_a_last, arr_a_fmt, arr_a_code};
        assign pad_b_next = {pad_b_reg[(PAD-1)*B_W-1:0], arr_b_code};
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          pad_a_reg <= {(PAD * A_W) {1'b0}};
          pad_b_reg <= {(PAD * B_W) {1'b0}};
        end else begin
          pad_a_reg <= pad_a_next;
          pad_b_reg <= pad_b_next;
        end
      end

      assign a_in = pad_a_reg[(PAD-1)*A_W+:A_W];
      assign b_in = pad_b_reg[(PAD-1)*B_W+:B_W];
    end else begin : g_direct
      assign a_in = {arr_a_last, arr_a_fmt, arr_a_code};
      assign b_in = arr_b_code;
    end
  endgenerate

  // systolic links, one more than the cells in the direction of travel
  /* verilator lint_off UNUSEDSIGNAL */  // links out of the last column and row
  wire [ROWS*(COLS+1)*CODE_W-1:0] a_code_link;
  wire [ ROWS*(COLS+1)*FMT_W-1:0] a_fmt_link;
  wire [       ROWS*(COLS+1)-1:0] a_last_link;
  wire [(ROWS+1)*COLS*CODE_W-1:0] b_code_link;
  /* verilator lint_on UNUSEDSIGNAL */

  // cell results
  wire [                ROWS-1:0] row_clear;
  wire [           ROWS*COLS-1:0] cell_done;
  wire [      ROWS*COLS*LO_W-1:0] cell_lo;
  wire [      ROWS*COLS*HI_W-1:0] cell_hi;
  wire [           ROWS*COLS-1:0] cell_carry;
  wire [           ROWS*COLS-1:0] cell_nan;
  wire [           ROWS*COLS-1:0] cell_pinf;
  wire [           ROWS*COLS-1:0] cell_ninf;

  genvar i;
  genvar j;
  generate
    for (j = 0; j < COLS; j = j + 1) begin : g_b_edge
      assign b_code_link[j*CODE_W+:CODE_W] = b_in[j*CODE_W+:CODE_W];
    end

    for (i = 0; i < ROWS; i = i + 1) begin : g_row
      localparam A_EDGE = i * (COLS + 1);

      assign a_code_link[A_EDGE*CODE_W+:CODE_W] = a_in[i*CODE_W+:CODE_W];
      assign a_fmt_link[A_EDGE*FMT_W+:FMT_W] = a_in[ROWS*CODE_W+i*FMT_W+:FMT_W];
      assign a_last_link[A_EDGE] = a_in[ROWS*(CODE_W+FMT_W)+i];

      for (j = 0; j < COLS; j = j + 1) begin : g_col
        localparam A_HERE = i * (COLS + 1) + j;
        localparam B_HERE = i * COLS + j;
        localparam CELL = i * COLS + j;

        bmx_mac_cell u_cell (
            .clk       (clk),
            .rst_n     (rst_n),
            .clear     (row_clear[i]),
            .a_code_in (a_code_link[A_HERE*CODE_W+:CODE_W]),
            .a_fmt_in  (a_fmt_link[A_HERE*FMT_W+:FMT_W]),
            .a_last_in (a_last_link[A_HERE]),
            .b_code_in (b_code_link[B_HERE*CODE_W+:CODE_W]),
            .a_code_out(a_code_link[(A_HERE+1)*CODE_W+:CODE_W]),
            .a_fmt_out (a_fmt_link[(A_HERE+1)*FMT_W+:FMT_W]),
            .a_last_out(a_last_link[A_HERE+1]),
            .b_code_out(b_code_link[(B_HERE+COLS)*CODE_W+:CODE_W]),
            .done      (cell_done[CELL]),
            .sum_lo    (cell_lo[CELL*LO_W+:LO_W]),
            .sum_hi    (cell_hi[CELL*HI_W+:HI_W]),
            .sum_carry (cell_carry[CELL]),
            .sum_nan   (cell_nan[CELL]),
            .sum_pinf  (cell_pinf[CELL]),
            .sum_ninf  (cell_ninf[CELL])
        );
      end

      bmx_array_collect #(
          .COLS    (COLS),
          .SEG_COLS(SEG_COLS)
      ) u_collect (
          .clk       (clk),
          .rst_n     (rst_n),
          .clear     (row_clear[i]),
          .cell_done (cell_done[i*COLS+:COLS]),
          .cell_lo   (cell_lo[i*COLS*LO_W+:COLS*LO_W]),
          .cell_hi   (cell_hi[i*COLS*HI_W+:COLS*HI_W]),
          .cell_carry(cell_carry[i*COLS+:COLS]),
          .cell_nan  (cell_nan[i*COLS+:COLS]),
          .cell_pinf (cell_pinf[i*COLS+:COLS]),
          .cell_ninf (cell_ninf[i*COLS+:COLS]),
          .row_valid (row_valid[i]),
          .row_sum   (row_sum[i*SUM_W+:SUM_W]),
          .row_nan   (row_nan[i]),
          .row_pinf  (row_pinf[i]),
          .row_ninf  (row_ninf[i])
      );
    end
  endgenerate

endmodule
