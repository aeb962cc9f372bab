`include "bmx_defs.vh"

module bmx_seq_cmp (
    input wire clk,
    input wire rst_n,
    input wire flush,

    input wire [`BMX_JOBS-1:0] poison,

    // half under compute
    output wire                         view_half,
    output wire                         view_start,
    input  wire [`BMX_HALF_STATE_W-1:0] view_state,
    input  wire                         view_loaded,
    input  wire [       `BMX_JOB_W-1:0] view_job,
    input  wire [  `BMX_TILE_IDX_W-1:0] view_tm0,
    input  wire [  `BMX_TILE_IDX_W-1:0] view_tn0,
    input  wire [     `BMX_BLOCK_W-1:0] view_bm,
    input  wire [     `BMX_BLOCK_W-1:0] view_bn,
    input  wire [    `BMX_GROUPS_W-1:0] view_groups,
    input  wire [     `BMX_VALID_W-1:0] view_kv_last,
    input  wire [     `BMX_PITCH_W-1:0] view_a_pitch,
    input  wire [     `BMX_PITCH_W-1:0] view_b_pitch,
    input  wire [     `BMX_BANK_AW-1:0] view_b_base,
    input  wire                         view_first,
    input  wire                         view_last,
    input  wire                         view_edge_row,
    input  wire                         view_edge_col,
    input  wire                         view_job_end,
    input  wire [     `BMX_VALID_W-1:0] view_mv_edge,
    input  wire [     `BMX_VALID_W-1:0] view_nv_edge,

    // compute commands
    output wire                     cmp_valid,
    input  wire                     cmp_ready,
    output wire [   `BMX_JOB_W-1:0] cmp_job,
    output wire                     cmp_half,
    output wire [  `BMX_TILE_W-1:0] cmp_ti,
    output wire [  `BMX_TILE_W-1:0] cmp_tj,
    output wire [`BMX_GROUPS_W-1:0] cmp_groups,
    output wire [ `BMX_VALID_W-1:0] cmp_kv_last,
    output wire [ `BMX_VALID_W-1:0] cmp_mv,
    output wire [ `BMX_VALID_W-1:0] cmp_nv,
    output wire [  `BMX_SLOT_W-1:0] cmp_slot,
    output wire                     cmp_first,
    output wire                     cmp_last,
    output wire                     cmp_release,
    output wire [ `BMX_PITCH_W-1:0] cmp_a_pitch,
    output wire [ `BMX_PITCH_W-1:0] cmp_b_pitch,
    output wire [ `BMX_BANK_AW-1:0] cmp_b_base,

    // finished block rows
    output wire                       row_valid,
    output wire [     `BMX_JOB_W-1:0] row_job,
    output wire [    `BMX_SLOT_W-1:0] row_slot0,
    output wire [   `BMX_BLOCK_W-1:0] row_bn,
    output wire [   `BMX_VALID_W-1:0] row_mv,
    output wire [`BMX_TILE_IDX_W-1:0] row_tm,
    output wire [`BMX_TILE_IDX_W-1:0] row_tn0,
    output wire                       row_first,
    output wire                       row_job_end,

    // slot release from the drain
    input wire                  slot_drain_valid,
    input wire [`BMX_SLOTS-1:0] slot_drain_mask,
    input wire                  slot_free_valid,
    input wire [`BMX_SLOTS-1:0] slot_free_mask
);

  localparam TILE_W = `BMX_TILE_W;
  localparam TILE_IDX_W = `BMX_TILE_IDX_W;
  localparam BLOCK_W = `BMX_BLOCK_W;
  localparam VALID_W = `BMX_VALID_W;
  localparam PITCH_W = `BMX_PITCH_W;
  localparam SLOT_STATE_W = `BMX_SLOT_STATE_W;
  localparam [VALID_W-1:0] FULL_TILE = `BMX_ROWS;

  // walker position inside the panel
  reg half_reg;
  reg started_reg;
  reg [TILE_W-1:0] ti_reg;
  reg [TILE_W-1:0] tj_reg;
  reg [`BMX_SLOT_W-1:0] slot_reg;
  reg [`BMX_SLOT_W-1:0] row_slot0_reg;

  // slot table
  reg [SLOT_STATE_W-1:0] slot_state_reg[0:`BMX_SLOTS-1];
  reg [SLOT_STATE_W-1:0] slot_state_next[0:`BMX_SLOTS-1];

  // command register
  reg out_valid_reg;
  reg out_valid_next;
  reg [`BMX_JOB_W-1:0] out_job_reg;
  reg out_half_reg;
  reg [TILE_W-1:0] out_ti_reg;
  reg [TILE_W-1:0] out_tj_reg;
  reg [`BMX_GROUPS_W-1:0] out_groups_reg;
  reg [VALID_W-1:0] out_kv_last_reg;
  reg [VALID_W-1:0] out_mv_reg;
  reg [VALID_W-1:0] out_nv_reg;
  reg [`BMX_SLOT_W-1:0] out_slot_reg;
  reg out_first_reg;
  reg out_last_reg;
  reg out_release_reg;
  reg [PITCH_W-1:0] out_a_pitch_reg;
  reg [PITCH_W-1:0] out_b_pitch_reg;
  reg [`BMX_BANK_AW-1:0] out_b_base_reg;
  reg out_row_end_reg;
  reg [`BMX_SLOT_W-1:0] out_row_slot0_reg;
  reg [BLOCK_W-1:0] out_row_bn_reg;
  reg [`BMX_TILE_IDX_W-1:0] out_row_tm_reg;
  reg [`BMX_TILE_IDX_W-1:0] out_row_tn0_reg;
  reg out_row_job_end_reg;

  wire last_col = ({{(BLOCK_W - TILE_W) {1'b0}}, tj_reg} + 1'b1 == view_bn);
  wire last_row = ({{(BLOCK_W - TILE_W) {1'b0}}, ti_reg} + 1'b1 == view_bm);
  wire release_half = last_col && last_row;
  wire [VALID_W-1:0] mv = (view_edge_row && last_row) ? view_mv_edge : FULL_TILE;
  wire [VALID_W-1:0] nv = (view_edge_col && last_col) ? view_nv_edge : FULL_TILE;

  // a panel starts once loaded, or in the cycle its last completion is counted,
  // and a first panel only on a free slot
  wire half_ready = started_reg ? (view_state == `BMX_HALF_COMPUTING)
                                : ((view_state == `BMX_HALF_LOADED) || view_loaded);
  wire slot_ready = !view_first || (slot_state_reg[slot_reg] == `BMX_SLOT_FREE);
  wire out_free = !out_valid_reg || cmp_ready;
  wire build = half_ready && slot_ready && !poison[view_job] && out_free && !flush;

  // walker
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      half_reg      <= 1'b0;
      started_reg   <= 1'b0;
      ti_reg        <= {TILE_W{1'b0}};
      tj_reg        <= {TILE_W{1'b0}};
      slot_reg      <= {`BMX_SLOT_W{1'b0}};
      row_slot0_reg <= {`BMX_SLOT_W{1'b0}};
    end else if (build) begin
      if (release_half) begin
        half_reg      <= ~half_reg;
        started_reg   <= 1'b0;
        ti_reg        <= {TILE_W{1'b0}};
        tj_reg        <= {TILE_W{1'b0}};
        slot_reg      <= {`BMX_SLOT_W{1'b0}};
        row_slot0_reg <= {`BMX_SLOT_W{1'b0}};
      end else begin
        started_reg <= 1'b1;
        slot_reg    <= slot_reg + 1'b1;
        if (last_col) begin
          ti_reg        <= ti_reg + 1'b1;
          tj_reg        <= {TILE_W{1'b0}};
          row_slot0_reg <= slot_reg + 1'b1;
        end else begin
          tj_reg <= tj_reg + 1'b1;
        end
      end
    end
  end

  // slot table
  always @(*) begin : slot_state_logic
    integer s;
    for (s = 0; s < `BMX_SLOTS; s = s + 1) begin
      slot_state_next[s] = slot_state_reg[s];
      if (build && (slot_reg == s[`BMX_SLOT_W-1:0])) begin
        slot_state_next[s] = view_last ? `BMX_SLOT_DONE : `BMX_SLOT_ACCUMULATING;
      end
      if (slot_drain_valid && slot_drain_mask[s]) begin
        slot_state_next[s] = `BMX_SLOT_DRAINING;
      end
      if (slot_free_valid && slot_free_mask[s]) begin
        slot_state_next[s] = `BMX_SLOT_FREE;
      end
    end
  end

  always @(posedge clk) begin : slot_state_update
    integer s;
    for (s = 0; s < `BMX_SLOTS; s = s + 1) begin
      if (!rst_n || flush) begin
        slot_state_reg[s] <= `BMX_SLOT_FREE;
      end else begin
        slot_state_reg[s] <= slot_state_next[s];
      end
    end
  end

  // command register
  always @(*) begin
    out_valid_next = out_valid_reg;
    if (build) begin
      out_valid_next = 1'b1;
    end else if (cmp_ready) begin
      out_valid_next = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      out_valid_reg <= 1'b0;
    end else begin
      out_valid_reg <= out_valid_next;
    end
  end

  always @(posedge clk) begin
    if (build) begin
      out_job_reg         <= view_job;
      out_half_reg        <= half_reg;
      out_ti_reg          <= ti_reg;
      out_tj_reg          <= tj_reg;
      out_groups_reg      <= view_groups;
      out_kv_last_reg     <= view_kv_last;
      out_mv_reg          <= mv;
      out_nv_reg          <= nv;
      out_slot_reg        <= slot_reg;
      out_first_reg       <= view_first;
      out_last_reg        <= view_last;
      out_release_reg     <= release_half;
      out_a_pitch_reg     <= view_a_pitch;
      out_b_pitch_reg     <= view_b_pitch;
      out_b_base_reg      <= view_b_base;
      out_row_end_reg     <= view_last && last_col;
      out_row_slot0_reg   <= row_slot0_reg;
      out_row_bn_reg      <= view_bn;
      out_row_tm_reg      <= view_tm0 + {{(TILE_IDX_W - TILE_W) {1'b0}}, ti_reg};
      out_row_tn0_reg     <= view_tn0;
      out_row_job_end_reg <= view_job_end && last_row;
    end
  end

  assign view_half   = half_reg;
  assign view_start  = build && !started_reg;

  assign cmp_valid   = out_valid_reg;
  assign cmp_job     = out_job_reg;
  assign cmp_half    = out_half_reg;
  assign cmp_ti      = out_ti_reg;
  assign cmp_tj      = out_tj_reg;
  assign cmp_groups  = out_groups_reg;
  assign cmp_kv_last = out_kv_last_reg;
  assign cmp_mv      = out_mv_reg;
  assign cmp_nv      = out_nv_reg;
  assign cmp_slot    = out_slot_reg;
  assign cmp_first   = out_first_reg;
  assign cmp_last    = out_last_reg;
  assign cmp_release = out_release_reg;
  assign cmp_a_pitch = out_a_pitch_reg;
  assign cmp_b_pitch = out_b_pitch_reg;
  assign cmp_b_base  = out_b_base_reg;

  // a block row is handed to the drain once its last command is taken
  assign row_valid   = out_valid_reg && cmp_ready && out_row_end_reg;
  assign row_job     = out_job_reg;
  assign row_slot0   = out_row_slot0_reg;
  assign row_bn      = out_row_bn_reg;
  assign row_mv      = out_mv_reg;
  assign row_tm      = out_row_tm_reg;
  assign row_tn0     = out_row_tn0_reg;
  assign row_first   = (out_ti_reg == {TILE_W{1'b0}});
  assign row_job_end = out_row_job_end_reg;

endmodule
