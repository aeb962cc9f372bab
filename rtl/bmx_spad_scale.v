`include "bmx_defs.vh"

module bmx_spad_scale (
    input wire clk,
    input wire rst_n,
    input wire flush,

    // scale words from the read port
    input wire                     wr_valid,
    input wire                     wr_operand_b,
    input wire [`BMX_SCALE_AW-1:0] wr_addr,
    input wire [  `BMX_DATA_W-1:0] wr_data,

    // one read per group, in the cycle of its first bank read
    input wire                         rd_valid,
    input wire                         rd_half,
    input wire [`BMX_SCALE_WORD_W-1:0] rd_a_word,
    input wire [`BMX_SCALE_WORD_W-1:0] rd_b_word,

    // group control in the cycle before t0
    input wire                      gc_valid,
    input wire                      gc_mx,
    input wire [`BMX_GRP_FMT_W-1:0] gc_fmt,
    input wire [    `BMX_JOB_W-1:0] gc_job,
    input wire [   `BMX_SLOT_W-1:0] gc_slot,
    input wire                      gc_first,
    input wire                      gc_last,
    input wire [  `BMX_VALID_W-1:0] gc_mv,
    input wire [  `BMX_VALID_W-1:0] gc_nv,

    output reg                       grp_valid,
    output reg  [    `BMX_JOB_W-1:0] grp_job,
    output reg  [   `BMX_SLOT_W-1:0] grp_slot,
    output reg                       grp_first,
    output reg                       grp_last,
    output reg  [`BMX_GRP_FMT_W-1:0] grp_fmt,
    output reg  [   `BMX_ROWS*8-1:0] grp_ascale,
    output wire [  `BMX_SCALE_W-1:0] grp_bscale
);

  localparam WORD_AW = `BMX_SCALE_WORD_W;
  localparam WORDS = 1 << WORD_AW;
  localparam WIDTH = `BMX_DATA_W;
  localparam LANES = `BMX_ROWS;
  localparam SCALE_W = `BMX_SCALE_W;
  localparam [SCALE_W-1:0] UNIT = `BMX_E8M0_ONE;

  // one RAM per half and operand
  wire [WIDTH-1:0] a_rdata[0:1];
  wire [WIDTH-1:0] b_rdata[0:1];

  genvar half;
  generate
    for (half = 0; half < 2; half = half + 1) begin : g_half
      wire a_write = wr_valid && !wr_operand_b && (wr_addr[WORD_AW] == half);
      wire b_write = wr_valid && wr_operand_b && (wr_addr[WORD_AW] == half);
      wire read = rd_valid && (rd_half == half);

      bmx_ram_sp #(
          .WORDS (WORDS),
          .WIDTH (WIDTH),
          .ADDR_W(WORD_AW)
      ) u_a_ram (
          .clk  (clk),
          .en   (a_write || read),
          .we   (a_write),
          .addr (a_write ? wr_addr[WORD_AW-1:0] : rd_a_word),
          .wdata(wr_data),
          .rdata(a_rdata[half])
      );

      bmx_ram_sp #(
          .WORDS (WORDS),
          .WIDTH (WIDTH),
          .ADDR_W(WORD_AW)
      ) u_b_ram (
          .clk  (clk),
          .en   (b_write || read),
          .we   (b_write),
          .addr (b_write ? wr_addr[WORD_AW-1:0] : rd_b_word),
          .wdata(wr_data),
          .rdata(b_rdata[half])
      );
    end
  endgenerate

  // read data
  reg             read_pending_reg;
  reg             read_half_reg;
  reg [WIDTH-1:0] a_scale_reg;
  reg [WIDTH-1:0] b_scale_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      read_pending_reg <= 1'b0;
    end else begin
      read_pending_reg <= rd_valid;
    end
  end

  always @(posedge clk) begin
    if (rd_valid) begin
      read_half_reg <= rd_half;
    end
    if (read_pending_reg) begin
      a_scale_reg <= a_rdata[read_half_reg];
      b_scale_reg <= b_rdata[read_half_reg];
    end
  end

  // formats without block scales, and lanes outside the tile, see 1.0
  reg [WIDTH-1:0] a_group_scale;
  reg [WIDTH-1:0] b_group_scale;

  always @* begin : a_group_scale_logic
    integer lane;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      a_group_scale[SCALE_W*lane+:SCALE_W] = (gc_mx && (lane < gc_mv)) ?
          a_scale_reg[SCALE_W*lane+:SCALE_W] : UNIT;
      b_group_scale[SCALE_W*lane+:SCALE_W] = (gc_mx && (lane < gc_nv)) ?
          b_scale_reg[SCALE_W*lane+:SCALE_W] : UNIT;
    end
  end

  // group control at t0, column scales streamed one per cycle from t0
  reg [WIDTH-1:0] b_stream_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      grp_valid <= 1'b0;
    end else begin
      grp_valid <= gc_valid;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      grp_job      <= {`BMX_JOB_W{1'b0}};
      grp_slot     <= {`BMX_SLOT_W{1'b0}};
      grp_first    <= 1'b0;
      grp_last     <= 1'b0;
      grp_fmt      <= {`BMX_GRP_FMT_W{1'b0}};
      grp_ascale   <= {LANES{UNIT}};
      b_stream_reg <= {LANES{UNIT}};
    end else if (gc_valid) begin
      grp_job      <= gc_job;
      grp_slot     <= gc_slot;
      grp_first    <= gc_first;
      grp_last     <= gc_last;
      grp_fmt      <= gc_fmt;
      grp_ascale   <= a_group_scale;
      b_stream_reg <= b_group_scale;
    end else begin
      b_stream_reg <= {UNIT, b_stream_reg[WIDTH-1:SCALE_W]};
    end
  end

  assign grp_bscale = b_stream_reg[SCALE_W-1:0];

endmodule
