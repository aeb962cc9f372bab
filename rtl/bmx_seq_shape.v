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

  localparam TILES_W = 12;
  localparam SHAPE_W = 5;
  localparam [SHAPE_W-1:0] EDGE_TILES = 5'd4;

  // floor(16 / x) for x of 1 to 3
  function [SHAPE_W-1:0] sixteen_over;
    input [1:0] x;
    begin
      case (x)
        2'd1: sixteen_over = 5'd16;
        2'd2: sixteen_over = 5'd8;
        default: sixteen_over = 5'd5;
      endcase
    end
  endfunction

  // tiles, ceil(x / 32)
  function [TILES_W-1:0] tiles_of;
    input [`BMX_DIM_W-1:0] x;
    begin
      tiles_of = {1'b0, x[15:5]} + {11'd0, |x[4:0]};
    end
  endfunction

  function [SHAPE_W-1:0] clamp_tiles;
    input [TILES_W-1:0] tiles;
    input [SHAPE_W-1:0] limit;
    begin
      clamp_tiles = (tiles < {7'd0, limit}) ? tiles[SHAPE_W-1:0] : limit;
    end
  endfunction

  // stage 1: tile counts
  reg s1_valid_reg;
  reg [`BMX_JOB_W-1:0] s1_job_reg;
  reg [TILES_W-1:0] s1_mt_reg;
  reg [TILES_W-1:0] s1_nt_reg;
  reg [2:0] s1_format_reg;

  // stage 2: block shape
  reg s2_valid_reg;
  reg [`BMX_JOB_W-1:0] s2_job_reg;
  reg [TILES_W-1:0] s2_mt_reg;
  reg [TILES_W-1:0] s2_nt_reg;
  reg [2:0] s2_format_reg;
  reg [SHAPE_W-1:0] s2_bm_reg;
  reg [SHAPE_W-1:0] s2_bn_reg;

  // stage 3: panel depth
  reg s3_valid_reg;
  reg [`BMX_JOB_W-1:0] s3_job_reg;
  reg [TILES_W-1:0] s3_mt_reg;
  reg [TILES_W-1:0] s3_nt_reg;
  reg [SHAPE_W-1:0] s3_bm_reg;
  reg [SHAPE_W-1:0] s3_bn_reg;
  reg [8:0] s3_kp_reg;
  reg [7:0] s3_a_words_reg;

  // the rule widens bn when bm is short and then bm when bn is short; since
  // floor(16/x) is at least 4, bn ends below 4 exactly when Nt does, so both
  // widenings are taken side by side from Mt and Nt
  wire s1_m_short = (s1_mt_reg < {7'd0, EDGE_TILES});
  wire s1_n_short = (s1_nt_reg < {7'd0, EDGE_TILES});
  wire [SHAPE_W-1:0] s2_bm_next = clamp_tiles(
      s1_mt_reg, s1_n_short ? sixteen_over(s1_nt_reg[1:0]) : EDGE_TILES
  );
  wire [SHAPE_W-1:0] s2_bn_next = clamp_tiles(
      s1_nt_reg, s1_m_short ? sixteen_over(s1_mt_reg[1:0]) : EDGE_TILES
  );

  wire [8:0] table_kp;
  wire [7:0] table_a_words;

  bmx_kp_table u_kp_table (
      .bm     (s2_bm_reg),
      .bn     (s2_bn_reg),
      .mx     (s2_format_reg[2]),
      .trans_a(s2_format_reg[1]),
      .trans_b(s2_format_reg[0]),
      .kp     (table_kp),
      .a_words(table_a_words)
  );

  // valid chain
  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
      s2_valid_reg <= 1'b0;
      s3_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= in_valid;
      s2_valid_reg <= s1_valid_reg;
      s3_valid_reg <= s2_valid_reg;
    end
  end

  // data
  always @(posedge clk) begin
    s1_job_reg     <= in_job;
    s1_mt_reg      <= tiles_of(in_m);
    s1_nt_reg      <= tiles_of(in_n);
    s1_format_reg  <= {in_mx, in_trans_a, in_trans_b};

    s2_job_reg     <= s1_job_reg;
    s2_mt_reg      <= s1_mt_reg;
    s2_nt_reg      <= s1_nt_reg;
    s2_format_reg  <= s1_format_reg;
    s2_bm_reg      <= s2_bm_next;
    s2_bn_reg      <= s2_bn_next;

    s3_job_reg     <= s2_job_reg;
    s3_mt_reg      <= s2_mt_reg;
    s3_nt_reg      <= s2_nt_reg;
    s3_bm_reg      <= s2_bm_reg;
    s3_bn_reg      <= s2_bn_reg;
    s3_kp_reg      <= table_kp;
    s3_a_words_reg <= table_a_words;
  end

  assign out_valid   = s3_valid_reg;
  assign out_job     = s3_job_reg;
  assign out_mt      = s3_mt_reg;
  assign out_nt      = s3_nt_reg;
  assign out_bm      = s3_bm_reg;
  assign out_bn      = s3_bn_reg;
  assign out_kp      = s3_kp_reg;
  assign out_a_words = s3_a_words_reg;
  assign busy        = s1_valid_reg | s2_valid_reg | s3_valid_reg;

endmodule
