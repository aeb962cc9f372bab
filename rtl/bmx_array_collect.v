`include "bmx_defs.vh"

module bmx_array_collect #(
    parameter COLS = 32,
    parameter SEG_COLS = 8
) (
    input wire clk,
    input wire rst_n,

    // cells of the row
    output wire                                        clear,
    input  wire [                            COLS-1:0] cell_done,
    input  wire [            COLS*(`BMX_GSUM_W/2)-1:0] cell_lo,
    input  wire [COLS*(`BMX_GSUM_W-`BMX_GSUM_W/2)-1:0] cell_hi,
    input  wire [                            COLS-1:0] cell_carry,
    input  wire [                            COLS-1:0] cell_nan,
    input  wire [                            COLS-1:0] cell_pinf,
    input  wire [                            COLS-1:0] cell_ninf,

    // finished groups in column order
    output wire                   row_valid,
    output wire [`BMX_GSUM_W-1:0] row_sum,
    output wire                   row_nan,
    output wire                   row_pinf,
    output wire                   row_ninf
);

  localparam SUM_W = `BMX_GSUM_W;
  localparam LO_W = SUM_W / 2;
  localparam HI_W = SUM_W - LO_W;
  localparam SEGMENTS = (COLS + SEG_COLS - 1) / SEG_COLS;

  // entry fields
  localparam LO_POS = 0;
  localparam HI_POS = LO_POS + LO_W;
  localparam CARRY_POS = HI_POS + HI_W;
  localparam NAN_POS = CARRY_POS + 1;
  localparam PINF_POS = NAN_POS + 1;
  localparam NINF_POS = PINF_POS + 1;
  localparam ENTRY_W = NINF_POS + 1;

  // restart every cell of the row just after reset
  // Two cycles are needed because the product registers are not reset and hold
  // one stale product in the first cycle.
  reg  [1:0] settle_reg;
  wire [1:0] settle_next = {settle_reg[0], 1'b0};

  always @(posedge clk) begin
    if (!rst_n) begin
      settle_reg <= 2'b11;
    end else begin
      settle_reg <= settle_next;
    end
  end

  assign clear = settle_reg[1];

  // cell entries
  wire [COLS*ENTRY_W-1:0] entry;

  genvar c;
  generate
    for (c = 0; c < COLS; c = c + 1) begin : g_entry
      assign entry[c*ENTRY_W+:ENTRY_W] = {
        cell_ninf[c],
        cell_pinf[c],
        cell_nan[c],
        cell_carry[c],
        cell_hi[c*HI_W+:HI_W],
        cell_lo[c*LO_W+:LO_W]
      };
    end
  endgenerate

  // segment chain
  // A segment picks its finished cell in the cycle the cell is done and holds it
  // for one cycle per upstream segment, so that every value reaches the row end
  // one cycle after its left neighbour.
  wire [        SEGMENTS-1:0] chain_valid;
  wire [SEGMENTS*ENTRY_W-1:0] chain_entry;

  genvar s;
  generate
    for (s = 0; s < SEGMENTS; s = s + 1) begin : g_segment
      localparam FIRST = s * SEG_COLS;
      localparam LAST = (FIRST + SEG_COLS < COLS) ? FIRST + SEG_COLS : COLS;

      // pick the finished cell
      reg                   local_valid;
      reg     [ENTRY_W-1:0] local_entry;
      integer               col;

      always @(*) begin
        local_valid = 1'b0;
        local_entry = {ENTRY_W{1'b0}};
        for (col = FIRST; col < LAST; col = col + 1) begin
          local_valid = local_valid || cell_done[col];
          local_entry = local_entry | ({ENTRY_W{cell_done[col]}} & entry[col*ENTRY_W+:ENTRY_W]);
        end
      end

      // hold for s cycles
      wire               held_valid;
      wire [ENTRY_W-1:0] held_entry;

      if (s == 0) begin : g_direct
        assign held_valid = local_valid;
        assign held_entry = local_entry;
      end else begin : g_hold
        reg  [        s-1:0] hold_valid_reg;
        reg  [s*ENTRY_W-1:0] hold_entry_reg;
        wire [        s-1:0] hold_valid_next;
        wire [s*ENTRY_W-1:0] hold_entry_next;

        if (s == 1) begin : g_single
          assign hold_valid_next = local_valid;
          assign hold_entry_next = local_entry;
        end else begin : g_shift
          assign hold_valid_next = {hold_valid_reg[s-2:0], local_valid};
          assign hold_entry_next = {hold_entry_reg[(s-1)*ENTRY_W-1:0], local_entry};
        end

        always @(posedge clk) begin
          if (!rst_n) begin
            hold_valid_reg <= {s{1'b0}};
          end else begin
            hold_valid_reg <= hold_valid_next;
          end
        end

        always @(posedge clk) begin
          hold_entry_reg <= hold_entry_next;
        end

        assign held_valid = hold_valid_reg[s-1];
        assign held_entry = hold_entry_reg[(s-1)*ENTRY_W+:ENTRY_W];
      end

      // merge with the upstream segment
      reg                chain_valid_reg;
      reg  [ENTRY_W-1:0] chain_entry_reg;
      wire               chain_valid_next;
      wire [ENTRY_W-1:0] chain_entry_next;

      if (s == 0) begin : g_first
        assign chain_valid_next = held_valid;
        assign chain_entry_next = held_entry;
      end else begin : g_merge
        assign chain_valid_next = held_valid || chain_valid[s-1];
        assign chain_entry_next = held_valid ? held_entry : chain_entry[(s-1)*ENTRY_W+:ENTRY_W];
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          chain_valid_reg <= 1'b0;
        end else begin
          chain_valid_reg <= chain_valid_next;
        end
      end

      always @(posedge clk) begin
        chain_entry_reg <= chain_entry_next;
      end

      assign chain_valid[s] = chain_valid_reg;
      assign chain_entry[s*ENTRY_W+:ENTRY_W] = chain_entry_reg;
    end
  endgenerate

  // resolve the split carry and the flags
  wire [ENTRY_W-1:0] tail = chain_entry[(SEGMENTS-1)*ENTRY_W+:ENTRY_W];
  wire               tail_nan = tail[NAN_POS] || (tail[PINF_POS] && tail[NINF_POS]);

  reg                out_valid_reg;
  reg  [  SUM_W-1:0] out_sum_reg;
  reg                out_nan_reg;
  reg                out_pinf_reg;
  reg                out_ninf_reg;
  wire               out_valid_next = chain_valid[SEGMENTS-1];
  wire [   HI_W-1:0] out_hi_next = tail[HI_POS+:HI_W] + {{(HI_W - 1) {1'b0}}, tail[CARRY_POS]};
  wire [  SUM_W-1:0] out_sum_next = {out_hi_next, tail[LO_POS+:LO_W]};
  wire               out_nan_next = tail_nan;
  wire               out_pinf_next = tail[PINF_POS] && !tail_nan;
  wire               out_ninf_next = tail[NINF_POS] && !tail_nan;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= 1'b0;
    end else begin
      out_valid_reg <= out_valid_next;
    end
  end

  always @(posedge clk) begin
    out_sum_reg  <= out_sum_next;
    out_nan_reg  <= out_nan_next;
    out_pinf_reg <= out_pinf_next;
    out_ninf_reg <= out_ninf_next;
  end

  assign row_valid = out_valid_reg;
  assign row_sum   = out_sum_reg;
  assign row_nan   = out_nan_reg;
  assign row_pinf  = out_pinf_reg;
  assign row_ninf  = out_ninf_reg;

endmodule
