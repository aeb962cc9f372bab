`include "bmx_att_defs.vh"

module bmx_att_qk_qbuf (
    input wire clk,
    input wire rst_n,

    // a new job restarts the row exponents of its context
    input wire                      ctx_valid,
    input wire [`BMX_ATT_CTX_W-1:0] ctx_ctx,

    // query beats
    input wire                        rw_valid,
    input wire [     `BMX_DEST_W-1:0] rw_dest,
    input wire [`BMX_DEST_ADDR_W-1:0] rw_addr,
    input wire [     `BMX_DATA_W-1:0] rw_data,

    // reads of 16 dimensions of the 8 rows of a pass
    input wire                         rd_valid,
    input wire [   `BMX_ATT_CTX_W-1:0] rd_ctx,
    input wire                         rd_pass,
    input wire [`BMX_ATT_SLICES_W-1:0] rd_chunk,
    input wire [   `BMX_ATT_LANES-1:0] rd_lanes,

    // three cycles later
    output wire [`BMX_ATT_LANES*`BMX_DATA_W-1:0] q_sig,
    output wire [`BMX_ATT_LANES*`BMX_ATT_SLICE*`BMX_ATT_CLASS_W-1:0] q_class,
    output wire [`BMX_ATT_LANES*`BMX_ATT_SLICE-1:0] q_zero,
    output wire [`BMX_ATT_LANES*`BMX_ATT_SLICE-1:0] q_sign,

    // row exponents of a pass
    input  wire [  `BMX_ATT_CTX_W-1:0] xq_ctx,
    input  wire                        xq_pass,
    output reg  [`BMX_ATT_LANES*8-1:0] xq,

    output wire busy
);

  localparam LANES = `BMX_ATT_LANES;
  localparam LANE_W = `BMX_ATT_LANE_W;
  localparam ROWS = `BMX_ATT_ROWS;
  localparam ROW_W = `BMX_ATT_ROW_W;
  localparam CTXS = `BMX_ATT_CTXS;
  localparam CTX_W = `BMX_ATT_CTX_W;
  localparam DATA_W = `BMX_DATA_W;
  localparam SLICE = `BMX_ATT_SLICE;
  localparam CLASS_W = `BMX_ATT_CLASS_W;
  localparam CHUNK_W = `BMX_ATT_SLICES_W;
  localparam WORD_W = CTX_W + 1 + CHUNK_W;
  localparam WORDS = 1 << WORD_W;
  localparam TAG_W = CTX_W + ROW_W;
  localparam [7:0] EXP_NONE = 8'd1;

  // beat address: context, row and beat of 16 dimensions
  wire q_write = rw_valid && (rw_dest == `BMX_ATT_DEST_Q);
  wire [CTX_W-1:0] wr_ctx = rw_addr[ROW_W+CHUNK_W+:CTX_W];
  wire [ROW_W-1:0] wr_row = rw_addr[CHUNK_W+:ROW_W];
  wire [CHUNK_W-1:0] wr_beat = rw_addr[CHUNK_W-1:0];

  /* verilator lint_off UNUSEDSIGNAL */  // query beat addresses are 9 bits
  wire [`BMX_DEST_ADDR_W-1:0] unused_addr = rw_addr;
  /* verilator lint_on UNUSEDSIGNAL */

  // row exponents, the largest over each row's finite nonzero elements
  wire [DATA_W-1:0] exponents;
  wire max_valid;
  wire [TAG_W-1:0] max_row;
  wire [7:0] max_exp;

  bmx_att_kv_beat_exp u_beat_exp (
      .data     (rw_data),
      .fmt      (`BMX_ATT_KV_BF16),
      .exponents(exponents)
  );

  bmx_att_kv_exp_max #(
      .TAG_W(TAG_W)
  ) u_max (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (q_write),
      .in_tag      ({wr_ctx, wr_row}),
      .in_exponents(exponents),
      .out_valid   (max_valid),
      .out_tag     (max_row),
      .out_max     (max_exp),
      .busy        (busy)
  );

  reg [7:0] xq_reg[0:CTXS*ROWS-1];

  wire [7:0] current = xq_reg[max_row];
  wire [7:0] merged = (max_exp > current) ? max_exp : current;

  always @(posedge clk) begin : xq_logic
    integer r;
    if (max_valid) begin
      xq_reg[max_row] <= merged;
    end
    if (ctx_valid) begin
      for (r = 0; r < ROWS; r = r + 1) begin
        xq_reg[{ctx_ctx, r[ROW_W-1:0]}] <= EXP_NONE;
      end
    end
  end

  always @(*) begin : xq_view_logic
    integer i;
    for (i = 0; i < LANES; i = i + 1) begin
      xq[8*i+:8] = xq_reg[{xq_ctx, xq_pass, i[LANE_W-1:0]}];
    end
  end

  // read stage: exponents of the 8 rows and lane enables
  reg s1_valid_reg;
  reg [LANES-1:0] s1_lanes_reg;
  reg [LANES*8-1:0] s1_xq_reg;

  always @(posedge clk) begin : s1_logic
    integer i;
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= rd_valid;
    end
    if (rd_valid) begin
      s1_lanes_reg <= rd_lanes;
      for (i = 0; i < LANES; i = i + 1) begin
        s1_xq_reg[8*i+:8] <= xq_reg[{rd_ctx, rd_pass, i[LANE_W-1:0]}];
      end
    end
  end

  // one buffer per row lane: lane i holds rows i and i + 8 of both contexts
  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [DATA_W-1:0] word;

      bmx_ram_1r1w #(
          .WORDS (WORDS),
          .WIDTH (DATA_W),
          .ADDR_W(WORD_W)
      ) u_rows (
          .clk    (clk),
          .wr_en  (q_write && (wr_row[LANE_W-1:0] == lane)),
          .wr_addr({wr_ctx, wr_row[ROW_W-1], wr_beat}),
          .wr_data(rw_data),
          .rd_en  (rd_valid),
          .rd_addr({rd_ctx, rd_pass, rd_chunk}),
          .rd_data(word)
      );

      // rows at or past R read as zero
      bmx_att_kv_align #(
          .EXPS(1)
      ) u_align (
          .clk         (clk),
          .rst_n       (rst_n),
          .in_valid    (s1_valid_reg),
          .in_fmt      (`BMX_ATT_KV_BF16),
          .in_zero     (!s1_lanes_reg[lane]),
          .in_codes    (word),
          .in_block_exp(s1_xq_reg[8*lane+:8]),
          .out_sig     (q_sig[DATA_W*lane+:DATA_W]),
          /* verilator lint_off PINCONNECTEMPTY */
          // the row exponents are read through xq
          .out_exp     (),
          /* verilator lint_on PINCONNECTEMPTY */
          .out_class   (q_class[SLICE*CLASS_W*lane+:SLICE*CLASS_W]),
          .out_zero    (q_zero[SLICE*lane+:SLICE]),
          .out_sign    (q_sign[SLICE*lane+:SLICE]),
          /* verilator lint_off PINCONNECTEMPTY */
          // the order of query loads and reads is kept by the walker
          .order_fault ()
          /* verilator lint_on PINCONNECTEMPTY */
      );
    end
  endgenerate

endmodule
