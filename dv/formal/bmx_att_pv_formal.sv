`include "bmx_att_defs.vh"

module bmx_att_pv_formal (
    input wire clk,
    input wire rst_n,
    input wire flush,

    input wire                       ctx_valid,
    input wire [ `BMX_ATT_CTX_W-1:0] ctx_ctx,
    input wire [     `BMX_JOB_W-1:0] ctx_job,
    input wire [`BMX_ATT_DESC_W-1:0] ctx_desc,

    input wire                       vblk_valid,
    input wire [ `BMX_ATT_CTX_W-1:0] vblk_ctx,
    input wire [`BMX_ATT_SLOT_W-1:0] vblk_slot,
    input wire [ `BMX_ATT_POS_W-1:0] vblk_pos0,
    input wire                       vblk_last,

    input wire [                    `BMX_DATA_W-1:0] vrd_sig,
    input wire [  `BMX_ATT_SLICE*`BMX_ATT_EXP_W-1:0] vrd_exp,
    input wire [`BMX_ATT_SLICE*`BMX_ATT_CLASS_W-1:0] vrd_class,

    input wire                                                  p_valid,
    input wire [                            `BMX_ATT_CTX_W-1:0] p_ctx,
    input wire                                                  p_pass,
    input wire [`BMX_ATT_LANES*`BMX_ATT_BLOCK*`BMX_ATT_P_W-1:0] p_value,
    input wire [               `BMX_ATT_LANES*`BMX_ATT_P_W-1:0] p_corr,
    input wire [                            `BMX_ATT_LANES-1:0] p_active,
    input wire [                            `BMX_ATT_LANES-1:0] p_first,
    input wire [             `BMX_ATT_LANES*`BMX_ATT_BLOCK-1:0] p_visible,
    input wire [             `BMX_ATT_LANES*`BMX_ATT_BLOCK-1:0] p_zero,
    input wire                                                  p_job_last,

    input wire                       accdone_ready,
    input wire                       acc_rd_valid,
    input wire [ `BMX_ATT_CTX_W-1:0] acc_rd_ctx,
    input wire [`BMX_ATT_ACC_AW-1:0] acc_rd_addr,
    input wire                       acc_rd_pair
);

  localparam SLOTS = `BMX_ATT_SLOTS;
  localparam SLOT_W = `BMX_ATT_SLOT_W;
  localparam HELD = 4;

  wire                         vblk_ready;
  wire                         vfree_valid;
  wire                         vrd_valid;
  wire [           SLOT_W-1:0] vrd_slot;
  wire [ `BMX_ATT_BLOCK_W-1:0] vrd_pos;
  wire [`BMX_ATT_SLICES_W-1:0] vrd_chunk;
  wire                         p_ready;
  wire                         accdone_valid;
  wire [   `BMX_ATT_CTX_W-1:0] accdone_ctx;
  wire [    2*`BMX_DATA_W-1:0] acc_rd_data;
  wire                         pv_idle;

  bmx_att_pv dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .ctx_valid    (ctx_valid),
      .ctx_ctx      (ctx_ctx),
      .ctx_job      (ctx_job),
      .ctx_desc     (ctx_desc),
      .poison       ({`BMX_JOBS{1'b0}}),
      .flush        (flush),
      .vblk_valid   (vblk_valid),
      .vblk_ready   (vblk_ready),
      .vblk_ctx     (vblk_ctx),
      .vblk_slot    (vblk_slot),
      .vblk_pos0    (vblk_pos0),
      .vblk_last    (vblk_last),
      .vfree_valid  (vfree_valid),
      .vrd_valid    (vrd_valid),
      .vrd_slot     (vrd_slot),
      .vrd_pos      (vrd_pos),
      .vrd_chunk    (vrd_chunk),
      .vrd_sig      (vrd_sig),
      .vrd_exp      (vrd_exp),
      .vrd_class    (vrd_class),
      .p_valid      (p_valid),
      .p_ready      (p_ready),
      .p_ctx        (p_ctx),
      .p_pass       (p_pass),
      .p_value      (p_value),
      .p_corr       (p_corr),
      .p_active     (p_active),
      .p_first      (p_first),
      .p_visible    (p_visible),
      .p_zero       (p_zero),
      .p_job_last   (p_job_last),
      .accdone_valid(accdone_valid),
      .accdone_ready(accdone_ready),
      .accdone_ctx  (accdone_ctx),
      .acc_rd_valid (acc_rd_valid),
      .acc_rd_ctx   (acc_rd_ctx),
      .acc_rd_addr  (acc_rd_addr),
      .acc_rd_pair  (acc_rd_pair),
      .acc_rd_data  (acc_rd_data),
      .pv_idle      (pv_idle)
  );

  // reset in the first cycle
  `include "bmx_formal_reset.vh"

  wire vblk_take = vblk_valid && vblk_ready;

  // V blocks taken and not yet freed, oldest first, as the walker counts them. No job is
  // poisoned here, because a dropped V block is never freed and waits for the flush.
  reg [2:0] held_reg;
  reg [SLOT_W-1:0] held_slot_reg[0:HELD-1];
  reg [SLOTS-1:0] slot_held_reg;

  integer i;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      held_reg <= 3'd0;
      slot_held_reg <= {SLOTS{1'b0}};
    end else begin
      held_reg <= held_reg + {2'd0, vblk_take} - {2'd0, vfree_valid};
      if (vfree_valid) begin
        for (i = 0; i < HELD - 1; i = i + 1) begin
          held_slot_reg[i] <= held_slot_reg[i+1];
        end
        slot_held_reg[held_slot_reg[0]] <= 1'b0;
      end
      if (vblk_take) begin
        held_slot_reg[held_reg[1:0]-{1'b0, vfree_valid}] <= vblk_slot;
        slot_held_reg[vblk_slot] <= 1'b1;
      end
    end
  end

  // reads of the last two cycles
  reg [1:0] rd_past_valid_reg;
  reg [SLOT_W-1:0] rd_past_slot_reg[0:1];

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_past_valid_reg <= 2'b00;
    end else begin
      rd_past_valid_reg <= {rd_past_valid_reg[0], vrd_valid};
    end
    rd_past_slot_reg[0] <= vrd_slot;
    rd_past_slot_reg[1] <= rd_past_slot_reg[0];
  end

  // the walker announces only a slot that no earlier block holds, after its job's context
  always @(*) begin
    if (rst_n) begin
      assume (!vblk_valid || !slot_held_reg[vblk_slot]);
      assume (!vblk_valid || !(ctx_valid && ctx_ctx == vblk_ctx));
      assume (!ctx_valid || ctx_desc[`BMX_ATT_DESC_D] <= `BMX_ATT_D_256);
    end
  end

  wire [SLOT_W-1:0] free_slot = held_slot_reg[0];
  wire recent_read = (vrd_valid && vrd_slot == free_slot) ||
      (rd_past_valid_reg[0] && rd_past_slot_reg[0] == free_slot) ||
      (rd_past_valid_reg[1] && rd_past_slot_reg[1] == free_slot);

  always @(posedge clk) begin
    if (rst_n && !init_reg) begin
      // a V slot is freed at most once for each block taken, oldest first
      a_vfree_owed : assert (!vfree_valid || held_reg != 3'd0);
      a_held_bound : assert (held_reg <= 3'd3);
      // the value ring is read only at a block taken and not yet freed
      a_vrd_held : assert (!vrd_valid || slot_held_reg[vrd_slot]);
      // a slot is freed only once the data of its last read has come back
      a_vfree_landed : assert (!vfree_valid || !recent_read);
    end
  end

endmodule
