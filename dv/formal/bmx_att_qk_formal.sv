`include "bmx_att_defs.vh"

module bmx_att_qk_formal (
    input wire clk,
    input wire rst_n,
    input wire flush,

    input wire                       ctx_valid,
    input wire [ `BMX_ATT_CTX_W-1:0] ctx_ctx,
    input wire [     `BMX_JOB_W-1:0] ctx_job,
    input wire [`BMX_ATT_DESC_W-1:0] ctx_desc,
    input wire [      `BMX_JOBS-1:0] poison,

    input wire                      qload_valid,
    input wire [`BMX_ATT_CTX_W-1:0] qload_ctx,

    input wire                       kblk_valid,
    input wire [ `BMX_ATT_CTX_W-1:0] kblk_ctx,
    input wire [`BMX_ATT_SLOT_W-1:0] kblk_slot,
    input wire [ `BMX_ATT_POS_W-1:0] kblk_pos0,
    input wire                       kblk_last,

    input wire credit_return
);

  localparam SLOTS = `BMX_ATT_SLOTS;
  localparam SLOT_W = `BMX_ATT_SLOT_W;
  localparam HELD = 4;

  wire                         kblk_ready;
  wire                         kfree_valid;
  wire                         krd_valid;
  wire [           SLOT_W-1:0] krd_slot;
  wire [ `BMX_ATT_BLOCK_W-1:0] krd_pos;
  wire [`BMX_ATT_SLICES_W-1:0] krd_chunk;
  wire [   `BMX_ATT_CTX_W-1:0] rd_ctx;
  wire                         rd_pass;
  wire                         rd_first;
  wire                         rd_last;
  wire [   `BMX_ATT_LANES-1:0] rd_lanes;
  wire                         meta_valid;
  wire [       `BMX_JOB_W-1:0] meta_job;
  wire [   `BMX_ATT_CTX_W-1:0] meta_ctx;
  wire                         meta_pass;
  wire [ `BMX_ATT_BLOCK_W-1:0] meta_pos;
  wire                         meta_job_last;
  wire [   `BMX_ATT_LANES-1:0] meta_visible;
  wire                         busy;

  bmx_att_qk_issue dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .ctx_valid    (ctx_valid),
      .ctx_ctx      (ctx_ctx),
      .ctx_job      (ctx_job),
      .ctx_desc     (ctx_desc),
      .poison       (poison),
      .qload_valid  (qload_valid),
      .qload_ctx    (qload_ctx),
      .kblk_valid   (kblk_valid),
      .kblk_ready   (kblk_ready),
      .kblk_ctx     (kblk_ctx),
      .kblk_slot    (kblk_slot),
      .kblk_pos0    (kblk_pos0),
      .kblk_last    (kblk_last),
      .kfree_valid  (kfree_valid),
      .krd_valid    (krd_valid),
      .krd_slot     (krd_slot),
      .krd_pos      (krd_pos),
      .krd_chunk    (krd_chunk),
      .rd_ctx       (rd_ctx),
      .rd_pass      (rd_pass),
      .rd_first     (rd_first),
      .rd_last      (rd_last),
      .rd_lanes     (rd_lanes),
      .credit_return(credit_return),
      .meta_valid   (meta_valid),
      .meta_job     (meta_job),
      .meta_ctx     (meta_ctx),
      .meta_pass    (meta_pass),
      .meta_pos     (meta_pos),
      .meta_job_last(meta_job_last),
      .meta_visible (meta_visible),
      .busy         (busy)
  );

  // reset in the first cycle
  `include "bmx_formal_reset.vh"

  wire kblk_take = kblk_valid && kblk_ready;

  // blocks taken and not yet freed, oldest first
  reg [2:0] held_reg;
  reg [SLOT_W-1:0] held_slot_reg[0:HELD-1];
  reg [SLOTS-1:0] slot_held_reg;
  reg [3:0] credits_reg;

  integer i;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      held_reg <= 3'd0;
      slot_held_reg <= {SLOTS{1'b0}};
      credits_reg <= 4'd0;
    end else begin
      held_reg <= held_reg + {2'd0, kblk_take} - {2'd0, kfree_valid};
      credits_reg <= credits_reg + {3'd0, krd_valid && rd_last} - {3'd0, credit_return};
      if (kfree_valid) begin
        for (i = 0; i < HELD - 1; i = i + 1) begin
          held_slot_reg[i] <= held_slot_reg[i+1];
        end
        slot_held_reg[held_slot_reg[0]] <= 1'b0;
      end
      if (kblk_take) begin
        held_slot_reg[held_reg[1:0]-{1'b0, kfree_valid}] <= kblk_slot;
        slot_held_reg[kblk_slot] <= 1'b1;
      end
    end
  end

  // The walker announces only a slot that no earlier block still holds, a job's blocks
  // come after its ctx_valid, and a credit comes back only for a position issued.
  always @(*) begin
    if (rst_n) begin
      assume (!kblk_valid || !slot_held_reg[kblk_slot]);
      assume (!kblk_valid || !(ctx_valid && ctx_ctx == kblk_ctx));
      assume (!credit_return || credits_reg != 4'd0);
      assume (!ctx_valid || ctx_desc[`BMX_ATT_DESC_D] <= `BMX_ATT_D_256);
    end
  end

  always @(posedge clk) begin
    if (rst_n && !init_reg) begin
      // a slot is freed once for each block taken, oldest first
      a_kfree_owed : assert (!kfree_valid || held_reg != 3'd0);
      a_held_bound : assert (held_reg <= 3'd3);
      // the key ring is read only at the oldest block that is not yet freed, and the
      // request that ends its last pass comes with its kfree_valid at the latest
      a_krd_held : assert (!krd_valid || (held_reg != 3'd0 && krd_slot == held_slot_reg[0]));
      a_credit_bound : assert (credits_reg <= 4'd8);
    end
  end

endmodule
