`include "bmx_att_defs.vh"

module bmx_att_out_addr (
    input wire clk,
    input wire rst_n,
    input wire flush,

    // a job's O base, strides (in beats) and G - 1
    input wire                                      load,
    input wire [`BMX_ADDR_W-`BMX_BEAT_OFFSET_W-1:0] load_base,
    input wire [         32-`BMX_BEAT_OFFSET_W-1:0] load_head_stride,
    input wire [         32-`BMX_BEAT_OFFSET_W-1:0] load_token_stride,
    input wire [                `BMX_ATT_ROW_W-1:0] load_last_head,

    // the address of row r = tau * G + g, and a step to row r + 1
    input  wire                                      step,
    output wire                                      ready,
    output wire [`BMX_ADDR_W-`BMX_BEAT_OFFSET_W-1:0] addr
);

  localparam BEAT_W = `BMX_ADDR_W - `BMX_BEAT_OFFSET_W;
  localparam STRIDE_W = 32 - `BMX_BEAT_OFFSET_W;
  localparam ROW_W = `BMX_ATT_ROW_W;
  localparam LOW_W = 32;
  localparam HIGH_W = BEAT_W - LOW_W;

  // base + g * head stride + tau * token stride by nested counters, with the
  // carry into the upper bits a cycle after the low add
  reg [LOW_W-1:0] token_low_reg;
  reg [HIGH_W-1:0] token_high_reg;
  reg [LOW_W-1:0] row_low_reg;
  reg [HIGH_W-1:0] row_high_reg;
  reg [ROW_W-1:0] head_reg;
  reg [ROW_W-1:0] last_head_reg;
  reg [STRIDE_W-1:0] head_stride_reg;
  reg [STRIDE_W-1:0] token_stride_reg;
  reg carry_reg;
  reg wrap_reg;
  reg ready_reg;
  reg carry_due_reg;

  wire head_wrap = (head_reg == last_head_reg);
  wire [     LOW_W:0] step_sum = head_wrap ?
      ({1'b0, token_low_reg} + {{(LOW_W + 1 - STRIDE_W) {1'b0}}, token_stride_reg}) :
      ({1'b0, row_low_reg} + {{(LOW_W + 1 - STRIDE_W) {1'b0}}, head_stride_reg});
  wire [HIGH_W-1:0] high_base = wrap_reg ? token_high_reg : row_high_reg;
  wire [HIGH_W-1:0] high_sum = high_base + {{(HIGH_W - 1) {1'b0}}, carry_reg};

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      ready_reg     <= 1'b0;
      carry_due_reg <= 1'b0;
    end else begin
      ready_reg     <= load || carry_due_reg || (ready_reg && !step);
      carry_due_reg <= step;
    end
  end

  always @(posedge clk) begin
    if (load) begin
      {token_high_reg, token_low_reg} <= load_base;
      {row_high_reg, row_low_reg}     <= load_base;
      head_reg                        <= {ROW_W{1'b0}};
      last_head_reg                   <= load_last_head;
      head_stride_reg                 <= load_head_stride;
      token_stride_reg                <= load_token_stride;
    end else if (step) begin
      row_low_reg <= step_sum[LOW_W-1:0];
      carry_reg   <= step_sum[LOW_W];
      wrap_reg    <= head_wrap;
      head_reg    <= head_wrap ? {ROW_W{1'b0}} : (head_reg + 1'b1);
      if (head_wrap) begin
        token_low_reg <= step_sum[LOW_W-1:0];
      end
    end else if (carry_due_reg) begin
      row_high_reg <= high_sum;
      if (wrap_reg) begin
        token_high_reg <= high_sum;
      end
    end
  end

  assign ready = ready_reg;
  assign addr  = {row_high_reg, row_low_reg};

endmodule
