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
    input  wire [                1:0] ld_kind,
    input  wire                       ld_half,
    input  wire [`BMX_TILE_IDX_W-1:0] ld_tm0,
    input  wire [`BMX_TILE_IDX_W-1:0] ld_tn0,
    input  wire [                4:0] ld_bm,
    input  wire [                4:0] ld_bn,
    input  wire [     `BMX_DIM_W-1:0] ld_k0,
    input  wire [                8:0] ld_kv,
    input  wire [                4:0] ld_pitch,
    input  wire [   `BMX_BANK_AW-1:0] ld_base,
    output wire                       ld_issued,
    output wire                       ld_issued_half,
    output wire [                1:0] ld_issued_kind,
    output wire [               10:0] ld_issued_count,

    input  wire                       st_valid,
    output wire                       st_ready,
    input  wire [     `BMX_JOB_W-1:0] st_job,
    input  wire [`BMX_TILE_IDX_W-1:0] st_tm,
    input  wire [`BMX_TILE_IDX_W-1:0] st_tn0,
    input  wire [                4:0] st_bn,
    /* verilator lint_off UNUSEDSIGNAL */
    // the segment walker finds its pointers from the tile indices alone
    input  wire                       st_first,
    /* verilator lint_on UNUSEDSIGNAL */

    output wire                        rq_valid,
    input  wire                        rq_ready,
    output wire [     `BMX_ADDR_W-1:0] rq_addr,
    output wire [                12:0] rq_bytes,
    output wire [      `BMX_JOB_W-1:0] rq_job,
    output wire [     `BMX_DEST_W-1:0] rq_dest,
    output wire [`BMX_DEST_ADDR_W-1:0] rq_dest_addr,
    output wire [                 4:0] rq_pitch,
    output wire [                 2:0] rq_wrap_bank,

    output wire                   seg_valid,
    input  wire                   seg_ready,
    output wire [ `BMX_JOB_W-1:0] seg_job,
    output wire [`BMX_ADDR_W-1:0] seg_addr,
    output wire [           12:0] seg_bytes,
    output wire [            4:0] seg_row,
    output wire                   seg_last,

    output wire agen_idle
);

  wire load_idle;
  wire store_idle;

  bmx_agen_load u_load (
      .clk            (clk),
      .rst_n          (rst_n),
      .ctx_valid      (ctx_valid),
      .ctx_job        (ctx_job),
      .ctx_desc       (ctx_desc),
      .poison         (poison),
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
      .rq_valid       (rq_valid),
      .rq_ready       (rq_ready),
      .rq_addr        (rq_addr),
      .rq_bytes       (rq_bytes),
      .rq_job         (rq_job),
      .rq_dest        (rq_dest),
      .rq_dest_addr   (rq_dest_addr),
      .rq_pitch       (rq_pitch),
      .rq_wrap_bank   (rq_wrap_bank),
      .load_idle      (load_idle)
  );

  bmx_agen_store u_store (
      .clk       (clk),
      .rst_n     (rst_n),
      .ctx_valid (ctx_valid),
      .ctx_job   (ctx_job),
      .ctx_desc  (ctx_desc),
      .poison    (poison),
      .flush     (flush),
      .st_valid  (st_valid),
      .st_ready  (st_ready),
      .st_job    (st_job),
      .st_tm     (st_tm),
      .st_tn0    (st_tn0),
      .st_bn     (st_bn),
      .seg_valid (seg_valid),
      .seg_ready (seg_ready),
      .seg_job   (seg_job),
      .seg_addr  (seg_addr),
      .seg_bytes (seg_bytes),
      .seg_row   (seg_row),
      .seg_last  (seg_last),
      .store_idle(store_idle)
  );

  assign agen_idle = load_idle && store_idle;

endmodule
