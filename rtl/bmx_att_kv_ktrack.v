`include "bmx_att_defs.vh"

module bmx_att_kv_ktrack (
    input wire clk,
    input wire rst_n,

    // slot opened for a new block
    input wire                       open_valid,
    input wire [`BMX_ATT_SLOT_W-1:0] open_slot,

    // beats written into the ring
    input wire                         wr_valid,
    input wire [  `BMX_ATT_SLOT_W-1:0] wr_slot,
    input wire [ `BMX_ATT_BLOCK_W-1:0] wr_pos,
    input wire [`BMX_ATT_KV_FMT_W-1:0] wr_fmt,
    input wire [      `BMX_DATA_W-1:0] wr_data,

    // position exponent, one cycle after the read
    input  wire                        rd_valid,
    input  wire [ `BMX_ATT_SLOT_W-1:0] rd_slot,
    input  wire [`BMX_ATT_BLOCK_W-1:0] rd_pos,
    output wire [                 7:0] rd_exp,

    output wire busy
);

  localparam SLOT_W = `BMX_ATT_SLOT_W;
  localparam POS_W = `BMX_ATT_BLOCK_W;
  localparam INDEX_W = SLOT_W + POS_W;
  localparam ENTRIES = 1 << INDEX_W;
  localparam POSITIONS = 1 << POS_W;
  localparam [7:0] EXP_NONE = 8'd1;

  // largest exponent of each beat
  wire [`BMX_DATA_W-1:0] exponents;
  wire                   max_valid;
  wire [    INDEX_W-1:0] max_index;
  wire [            7:0] max_exp;

  bmx_att_kv_beat_exp u_beat_exp (
      .data     (wr_data),
      .fmt      (wr_fmt),
      .exponents(exponents)
  );

  bmx_att_kv_exp_max #(
      .TAG_W(INDEX_W)
  ) u_max (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (wr_valid),
      .in_tag      ({wr_slot, wr_pos}),
      .in_exponents(exponents),
      .out_valid   (max_valid),
      .out_tag     (max_index),
      .out_max     (max_exp),
      .busy        (busy)
  );

  // exponent of every position of every slot
  reg [7:0] exp_reg[0:ENTRIES-1];
  reg [7:0] rd_exp_reg;

  wire [7:0] current = exp_reg[max_index];
  wire [7:0] merged = (max_exp > current) ? max_exp : current;

  // an open restarts the slot, and wins over a late beat of the block before
  always @(posedge clk) begin : table_logic
    integer p;
    if (max_valid) begin
      exp_reg[max_index] <= merged;
    end
    if (open_valid) begin
      for (p = 0; p < POSITIONS; p = p + 1) begin
        exp_reg[{open_slot, p[POS_W-1:0]}] <= EXP_NONE;
      end
    end
  end

  always @(posedge clk) begin
    if (rd_valid) begin
      rd_exp_reg <= exp_reg[{rd_slot, rd_pos}];
    end
  end

  assign rd_exp = rd_exp_reg;

endmodule
