`include "bmx_att_defs.vh"

module bmx_att_kv (
    input wire clk,
    input wire rst_n,

    // job context
    input wire                       ctx_valid,
    input wire [ `BMX_ATT_CTX_W-1:0] ctx_ctx,
    /* verilator lint_off UNUSEDSIGNAL */  // only the kv format and D are kept
    input wire [`BMX_ATT_DESC_W-1:0] ctx_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire                       flush,

    // read stream
    input wire                        rw_valid,
    input wire [     `BMX_DEST_W-1:0] rw_dest,
    input wire [`BMX_DEST_ADDR_W-1:0] rw_addr,
    input wire [     `BMX_DATA_W-1:0] rw_data,

    // slot opens
    input wire                       kv_open_valid,
    input wire                       kv_open_v,
    input wire [`BMX_ATT_SLOT_W-1:0] kv_open_slot,
    input wire [ `BMX_ATT_CTX_W-1:0] kv_open_ctx,
    input wire [ `BMX_ATT_BLOCK-1:0] kv_open_mask,

    // key reads
    input  wire                                       krd_valid,
    input  wire [                `BMX_ATT_SLOT_W-1:0] krd_slot,
    input  wire [               `BMX_ATT_BLOCK_W-1:0] krd_pos,
    input  wire [              `BMX_ATT_SLICES_W-1:0] krd_chunk,
    output wire [                    `BMX_DATA_W-1:0] krd_sig,
    output wire [                 `BMX_ATT_EXP_W-1:0] krd_exp,
    output wire [`BMX_ATT_SLICE*`BMX_ATT_CLASS_W-1:0] krd_class,
    output wire [                 `BMX_ATT_SLICE-1:0] krd_zero,
    output wire [                 `BMX_ATT_SLICE-1:0] krd_sign,

    // value reads
    input  wire                                       vrd_valid,
    input  wire [                `BMX_ATT_SLOT_W-1:0] vrd_slot,
    input  wire [               `BMX_ATT_BLOCK_W-1:0] vrd_pos,
    input  wire [              `BMX_ATT_SLICES_W-1:0] vrd_chunk,
    output wire [                    `BMX_DATA_W-1:0] vrd_sig,
    output wire [  `BMX_ATT_SLICE*`BMX_ATT_EXP_W-1:0] vrd_exp,
    output wire [`BMX_ATT_SLICE*`BMX_ATT_CLASS_W-1:0] vrd_class,

    output wire kv_idle
);

  localparam CTXS = `BMX_ATT_CTXS;
  localparam SLOTS = `BMX_ATT_SLOTS;
  localparam SLOT_W = `BMX_ATT_SLOT_W;
  localparam BLOCK = `BMX_ATT_BLOCK;
  localparam POS_W = `BMX_ATT_BLOCK_W;
  localparam CHUNK_W = `BMX_ATT_SLICES_W;
  localparam AW = `BMX_ATT_RING_AW;
  localparam DATA_W = `BMX_DATA_W;
  localparam HALF_W = DATA_W / 2;
  localparam SLICE = `BMX_ATT_SLICE;
  localparam SIG_W = `BMX_ATT_SIG_W;
  localparam FMT_W = `BMX_ATT_KV_FMT_W;
  localparam D_W = `BMX_ATT_D_CODE_W;
  localparam SHIFT_W = 3;
  localparam RINGS = 2;
  localparam RING_K = 0;
  localparam RING_V = 1;
  localparam [FMT_W-1:0] FMT_E4M3 = `BMX_ATT_KV_E4M3;
  localparam [FMT_W-1:0] FMT_E5M2 = `BMX_ATT_KV_E5M2;
  localparam [SHIFT_W-1:0] SHIFT_RESET = 3'd3;

  function is_fp8;
    input [FMT_W-1:0] fmt;
    begin
      is_fp8 = (fmt == FMT_E4M3) || (fmt == FMT_E5M2);
    end
  endfunction

  // the beats of a row are D*e/32, a power of two from 2 to 16
  function [SHIFT_W-1:0] row_shift_of;
    input [FMT_W-1:0] fmt;
    input [D_W-1:0] d_code;
    begin
      row_shift_of = {1'b0, d_code} + (is_fp8(fmt) ? 3'd1 : 3'd2);
    end
  endfunction

  // Ring beat of one beat of a position: slot, position and beat side by
  // side. At 16 beats a row only four slots fit, and the top slot bit drops.
  function [AW-1:0] ring_addr;
    input [SLOT_W-1:0] slot;
    input [POS_W-1:0] pos;
    input [CHUNK_W-1:0] beat;
    input [SHIFT_W-1:0] shift;
    begin
      ring_addr = ({{(AW - SLOT_W - POS_W) {1'b0}}, slot, pos} << shift) |
          {{(AW - CHUNK_W) {1'b0}}, beat};
    end
  endfunction

  // slot and position of a ring beat, from its address above bit 0
  function [SLOT_W+POS_W-1:0] ring_row;
    input [AW-1:1] addr;
    input [SHIFT_W-1:0] shift;
    begin
      case (shift)
        3'd1: ring_row = addr[SLOT_W+POS_W:1];
        3'd2: ring_row = addr[SLOT_W+POS_W+1:2];
        3'd3: ring_row = addr[AW-1:3];
        default: ring_row = {1'b0, addr[AW-1:4]};
      endcase
    end
  endfunction

  // beat of a ring beat inside its row, from its low address bits
  function [CHUNK_W-1:0] ring_beat;
    input [CHUNK_W-1:0] addr;
    input [SHIFT_W-1:0] shift;
    begin
      case (shift)
        3'd1: ring_beat = {3'd0, addr[0]};
        3'd2: ring_beat = {2'd0, addr[1:0]};
        3'd3: ring_beat = {1'd0, addr[2:0]};
        default: ring_beat = addr;
      endcase
    end
  endfunction

  // job formats by context
  reg [FMT_W-1:0] ctx_fmt_reg[0:CTXS-1];
  reg [  D_W-1:0] ctx_d_reg  [0:CTXS-1];

  always @(posedge clk) begin
    if (ctx_valid) begin
      ctx_fmt_reg[ctx_ctx] <= ctx_desc[`BMX_ATT_CTL_KV_FMT];
      ctx_d_reg[ctx_ctx]   <= ctx_desc[`BMX_ATT_DESC_D];
    end
  end

  // Slot state of each ring. The slot size of a ring changes only when the
  // ring is empty, so the geometry of the latest open holds for every beat
  // still arriving.
  reg [SHIFT_W-1:0] row_shift_reg[0:RINGS-1];
  reg [FMT_W-1:0] slot_fmt_reg[0:RINGS*SLOTS-1];
  reg [BLOCK-1:0] slot_mask_reg[0:RINGS*SLOTS-1];

  wire [FMT_W-1:0] open_fmt = ctx_fmt_reg[kv_open_ctx];
  wire [SHIFT_W-1:0] open_shift = row_shift_of(open_fmt, ctx_d_reg[kv_open_ctx]);
  wire open_k = kv_open_valid && !kv_open_v;
  wire open_v = kv_open_valid && kv_open_v;

  always @(posedge clk) begin : slot_logic
    integer s;
    if (!rst_n || flush) begin
      for (s = 0; s < RINGS; s = s + 1) begin
        row_shift_reg[s] <= SHIFT_RESET;
      end
      for (s = 0; s < RINGS * SLOTS; s = s + 1) begin
        slot_fmt_reg[s]  <= `BMX_ATT_KV_BF16;
        slot_mask_reg[s] <= {BLOCK{1'b0}};
      end
    end else if (kv_open_valid) begin
      row_shift_reg[kv_open_v] <= open_shift;
      slot_fmt_reg[{kv_open_v, kv_open_slot}] <= open_fmt;
      slot_mask_reg[{kv_open_v, kv_open_slot}] <= kv_open_mask;
    end
  end

  // beats arriving for either ring
  /* verilator lint_off UNUSEDSIGNAL */  // ring beat addresses are 10 bits
  wire [`BMX_DEST_ADDR_W-1:0] stream_addr = rw_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [AW-1:0] wr_addr = stream_addr[AW-1:0];
  wire k_write = rw_valid && (rw_dest == `BMX_ATT_DEST_K);
  wire v_write = rw_valid && (rw_dest == `BMX_ATT_DEST_V);

  wire [SLOT_W+POS_W-1:0] k_row = ring_row(wr_addr[AW-1:1], row_shift_reg[RING_K]);
  wire [SLOT_W+POS_W-1:0] v_row = ring_row(wr_addr[AW-1:1], row_shift_reg[RING_V]);
  wire [CHUNK_W-1:0] v_wr_beat = ring_beat(wr_addr[CHUNK_W-1:0], row_shift_reg[RING_V]);
  wire [SLOT_W-1:0] k_wr_slot = k_row[POS_W+:SLOT_W];
  wire [SLOT_W-1:0] v_wr_slot = v_row[POS_W+:SLOT_W];

  /* verilator lint_off UNUSEDSIGNAL */  // a value beat's position has no effect on tracking
  wire [POS_W-1:0] v_wr_pos = v_row[POS_W-1:0];
  /* verilator lint_on UNUSEDSIGNAL */

  // read requests: a chunk is a whole bf16 beat or half an fp8 beat
  wire [FMT_W-1:0] krd_fmt = slot_fmt_reg[{1'b0, krd_slot}];
  wire [FMT_W-1:0] vrd_fmt = slot_fmt_reg[{1'b1, vrd_slot}];
  wire [CHUNK_W-1:0] krd_beat = is_fp8(krd_fmt) ? {1'b0, krd_chunk[CHUNK_W-1:1]} : krd_chunk;
  wire [CHUNK_W-1:0] vrd_beat = is_fp8(vrd_fmt) ? {1'b0, vrd_chunk[CHUNK_W-1:1]} : vrd_chunk;
  wire [AW-1:0] krd_addr = ring_addr(krd_slot, krd_pos, krd_beat, row_shift_reg[RING_K]);
  wire [AW-1:0] vrd_addr = ring_addr(vrd_slot, vrd_pos, vrd_beat, row_shift_reg[RING_V]);
  wire [BLOCK-1:0] krd_mask = slot_mask_reg[{1'b0, krd_slot}];
  wire [BLOCK-1:0] vrd_mask = slot_mask_reg[{1'b1, vrd_slot}];

  reg k_s1_valid_reg;
  reg [FMT_W-1:0] k_s1_fmt_reg;
  reg k_s1_zero_reg;
  reg k_s1_half_reg;
  reg v_s1_valid_reg;
  reg [FMT_W-1:0] v_s1_fmt_reg;
  reg v_s1_zero_reg;
  reg v_s1_half_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      k_s1_valid_reg <= 1'b0;
      v_s1_valid_reg <= 1'b0;
    end else begin
      k_s1_valid_reg <= krd_valid;
      v_s1_valid_reg <= vrd_valid;
    end
  end

  always @(posedge clk) begin
    if (krd_valid) begin
      k_s1_fmt_reg  <= krd_fmt;
      k_s1_zero_reg <= !krd_mask[krd_pos];
      k_s1_half_reg <= krd_chunk[0];
    end
    if (vrd_valid) begin
      v_s1_fmt_reg  <= vrd_fmt;
      v_s1_zero_reg <= !vrd_mask[vrd_pos];
      v_s1_half_reg <= vrd_chunk[0];
    end
  end

  // rings
  wire [DATA_W-1:0] k_beat;
  wire [DATA_W-1:0] v_beat_data;
  wire k_ring_idle;
  wire v_ring_idle;

  bmx_att_kv_ring #(
      .SKEW(0)
  ) u_k_ring (
      .clk      (clk),
      .rst_n    (rst_n),
      .row_shift(row_shift_reg[RING_K]),
      .wr_valid (k_write),
      .wr_addr  (wr_addr),
      .wr_data  (rw_data),
      .rd_valid (krd_valid),
      .rd_addr  (krd_addr),
      .rd_beat  (k_beat),
      .idle     (k_ring_idle)
  );

  bmx_att_kv_ring #(
      .SKEW(1)
  ) u_v_ring (
      .clk      (clk),
      .rst_n    (rst_n),
      .row_shift(row_shift_reg[RING_V]),
      .wr_valid (v_write),
      .wr_addr  (wr_addr),
      .wr_data  (rw_data),
      .rd_valid (vrd_valid),
      .rd_addr  (vrd_addr),
      .rd_beat  (v_beat_data),
      .idle     (v_ring_idle)
  );

  // exponent tracking
  wire [7:0] k_block_exp;
  wire [SLICE*8-1:0] v_block_exp;
  wire k_track_busy;
  wire v_track_busy;

  bmx_att_kv_ktrack u_k_track (
      .clk       (clk),
      .rst_n     (rst_n),
      .open_valid(open_k),
      .open_slot (kv_open_slot),
      .wr_valid  (k_write),
      .wr_slot   (k_wr_slot),
      .wr_pos    (k_row[POS_W-1:0]),
      .wr_fmt    (slot_fmt_reg[{1'b0, k_wr_slot}]),
      .wr_data   (rw_data),
      .rd_valid  (krd_valid),
      .rd_slot   (krd_slot),
      .rd_pos    (krd_pos),
      .rd_exp    (k_block_exp),
      .busy      (k_track_busy)
  );

  bmx_att_kv_vtrack u_v_track (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush),
      .open_valid(open_v),
      .open_slot (kv_open_slot),
      .wr_valid  (v_write),
      .wr_slot   (v_wr_slot),
      .wr_beat   (v_wr_beat),
      .wr_fmt    (slot_fmt_reg[{1'b1, v_wr_slot}]),
      .wr_data   (rw_data),
      .rd_valid  (vrd_valid),
      .rd_slot   (vrd_slot),
      .rd_chunk  (vrd_chunk),
      .rd_exp    (v_block_exp),
      .busy      (v_track_busy)
  );

  // the chunk's 16 codes, an fp8 code in the low byte of its lane
  reg [SLICE*SIG_W-1:0] k_codes;
  reg [SLICE*SIG_W-1:0] v_codes;

  always @(*) begin : codes_logic
    integer i;
    reg [HALF_W-1:0] k_half;
    reg [HALF_W-1:0] v_half;
    k_half = k_s1_half_reg ? k_beat[DATA_W-1:HALF_W] : k_beat[HALF_W-1:0];
    v_half = v_s1_half_reg ? v_beat_data[DATA_W-1:HALF_W] : v_beat_data[HALF_W-1:0];
    for (i = 0; i < SLICE; i = i + 1) begin
      k_codes[SIG_W*i+:SIG_W] = is_fp8(k_s1_fmt_reg) ? {8'd0, k_half[8*i+:8]} :
          k_beat[SIG_W*i+:SIG_W];
      v_codes[SIG_W*i+:SIG_W] = is_fp8(v_s1_fmt_reg) ? {8'd0, v_half[8*i+:8]} :
          v_beat_data[SIG_W*i+:SIG_W];
    end
  end

  // decode and alignment
  /* verilator lint_off UNUSEDSIGNAL */  // watched by the checker
  wire k_order_fault;
  wire v_order_fault;
  /* verilator lint_on UNUSEDSIGNAL */

  bmx_att_kv_align #(
      .EXPS(1)
  ) u_k_align (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (k_s1_valid_reg),
      .in_fmt      (k_s1_fmt_reg),
      .in_zero     (k_s1_zero_reg),
      .in_codes    (k_codes),
      .in_block_exp(k_block_exp),
      .out_sig     (krd_sig),
      .out_exp     (krd_exp),
      .out_class   (krd_class),
      .out_zero    (krd_zero),
      .out_sign    (krd_sign),
      .order_fault (k_order_fault)
  );

  bmx_att_kv_align #(
      .EXPS(SLICE)
  ) u_v_align (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (v_s1_valid_reg),
      .in_fmt      (v_s1_fmt_reg),
      .in_zero     (v_s1_zero_reg),
      .in_codes    (v_codes),
      .in_block_exp(v_block_exp),
      .out_sig     (vrd_sig),
      .out_exp     (vrd_exp),
      .out_class   (vrd_class),
      /* verilator lint_off PINCONNECTEMPTY */
      // a zero value element has no special case, so these stay open
      .out_zero    (),
      .out_sign    (),
      /* verilator lint_on PINCONNECTEMPTY */
      .order_fault (v_order_fault)
  );

  assign kv_idle = k_ring_idle && v_ring_idle && !k_track_busy && !v_track_busy;

endmodule
