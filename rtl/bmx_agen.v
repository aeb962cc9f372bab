`include "bmx_defs.vh"

module bmx_agen (
    input wire clk,
    input wire rst_n,

    input wire                   ctx_valid,
    input wire [ `BMX_JOB_W-1:0] ctx_job,
    input wire [`BMX_DESC_W-1:0] ctx_desc,
    input wire [  `BMX_JOBS-1:0] poison,
    input wire                   flush,

    input  wire                       ld_valid,
    output wire                       ld_ready,
    input  wire [     `BMX_JOB_W-1:0] ld_job,
    input  wire [    `BMX_KIND_W-1:0] ld_kind,
    input  wire                       ld_half,
    input  wire [`BMX_TILE_IDX_W-1:0] ld_tm0,
    input  wire [`BMX_TILE_IDX_W-1:0] ld_tn0,
    input  wire [   `BMX_BLOCK_W-1:0] ld_bm,
    input  wire [   `BMX_BLOCK_W-1:0] ld_bn,
    input  wire [     `BMX_DIM_W-1:0] ld_k0,
    input  wire [      `BMX_KP_W-1:0] ld_kv,
    input  wire [   `BMX_PITCH_W-1:0] ld_pitch,
    input  wire [   `BMX_BANK_AW-1:0] ld_base,
    output wire                       ld_issued,
    output wire                       ld_issued_half,
    output wire [    `BMX_KIND_W-1:0] ld_issued_kind,
    output wire [   `BMX_ISSUE_W-1:0] ld_issued_count,

    input  wire                       st_valid,
    output wire                       st_ready,
    input  wire [     `BMX_JOB_W-1:0] st_job,
    input  wire [`BMX_TILE_IDX_W-1:0] st_tm,
    input  wire [`BMX_TILE_IDX_W-1:0] st_tn0,
    input  wire [   `BMX_BLOCK_W-1:0] st_bn,
    input  wire                       st_first,

    output wire                        rq_valid,
    input  wire                        rq_ready,
    output wire [     `BMX_ADDR_W-1:0] rq_addr,
    output wire [    `BMX_BYTES_W-1:0] rq_bytes,
    output wire [      `BMX_JOB_W-1:0] rq_job,
    output wire [     `BMX_DEST_W-1:0] rq_dest,
    output wire [`BMX_DEST_ADDR_W-1:0] rq_dest_addr,
    output wire [    `BMX_PITCH_W-1:0] rq_pitch,
    output wire [`BMX_HALF_BANK_W-1:0] rq_wrap_bank,

    output wire                    seg_valid,
    input  wire                    seg_ready,
    output wire [  `BMX_JOB_W-1:0] seg_job,
    output wire [ `BMX_ADDR_W-1:0] seg_addr,
    output wire [`BMX_BYTES_W-1:0] seg_bytes,
    output wire [  `BMX_ROW_W-1:0] seg_row,
    output wire                    seg_last,
    output wire                    seg_vector,

    input wire                        cin_free_valid,
    input wire [`BMX_ROW_BEATS_W-1:0] cin_free_words,
    input wire                        vec_idle,

    output wire agen_idle
);

  wire                        load_idle;
  wire                        store_idle;

  wire                        lq_valid;
  wire                        lq_ready;
  wire [     `BMX_ADDR_W-1:0] lq_addr;
  wire [    `BMX_BYTES_W-1:0] lq_bytes;
  wire [      `BMX_JOB_W-1:0] lq_job;
  wire [     `BMX_DEST_W-1:0] lq_dest;
  wire [`BMX_DEST_ADDR_W-1:0] lq_dest_addr;
  wire [    `BMX_PITCH_W-1:0] lq_pitch;
  wire [`BMX_HALF_BANK_W-1:0] lq_wrap_bank;

  wire                        cq_valid;
  wire                        cq_ready;
  wire [     `BMX_ADDR_W-1:0] cq_addr;
  wire [    `BMX_BYTES_W-1:0] cq_bytes;
  wire [      `BMX_JOB_W-1:0] cq_job;
  wire [     `BMX_DEST_W-1:0] cq_dest;
  wire [`BMX_DEST_ADDR_W-1:0] cq_dest_addr;

  // poison is taken through a register, so that no path runs from it to the request and
  // segment ports. A request of a job poisoned in the cycle before can still be handed to
  // the AXI master, which drops it.
  reg  [       `BMX_JOBS-1:0] poison_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      poison_reg <= {`BMX_JOBS{1'b0}};
    end else begin
      poison_reg <= poison;
    end
  end

  bmx_agen_load u_load (
      .clk            (clk),
      .rst_n          (rst_n),
      .ctx_valid      (ctx_valid),
      .ctx_job        (ctx_job),
      .ctx_desc       (ctx_desc),
      .poison         (poison_reg),
      .flush          (flush),
      .ld_valid       (ld_valid),
      .ld_ready       (ld_ready),
      .ld_job         (ld_job),
      .ld_kind        (ld_kind),
      .ld_half        (ld_half),
      .ld_tm0         (ld_tm0),
      .ld_tn0         (ld_tn0),
      .ld_bm          (ld_bm),
      .ld_bn          (ld_bn),
      .ld_k0          (ld_k0),
      .ld_kv          (ld_kv),
      .ld_pitch       (ld_pitch),
      .ld_base        (ld_base),
      .ld_issued      (ld_issued),
      .ld_issued_half (ld_issued_half),
      .ld_issued_kind (ld_issued_kind),
      .ld_issued_count(ld_issued_count),
      .rq_valid       (lq_valid),
      .rq_ready       (lq_ready),
      .rq_addr        (lq_addr),
      .rq_bytes       (lq_bytes),
      .rq_job         (lq_job),
      .rq_dest        (lq_dest),
      .rq_dest_addr   (lq_dest_addr),
      .rq_pitch       (lq_pitch),
      .rq_wrap_bank   (lq_wrap_bank),
      .load_idle      (load_idle)
  );

  bmx_agen_store u_store (
      .clk           (clk),
      .rst_n         (rst_n),
      .ctx_valid     (ctx_valid),
      .ctx_job       (ctx_job),
      .ctx_desc      (ctx_desc),
      .poison        (poison_reg),
      .flush         (flush),
      .st_valid      (st_valid),
      .st_ready      (st_ready),
      .st_job        (st_job),
      .st_tm         (st_tm),
      .st_tn0        (st_tn0),
      .st_bn         (st_bn),
      .st_first      (st_first),
      .cq_valid      (cq_valid),
      .cq_ready      (cq_ready),
      .cq_addr       (cq_addr),
      .cq_bytes      (cq_bytes),
      .cq_job        (cq_job),
      .cq_dest       (cq_dest),
      .cq_dest_addr  (cq_dest_addr),
      .cin_free_valid(cin_free_valid),
      .cin_free_words(cin_free_words),
      .vec_idle      (vec_idle),
      .seg_valid     (seg_valid),
      .seg_ready     (seg_ready),
      .seg_job       (seg_job),
      .seg_addr      (seg_addr),
      .seg_bytes     (seg_bytes),
      .seg_row       (seg_row),
      .seg_last      (seg_last),
      .seg_vector    (seg_vector),
      .store_idle    (store_idle)
  );

  // c and vector reads go ahead of panel loads, they are few and bounded by the ring credit. A
  // load request that was offered and not taken keeps the port until it is taken, so that
  // the offer holds.
  reg  load_hold_reg;
  wire pick_c = cq_valid && !load_hold_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      load_hold_reg <= 1'b0;
    end else begin
      load_hold_reg <= !pick_c && lq_valid && !rq_ready;
    end
  end

  assign rq_valid     = pick_c || lq_valid;
  assign cq_ready     = rq_ready && pick_c;
  assign lq_ready     = rq_ready && !pick_c;
  assign rq_addr      = pick_c ? cq_addr : lq_addr;
  assign rq_bytes     = pick_c ? cq_bytes : lq_bytes;
  assign rq_job       = pick_c ? cq_job : lq_job;
  assign rq_dest      = pick_c ? cq_dest : lq_dest;
  assign rq_dest_addr = pick_c ? cq_dest_addr : lq_dest_addr;
  assign rq_pitch     = pick_c ? {`BMX_PITCH_W{1'b0}} : lq_pitch;
  assign rq_wrap_bank = pick_c ? {`BMX_HALF_BANK_W{1'b0}} : lq_wrap_bank;

  assign agen_idle    = load_idle && store_idle;

endmodule
