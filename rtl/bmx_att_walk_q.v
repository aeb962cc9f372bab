`include "bmx_att_defs.vh"

module bmx_att_walk_q (
    input wire clk,
    input wire rst_n,
    input wire kill,

    // job
    input wire                      start,
    input wire [`BMX_ATT_CTX_W-1:0] ctx,
    input wire [  `BMX_ATT_ROW_W:0] heads,
    input wire [  `BMX_ATT_ROW_W:0] tokens,
    input wire [   `BMX_ADDR_W-1:0] q_base,
    input wire [ `BMX_STRIDE_W-1:0] head_stride,
    input wire [ `BMX_STRIDE_W-1:0] token_stride,

    // row reads
    output wire                        offer_valid,
    input  wire                        offer_take,
    output wire [     `BMX_ADDR_W-1:0] offer_addr,
    output wire [`BMX_DEST_ADDR_W-1:0] offer_dest_addr,

    output wire done
);

  localparam ADDR_W = `BMX_ADDR_W;
  localparam HALF_W = ADDR_W / 2;
  localparam STRIDE_W = `BMX_STRIDE_W;
  localparam CTX_W = `BMX_ATT_CTX_W;
  localparam DEST_ADDR_W = `BMX_DEST_ADDR_W;
  localparam BLOCK_W = `BMX_ATT_BLOCK_W;
  localparam ROW_W = `BMX_ATT_ROW_W;

  // rows token-major, each at Q base + g * head stride + tau * token stride
  reg active_reg;
  reg [ROW_W:0] g_reg;
  reg [ROW_W:0] tau_reg;
  reg [ROW_W-1:0] row_reg;
  reg [HALF_W-1:0] low_reg;
  reg [HALF_W-1:0] high_reg;
  reg owed_reg;
  reg [HALF_W-1:0] tau_low_reg;
  reg [HALF_W-1:0] tau_high_reg;
  reg tau_owed_reg;

  wire head_last = (g_reg == heads - 1'b1);
  wire last = head_last && (tau_reg == tokens - 1'b1);
  wire [HALF_W:0] head_sum = {1'b0, low_reg} + {1'b0, head_stride[HALF_W-1:0]};
  wire [HALF_W:0] token_sum = {1'b0, tau_low_reg} + {1'b0, token_stride[HALF_W-1:0]};
  wire [HALF_W-1:0] head_high = high_reg +
      {{(ADDR_W - STRIDE_W) {1'b0}}, head_stride[STRIDE_W-1:HALF_W]} +
      {{(HALF_W - 1) {1'b0}}, owed_reg};
  wire [HALF_W-1:0] token_high = tau_high_reg +
      {{(ADDR_W - STRIDE_W) {1'b0}}, token_stride[STRIDE_W-1:HALF_W]} +
      {{(HALF_W - 1) {1'b0}}, tau_owed_reg};

  always @(posedge clk) begin
    if (!rst_n || kill) begin
      active_reg <= 1'b0;
    end else if (start) begin
      active_reg <= 1'b1;
    end else if (offer_take && last) begin
      active_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || start) begin
      g_reg   <= {(ROW_W + 1) {1'b0}};
      tau_reg <= {(ROW_W + 1) {1'b0}};
      row_reg <= {ROW_W{1'b0}};
    end else if (offer_take) begin
      row_reg <= row_reg + 1'b1;
      if (head_last) begin
        g_reg   <= {(ROW_W + 1) {1'b0}};
        tau_reg <= tau_reg + 1'b1;
      end else begin
        g_reg <= g_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (start) begin
      low_reg      <= q_base[HALF_W-1:0];
      high_reg     <= q_base[ADDR_W-1:HALF_W];
      owed_reg     <= 1'b0;
      tau_low_reg  <= q_base[HALF_W-1:0];
      tau_high_reg <= q_base[ADDR_W-1:HALF_W];
      tau_owed_reg <= 1'b0;
    end else if (offer_take) begin
      if (head_last) begin
        low_reg      <= token_sum[HALF_W-1:0];
        high_reg     <= token_high;
        owed_reg     <= token_sum[HALF_W];
        tau_low_reg  <= token_sum[HALF_W-1:0];
        tau_high_reg <= token_high;
        tau_owed_reg <= token_sum[HALF_W];
      end else begin
        low_reg  <= head_sum[HALF_W-1:0];
        high_reg <= head_high;
        owed_reg <= head_sum[HALF_W];
      end
    end
  end

  assign offer_valid = active_reg;
  assign offer_addr = {high_reg + {{(HALF_W - 1) {1'b0}}, owed_reg}, low_reg};
  assign offer_dest_addr = {
    {(DEST_ADDR_W - CTX_W - ROW_W - BLOCK_W) {1'b0}}, ctx, row_reg, {BLOCK_W{1'b0}}
  };
  assign done = !active_reg;

endmodule
