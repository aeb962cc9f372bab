`include "bmx_defs.vh"

module bmx_seq_shape (
    input wire clk,
    input wire rst_n,

    // job in
    input wire                  in_valid,
    input wire [`BMX_JOB_W-1:0] in_job,
    input wire [`BMX_DIM_W-1:0] in_m,
    input wire [`BMX_DIM_W-1:0] in_n,
    input wire                  in_mx,
    input wire                  in_trans_a,
    input wire                  in_trans_b,

    // block shape out
    output wire                    out_valid,
    output wire [  `BMX_JOB_W-1:0] out_job,
    output wire [`BMX_TILES_W-1:0] out_mt,
    output wire [`BMX_TILES_W-1:0] out_nt,
    output wire [`BMX_BLOCK_W-1:0] out_bm,
    output wire [`BMX_BLOCK_W-1:0] out_bn,
    output wire [   `BMX_KP_W-1:0] out_kp,
    output wire [`BMX_BANK_AW-1:0] out_a_words,

    output wire busy
);

  localparam DIM_W = `BMX_DIM_W;
  localparam EDGE_W = `BMX_ROW_W;
  localparam TILES_W = `BMX_TILES_W;
  localparam SHAPE_W = `BMX_BLOCK_W;
  localparam SHORT_W = 2;
  localparam FORMAT_W = 3;
  localparam FORMAT_MX = 2;
  localparam FORMAT_TRANS_A = 1;
  localparam FORMAT_TRANS_B = 0;
  localparam [SHAPE_W-1:0] EDGE_TILES = 4;
  localparam [SHAPE_W-1:0] BLOCK_TILES = `BMX_SLOTS;
  localparam [SHAPE_W-1:0] BLOCK_TILES_HALF = `BMX_SLOTS / 2;
  localparam [SHAPE_W-1:0] BLOCK_TILES_THIRD = `BMX_SLOTS / 3;

  // floor(16 / x) for x of 1 to 3
  function [SHAPE_W-1:0] sixteen_over;
    input [SHORT_W-1:0] x;
    begin
      case (x)
        1: sixteen_over = BLOCK_TILES;
        2: sixteen_over = BLOCK_TILES_HALF;
        default: sixteen_over = BLOCK_TILES_THIRD;
      endcase
    end
  endfunction

  // tiles, ceil(x / 32)
  function [TILES_W-1:0] tiles_of;
    input [DIM_W-1:0] x;
    begin
      tiles_of = {1'b0, x[DIM_W-1:EDGE_W]} + {{(TILES_W - 1) {1'b0}}, |x[EDGE_W-1:0]};
    end
  endfunction

  function [SHAPE_W-1:0] clamp_tiles;
    input [TILES_W-1:0] tiles;
    input [SHAPE_W-1:0] limit;
    begin
      clamp_tiles = (tiles < {{(TILES_W - SHAPE_W) {1'b0}}, limit}) ? tiles[SHAPE_W-1:0] : limit;
    end
  endfunction

  // stage 1: tile counts and block shape
  reg s1_valid_reg;
  reg [`BMX_JOB_W-1:0] s1_job_reg;
  reg [TILES_W-1:0] s1_mt_reg;
  reg [TILES_W-1:0] s1_nt_reg;
  reg [FORMAT_W-1:0] s1_format_reg;
  reg [SHAPE_W-1:0] s1_bm_reg;
  reg [SHAPE_W-1:0] s1_bn_reg;

  // stage 2: panel depth
  reg s2_valid_reg;
  reg [`BMX_JOB_W-1:0] s2_job_reg;
  reg [TILES_W-1:0] s2_mt_reg;
  reg [TILES_W-1:0] s2_nt_reg;
  reg [SHAPE_W-1:0] s2_bm_reg;
  reg [SHAPE_W-1:0] s2_bn_reg;
  reg [`BMX_KP_W-1:0] s2_kp_reg;
  reg [`BMX_BANK_AW-1:0] s2_a_words_reg;

  // the rule widens bn when bm is short and then bm when bn is short; since
  // floor(16/x) is at least 4, bn ends below 4 exactly when Nt does, so both
  // widenings are taken side by side from Mt and Nt
  wire [TILES_W-1:0] in_mt = tiles_of(in_m);
  wire [TILES_W-1:0] in_nt = tiles_of(in_n);
  wire in_m_short = (in_mt < {{(TILES_W - SHAPE_W) {1'b0}}, EDGE_TILES});
  wire in_n_short = (in_nt < {{(TILES_W - SHAPE_W) {1'b0}}, EDGE_TILES});
  wire [SHAPE_W-1:0] in_bm = clamp_tiles(
      in_mt, in_n_short ? sixteen_over(in_nt[SHORT_W-1:0]) : EDGE_TILES
  );
  wire [SHAPE_W-1:0] in_bn = clamp_tiles(
      in_nt, in_m_short ? sixteen_over(in_mt[SHORT_W-1:0]) : EDGE_TILES
  );

  wire [`BMX_KP_W-1:0] table_kp;
  wire [`BMX_BANK_AW-1:0] table_a_words;

  bmx_kp_table u_kp_table (
      .bm     (s1_bm_reg),
      .bn     (s1_bn_reg),
      .mx     (s1_format_reg[FORMAT_MX]),
      .trans_a(s1_format_reg[FORMAT_TRANS_A]),
      .trans_b(s1_format_reg[FORMAT_TRANS_B]),
      .kp     (table_kp),
      .a_words(table_a_words)
  );

  // valid chain
  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
      s2_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= in_valid;
      s2_valid_reg <= s1_valid_reg;
    end
  end

  // data
  always @(posedge clk) begin
    s1_job_reg     <= in_job;
    s1_mt_reg      <= in_mt;
    s1_nt_reg      <= in_nt;
    s1_format_reg  <= {in_mx, in_trans_a, in_trans_b};
    s1_bm_reg      <= in_bm;
    s1_bn_reg      <= in_bn;

    s2_job_reg     <= s1_job_reg;
    s2_mt_reg      <= s1_mt_reg;
    s2_nt_reg      <= s1_nt_reg;
    s2_bm_reg      <= s1_bm_reg;
    s2_bn_reg      <= s1_bn_reg;
    s2_kp_reg      <= table_kp;
    s2_a_words_reg <= table_a_words;
  end

  assign out_valid   = s2_valid_reg;
  assign out_job     = s2_job_reg;
  assign out_mt      = s2_mt_reg;
  assign out_nt      = s2_nt_reg;
  assign out_bm      = s2_bm_reg;
  assign out_bn      = s2_bn_reg;
  assign out_kp      = s2_kp_reg;
  assign out_a_words = s2_a_words_reg;
  assign busy        = s1_valid_reg | s2_valid_reg;

endmodule
