`include "bmx_att_defs.vh"

module bmx_att_kv_exp_max #(
    parameter TAG_W = 8
) (
    input wire clk,
    input wire rst_n,

    input wire                   in_valid,
    input wire [      TAG_W-1:0] in_tag,
    input wire [`BMX_DATA_W-1:0] in_exponents,

    output wire             out_valid,
    output wire [TAG_W-1:0] out_tag,
    output wire [      7:0] out_max,

    output wire busy
);

  localparam ITEMS = `BMX_DATA_W / 8;
  localparam GROUPS = 4;
  localparam GROUP_ITEMS = ITEMS / GROUPS;

  // stage 0: exponents of the beat
  reg                   s0_valid_reg;
  reg [      TAG_W-1:0] s0_tag_reg;
  reg [`BMX_DATA_W-1:0] s0_exponents_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s0_valid_reg <= 1'b0;
    end else begin
      s0_valid_reg <= in_valid;
    end
  end

  always @(posedge clk) begin
    if (in_valid) begin
      s0_tag_reg       <= in_tag;
      s0_exponents_reg <= in_exponents;
    end
  end

  // stage 1: largest of each group of eight
  reg             s1_valid_reg;
  reg [TAG_W-1:0] s1_tag_reg;
  reg [      7:0] s1_max_reg   [0:GROUPS-1];
  reg [      7:0] group_max    [0:GROUPS-1];

  always @(*) begin : group_logic
    integer g;
    integer k;
    for (g = 0; g < GROUPS; g = g + 1) begin
      group_max[g] = s0_exponents_reg[8*g*GROUP_ITEMS+:8];
      for (k = 1; k < GROUP_ITEMS; k = k + 1) begin
        if (s0_exponents_reg[8*(g*GROUP_ITEMS+k)+:8] > group_max[g]) begin
          group_max[g] = s0_exponents_reg[8*(g*GROUP_ITEMS+k)+:8];
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= s0_valid_reg;
    end
  end

  always @(posedge clk) begin : s1_logic
    integer g;
    if (s0_valid_reg) begin
      s1_tag_reg <= s0_tag_reg;
      for (g = 0; g < GROUPS; g = g + 1) begin
        s1_max_reg[g] <= group_max[g];
      end
    end
  end

  // stage 2: largest of the four
  reg              s2_valid_reg;
  reg  [TAG_W-1:0] s2_tag_reg;
  reg  [      7:0] s2_max_reg;

  wire [      7:0] pair_low = (s1_max_reg[1] > s1_max_reg[0]) ? s1_max_reg[1] : s1_max_reg[0];
  wire [      7:0] pair_high = (s1_max_reg[3] > s1_max_reg[2]) ? s1_max_reg[3] : s1_max_reg[2];

  always @(posedge clk) begin
    if (!rst_n) begin
      s2_valid_reg <= 1'b0;
    end else begin
      s2_valid_reg <= s1_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (s1_valid_reg) begin
      s2_tag_reg <= s1_tag_reg;
      s2_max_reg <= (pair_high > pair_low) ? pair_high : pair_low;
    end
  end

  assign out_valid = s2_valid_reg;
  assign out_tag = s2_tag_reg;
  assign out_max = s2_max_reg;
  assign busy = s0_valid_reg || s1_valid_reg || s2_valid_reg;

endmodule
