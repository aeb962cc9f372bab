`include "bmx_defs.vh"

module bmx_spad (
    input wire clk,
    input wire rst_n,

    // job context
    input wire                   ctx_valid,
    input wire [ `BMX_JOB_W-1:0] ctx_job,
    /* verilator lint_off UNUSEDSIGNAL */
    // only the input format and the transpose flags matter here
    input wire [`BMX_DESC_W-1:0] ctx_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [  `BMX_JOBS-1:0] poison,
    input wire                   flush,

    // read data
    input wire                        rw_valid,
    input wire [     `BMX_DEST_W-1:0] rw_dest,
    input wire [`BMX_DEST_ADDR_W-1:0] rw_addr,
    input wire [     `BMX_DATA_W-1:0] rw_data,

    // compute commands
    input  wire                     cmp_valid,
    output wire                     cmp_ready,
    input  wire [   `BMX_JOB_W-1:0] cmp_job,
    input  wire                     cmp_half,
    input  wire [  `BMX_TILE_W-1:0] cmp_ti,
    input  wire [  `BMX_TILE_W-1:0] cmp_tj,
    input  wire [`BMX_GROUPS_W-1:0] cmp_groups,
    input  wire [ `BMX_VALID_W-1:0] cmp_kv_last,
    input  wire [ `BMX_VALID_W-1:0] cmp_mv,
    input  wire [ `BMX_VALID_W-1:0] cmp_nv,
    input  wire [  `BMX_SLOT_W-1:0] cmp_slot,
    input  wire                     cmp_first,
    input  wire                     cmp_last,
    input  wire                     cmp_release,
    input  wire [ `BMX_PITCH_W-1:0] cmp_a_pitch,
    input  wire [ `BMX_PITCH_W-1:0] cmp_b_pitch,
    input  wire [ `BMX_BANK_AW-1:0] cmp_b_base,
    output wire                     half_free,
    output wire                     half_free_id,

    // array streams
    output wire [`BMX_ROWS*8-1:0] arr_a_code,
    output wire [`BMX_COLS*8-1:0] arr_b_code,
    output wire [`BMX_ROWS*2-1:0] arr_a_fmt,
    output wire [  `BMX_ROWS-1:0] arr_a_last,

    // group control
    output wire                      grp_valid,
    output wire [    `BMX_JOB_W-1:0] grp_job,
    output wire [   `BMX_SLOT_W-1:0] grp_slot,
    output wire                      grp_first,
    output wire                      grp_last,
    output wire [`BMX_GRP_FMT_W-1:0] grp_fmt,
    output wire [   `BMX_ROWS*8-1:0] grp_ascale,
    output wire [  `BMX_SCALE_W-1:0] grp_bscale,

    output wire spad_idle
);

  localparam BANKS = `BMX_SPAD_BANKS;
  localparam BANK_SEL_W = `BMX_HALF_BANK_W + 1;
  localparam AW = `BMX_BANK_AW;
  localparam WIDTH = `BMX_DATA_W;
  localparam LANES = `BMX_ROWS;
  localparam FMT_W = `BMX_GRP_FMT_W;
  localparam DEST_AW = `BMX_DEST_ADDR_W;
  localparam [`BMX_STEP_W-1:0] FIRST_STEP = 0;
  localparam [`BMX_STEP_W-1:0] LAST_STEP = {`BMX_STEP_W{1'b1}};

  // write stage
  reg wr_bank_reg;
  reg wr_scale_a_reg;
  reg wr_scale_b_reg;
  reg [DEST_AW-1:0] wr_addr_reg;
  reg [WIDTH-1:0] wr_data_reg;

  wire rw_spad = rw_valid && ((rw_dest == `BMX_DEST_SPAD_A) || (rw_dest == `BMX_DEST_SPAD_B));
  wire rw_scale_a = rw_valid && (rw_dest == `BMX_DEST_SCALE_A);
  wire rw_scale_b = rw_valid && (rw_dest == `BMX_DEST_SCALE_B);

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      wr_bank_reg    <= 1'b0;
      wr_scale_a_reg <= 1'b0;
      wr_scale_b_reg <= 1'b0;
    end else begin
      wr_bank_reg    <= rw_spad;
      wr_scale_a_reg <= rw_scale_a;
      wr_scale_b_reg <= rw_scale_b;
    end
  end

  always @(posedge clk) begin
    if (rw_spad || rw_scale_a || rw_scale_b) begin
      wr_addr_reg <= rw_addr;
      wr_data_reg <= rw_data;
    end
  end

  wire [       BANK_SEL_W-1:0] wr_bank = wr_addr_reg[DEST_AW-1:AW];
  wire [               AW-1:0] wr_word = wr_addr_reg[AW-1:0];

  // feeder
  wire                         rd_valid;
  wire                         rd_half;
  wire [ `BMX_HALF_BANK_W-1:0] rd_bank;
  wire [               AW-1:0] rd_a_addr;
  wire [               AW-1:0] rd_b_addr;
  wire                         sc_valid;
  wire [`BMX_SCALE_WORD_W-1:0] sc_a_word;
  wire [`BMX_SCALE_WORD_W-1:0] sc_b_word;
  wire                         sk_valid;
  wire [      `BMX_STEP_W-1:0] sk_step;
  wire                         sk_mx;
  wire [   `BMX_GRP_FMT_W-1:0] sk_fmt;
  wire                         sk_a_lane_major;
  wire                         sk_b_lane_major;
  wire                         sk_a_nibble;
  wire                         sk_b_nibble;
  wire [            LANES-1:0] sk_a_mask;
  wire [            LANES-1:0] sk_b_mask;
  wire [       `BMX_JOB_W-1:0] sk_job;
  wire [      `BMX_SLOT_W-1:0] sk_slot;
  wire                         sk_first;
  wire                         sk_last;
  wire [     `BMX_VALID_W-1:0] sk_mv;
  wire [     `BMX_VALID_W-1:0] sk_nv;
  wire                         feeder_idle;

  bmx_spad_feeder u_feeder (
      .clk            (clk),
      .rst_n          (rst_n),
      .ctx_valid      (ctx_valid),
      .ctx_job        (ctx_job),
      .ctx_fmt        (ctx_desc[FMT_W-1:0]),
      .ctx_trans_a    (ctx_desc[`BMX_CTL_TRANS_A]),
      .ctx_trans_b    (ctx_desc[`BMX_CTL_TRANS_B]),
      .poison         (poison),
      .flush          (flush),
      .cmp_valid      (cmp_valid),
      .cmp_ready      (cmp_ready),
      .cmp_job        (cmp_job),
      .cmp_half       (cmp_half),
      .cmp_ti         (cmp_ti),
      .cmp_tj         (cmp_tj),
      .cmp_groups     (cmp_groups),
      .cmp_kv_last    (cmp_kv_last),
      .cmp_mv         (cmp_mv),
      .cmp_nv         (cmp_nv),
      .cmp_slot       (cmp_slot),
      .cmp_first      (cmp_first),
      .cmp_last       (cmp_last),
      .cmp_release    (cmp_release),
      .cmp_a_pitch    (cmp_a_pitch),
      .cmp_b_pitch    (cmp_b_pitch),
      .cmp_b_base     (cmp_b_base),
      .rd_valid       (rd_valid),
      .rd_half        (rd_half),
      .rd_bank        (rd_bank),
      .rd_a_addr      (rd_a_addr),
      .rd_b_addr      (rd_b_addr),
      .sc_valid       (sc_valid),
      .sc_a_word      (sc_a_word),
      .sc_b_word      (sc_b_word),
      .sk_valid       (sk_valid),
      .sk_step        (sk_step),
      .sk_mx          (sk_mx),
      .sk_fmt         (sk_fmt),
      .sk_a_lane_major(sk_a_lane_major),
      .sk_b_lane_major(sk_b_lane_major),
      .sk_a_nibble    (sk_a_nibble),
      .sk_b_nibble    (sk_b_nibble),
      .sk_a_mask      (sk_a_mask),
      .sk_b_mask      (sk_b_mask),
      .sk_job         (sk_job),
      .sk_slot        (sk_slot),
      .sk_first       (sk_first),
      .sk_last        (sk_last),
      .sk_mv          (sk_mv),
      .sk_nv          (sk_nv),
      .half_free      (half_free),
      .half_free_id   (half_free_id),
      .feeder_idle    (feeder_idle)
  );

  // banks. A reads bank step mod 8 and B four banks on, so the two streams
  // never meet, and writes only reach the half that is not being read.
  localparam [`BMX_HALF_BANK_W-1:0] A_OFFSET = `BMX_A_BANK_OFFSET;
  localparam [`BMX_HALF_BANK_W-1:0] B_OFFSET = `BMX_B_BANK_OFFSET;

  wire [BANK_SEL_W-1:0] rd_a_bank = {rd_half, rd_bank + A_OFFSET};
  wire [BANK_SEL_W-1:0] rd_b_bank = {rd_half, rd_bank + B_OFFSET};
  wire [     BANKS-1:0] bank_write;
  wire [     BANKS-1:0] bank_read_a;
  wire [     BANKS-1:0] bank_read_b;
  wire [     WIDTH-1:0] bank_rdata                                [0:BANKS-1];

  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      assign bank_write[bank]  = wr_bank_reg && (wr_bank == bank);
      assign bank_read_a[bank] = rd_valid && (rd_a_bank == bank);
      assign bank_read_b[bank] = rd_valid && (rd_b_bank == bank);

      bmx_ram_sp #(
          .WORDS (`BMX_BANK_WORDS),
          .WIDTH (WIDTH),
          .ADDR_W(AW)
      ) u_ram (
          .clk  (clk),
          .en   (bank_write[bank] || bank_read_a[bank] || bank_read_b[bank]),
          .we   (bank_write[bank]),
          .addr (bank_write[bank] ? wr_word : (bank_read_a[bank] ? rd_a_addr : rd_b_addr)),
          .wdata(wr_data_reg),
          .rdata(bank_rdata[bank])
      );
    end
  endgenerate

  // read data select
  reg                  read_pending_reg;
  reg [BANK_SEL_W-1:0] read_a_bank_reg;
  reg [BANK_SEL_W-1:0] read_b_bank_reg;
  reg [     WIDTH-1:0] a_word_reg;
  reg [     WIDTH-1:0] b_word_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      read_pending_reg <= 1'b0;
    end else begin
      read_pending_reg <= rd_valid;
    end
  end

  always @(posedge clk) begin
    if (rd_valid) begin
      read_a_bank_reg <= rd_a_bank;
      read_b_bank_reg <= rd_b_bank;
    end
    if (read_pending_reg) begin
      a_word_reg <= bank_rdata[read_a_bank_reg];
      b_word_reg <= bank_rdata[read_b_bank_reg];
    end
  end

  // unpack and mask
  wire [WIDTH-1:0] a_codes;
  wire [WIDTH-1:0] b_codes;

  bmx_spad_unpack u_a_unpack (
      .word       (a_word_reg),
      .mx         (sk_mx),
      .nibble_half(sk_a_nibble),
      .mask       (sk_a_mask),
      .codes      (a_codes)
  );

  bmx_spad_unpack u_b_unpack (
      .word       (b_word_reg),
      .mx         (sk_mx),
      .nibble_half(sk_b_nibble),
      .mask       (sk_b_mask),
      .codes      (b_codes)
  );

  // lane windows, format and last K step, delayed one cycle per lane
  reg [      LANES-1:0] lane_active_reg;
  reg [      LANES-1:0] lane_last_reg;
  reg [LANES*FMT_W-1:0] lane_fmt_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      lane_active_reg <= {LANES{1'b0}};
      lane_last_reg   <= {LANES{1'b0}};
      lane_fmt_reg    <= {(LANES * FMT_W) {1'b0}};
    end else begin
      lane_active_reg <= {lane_active_reg[LANES-2:0], sk_valid};
      lane_last_reg   <= {lane_last_reg[LANES-2:0], sk_valid && (sk_step == LAST_STEP)};
      lane_fmt_reg    <= {lane_fmt_reg[(LANES-1)*FMT_W-1:0], sk_valid ? sk_fmt : {FMT_W{1'b0}}};
    end
  end

  assign arr_a_last = lane_last_reg;
  assign arr_a_fmt  = lane_fmt_reg;

  // skew buffers
  bmx_spad_skew u_a_skew (
      .clk          (clk),
      .wr_valid     (sk_valid),
      .wr_lane_major(sk_a_lane_major),
      .wr_step      (sk_step),
      .wr_codes     (a_codes),
      .lane_active  (lane_active_reg),
      .lane_code    (arr_a_code)
  );

  bmx_spad_skew u_b_skew (
      .clk          (clk),
      .wr_valid     (sk_valid),
      .wr_lane_major(sk_b_lane_major),
      .wr_step      (sk_step),
      .wr_codes     (b_codes),
      .lane_active  (lane_active_reg),
      .lane_code    (arr_b_code)
  );

  // scales and group control
  bmx_spad_scale u_scale (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .wr_valid    (wr_scale_a_reg || wr_scale_b_reg),
      .wr_operand_b(wr_scale_b_reg),
      .wr_addr     (wr_addr_reg[`BMX_SCALE_AW-1:0]),
      .wr_data     (wr_data_reg),
      .rd_valid    (sc_valid),
      .rd_half     (rd_half),
      .rd_a_word   (sc_a_word),
      .rd_b_word   (sc_b_word),
      .gc_valid    (sk_valid && (sk_step == FIRST_STEP)),
      .gc_mx       (sk_mx),
      .gc_fmt      (sk_fmt),
      .gc_job      (sk_job),
      .gc_slot     (sk_slot),
      .gc_first    (sk_first),
      .gc_last     (sk_last),
      .gc_mv       (sk_mv),
      .gc_nv       (sk_nv),
      .grp_valid   (grp_valid),
      .grp_job     (grp_job),
      .grp_slot    (grp_slot),
      .grp_first   (grp_first),
      .grp_last    (grp_last),
      .grp_fmt     (grp_fmt),
      .grp_ascale  (grp_ascale),
      .grp_bscale  (grp_bscale)
  );

  assign spad_idle = feeder_idle && !read_pending_reg && !(|lane_active_reg) && !wr_bank_reg &&
      !wr_scale_a_reg && !wr_scale_b_reg;

endmodule
