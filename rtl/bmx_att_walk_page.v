`include "bmx_att_defs.vh"

module bmx_att_walk_page (
    input wire clk,
    input wire rst_n,
    input wire kill,

    // job constants
    input wire [`BMX_STRIDE_W-1:0] page_stride,
    input wire [  `BMX_ADDR_W-1:0] k_base,
    input wire [  `BMX_ADDR_W-1:0] v_base,
    input wire [    `BMX_ADDR_W:0] limit_base,

    // block table entries in page order
    input wire                           in_valid,
    input wire [`BMX_ATT_PAGE_NUM_W-1:0] in_page,
    input wire                           in_push,
    input wire [    `BMX_ATT_BLOCKS_W:0] in_index,

    // page addresses
    output wire                       out_valid,
    output wire                       out_push,
    output wire [`BMX_ATT_BLOCKS_W:0] out_index,
    output wire [    `BMX_ADDR_W-1:0] out_k,
    output wire [    `BMX_ADDR_W-1:0] out_v,
    output wire                       out_fail,

    output wire busy
);

  localparam ADDR_W = `BMX_ADDR_W;
  localparam HALF_W = ADDR_W / 2;
  localparam STRIDE_W = `BMX_STRIDE_W;
  localparam NUM_W = `BMX_ATT_PAGE_NUM_W;
  localparam MULT_W = NUM_W / 2;
  localparam PART_W = MULT_W + STRIDE_W;
  localparam PROD_W = NUM_W + STRIDE_W;
  localparam SUM_W = PROD_W + 2;
  localparam HIGH_W = SUM_W - ADDR_W;
  localparam INDEX_W = `BMX_ATT_BLOCKS_W + 1;

  // the stage valid bits, with the FIFO and index tags alongside
  reg [4:0] valid_reg;
  reg [4:0] push_reg;
  reg [INDEX_W-1:0] index_reg[0:4];

  always @(posedge clk) begin
    if (!rst_n || kill) begin
      valid_reg <= 5'd0;
    end else begin
      valid_reg <= {valid_reg[3:0], in_valid};
    end
  end

  always @(posedge clk) begin : tag_shift
    integer stage;
    push_reg     <= {push_reg[3:0], in_push};
    index_reg[0] <= in_index;
    for (stage = 1; stage < 5; stage = stage + 1) begin
      index_reg[stage] <= index_reg[stage-1];
    end
  end

  // stage 1: the two halves of the page number times the stride, in carry-save form
  wire [PART_W-1:0] low_sum;
  wire [PART_W-1:0] low_carry;
  wire [PART_W-1:0] high_sum;
  wire [PART_W-1:0] high_carry;

  bmx_host_mul #(
      .MULT_W (MULT_W),
      .MCAND_W(STRIDE_W)
  ) u_low_mul (
      .clk  (clk),
      .load (in_valid),
      .mult (in_page[MULT_W-1:0]),
      .mcand(page_stride),
      .sum  (low_sum),
      .carry(low_carry)
  );

  bmx_host_mul #(
      .MULT_W (MULT_W),
      .MCAND_W(STRIDE_W)
  ) u_high_mul (
      .clk  (clk),
      .load (in_valid),
      .mult (in_page[NUM_W-1:MULT_W]),
      .mcand(page_stride),
      .sum  (high_sum),
      .carry(high_carry)
  );

  // stage 2: four partial sums to two
  wire [PROD_W-1:0] part_a = {{(PROD_W - PART_W) {1'b0}}, low_sum};
  wire [PROD_W-1:0] part_b = {{(PROD_W - PART_W) {1'b0}}, low_carry};
  wire [PROD_W-1:0] part_c = {high_sum, {MULT_W{1'b0}}};
  wire [PROD_W-1:0] part_d = {high_carry, {MULT_W{1'b0}}};
  wire [PROD_W-1:0] first_sum = part_a ^ part_b ^ part_c;
  wire [PROD_W-1:0] first_carry = ((part_a & part_b) | (part_a & part_c) | (part_b & part_c)) << 1;
  wire [PROD_W-1:0] prod_sum = first_sum ^ first_carry ^ part_d;
  wire [PROD_W-1:0] prod_carry = ((first_sum & first_carry) | (first_sum & part_d) |
                                  (first_carry & part_d)) << 1;

  reg [PROD_W-1:0] prod_sum_reg;
  reg [PROD_W-1:0] prod_carry_reg;

  always @(posedge clk) begin
    if (valid_reg[0]) begin
      prod_sum_reg   <= prod_sum;
      prod_carry_reg <= prod_carry;
    end
  end

  // stage 3: base plus product for K, V and the limit, low half added
  wire [SUM_W-1:0] prod_sum_ext = {2'b00, prod_sum_reg};
  wire [SUM_W-1:0] prod_carry_ext = {2'b00, prod_carry_reg};
  wire [SUM_W-1:0] limit_ext = {{(SUM_W - ADDR_W - 1) {1'b0}}, limit_base};

  // K and V are kept modulo 2^48, which is exact for every page that passes the limit
  function [2*ADDR_W-1:0] compress_addr;
    input [ADDR_W-1:0] a;
    input [ADDR_W-1:0] b;
    input [ADDR_W-1:0] c;
    reg [ADDR_W-1:0] carry;
    begin
      carry = ((a & b) | (a & c) | (b & c)) << 1;
      compress_addr = {a ^ b ^ c, carry};
    end
  endfunction

  function [2*SUM_W-1:0] compress_sum;
    input [SUM_W-1:0] a;
    input [SUM_W-1:0] b;
    input [SUM_W-1:0] c;
    reg [SUM_W-1:0] carry;
    begin
      carry = ((a & b) | (a & c) | (b & c)) << 1;
      compress_sum = {a ^ b ^ c, carry};
    end
  endfunction

  wire [2*ADDR_W-1:0] k_pair = compress_addr(
      k_base, prod_sum_reg[ADDR_W-1:0], prod_carry_reg[ADDR_W-1:0]
  );
  wire [2*ADDR_W-1:0] v_pair = compress_addr(
      v_base, prod_sum_reg[ADDR_W-1:0], prod_carry_reg[ADDR_W-1:0]
  );
  wire [2*SUM_W-1:0] limit_pair = compress_sum(limit_ext, prod_sum_ext, prod_carry_ext);

  wire [HALF_W:0] k_low = {1'b0, k_pair[ADDR_W+:HALF_W]} + {1'b0, k_pair[HALF_W-1:0]};
  wire [HALF_W:0] v_low = {1'b0, v_pair[ADDR_W+:HALF_W]} + {1'b0, v_pair[HALF_W-1:0]};
  wire [HALF_W:0] limit_low = {1'b0, limit_pair[SUM_W+:HALF_W]} + {1'b0, limit_pair[HALF_W-1:0]};

  reg [HALF_W-1:0] k_low_reg;
  reg k_low_carry_reg;
  reg [HALF_W-1:0] k_high_a_reg;
  reg [HALF_W-1:0] k_high_b_reg;
  reg [HALF_W-1:0] v_low_reg;
  reg v_low_carry_reg;
  reg [HALF_W-1:0] v_high_a_reg;
  reg [HALF_W-1:0] v_high_b_reg;
  reg limit_low_carry_reg;
  reg [SUM_W-HALF_W-1:0] limit_high_a_reg;
  reg [SUM_W-HALF_W-1:0] limit_high_b_reg;

  always @(posedge clk) begin
    if (valid_reg[1]) begin
      k_low_reg           <= k_low[HALF_W-1:0];
      k_low_carry_reg     <= k_low[HALF_W];
      k_high_a_reg        <= k_pair[ADDR_W+HALF_W+:HALF_W];
      k_high_b_reg        <= k_pair[HALF_W+:HALF_W];
      v_low_reg           <= v_low[HALF_W-1:0];
      v_low_carry_reg     <= v_low[HALF_W];
      v_high_a_reg        <= v_pair[ADDR_W+HALF_W+:HALF_W];
      v_high_b_reg        <= v_pair[HALF_W+:HALF_W];
      limit_low_carry_reg <= limit_low[HALF_W];
      limit_high_a_reg    <= limit_pair[2*SUM_W-1:SUM_W+HALF_W];
      limit_high_b_reg    <= limit_pair[SUM_W-1:HALF_W];
    end
  end

  // stage 4: high halves; bits of K and V past 2^48 only matter when the limit fails
  wire [HALF_W-1:0] k_high = k_high_a_reg + k_high_b_reg + {{(HALF_W - 1) {1'b0}}, k_low_carry_reg};
  wire [HALF_W-1:0] v_high = v_high_a_reg + v_high_b_reg + {{(HALF_W - 1) {1'b0}}, v_low_carry_reg};
  wire [HALF_W:0] limit_mid = {1'b0, limit_high_a_reg[HALF_W-1:0]} +
      {1'b0, limit_high_b_reg[HALF_W-1:0]} + {{HALF_W{1'b0}}, limit_low_carry_reg};

  reg [ADDR_W-1:0] k_addr_reg;
  reg [ADDR_W-1:0] v_addr_reg;
  reg limit_mid_carry_reg;
  reg [HIGH_W-1:0] limit_top_a_reg;
  reg [HIGH_W-1:0] limit_top_b_reg;

  always @(posedge clk) begin
    if (valid_reg[2]) begin
      k_addr_reg          <= {k_high, k_low_reg};
      v_addr_reg          <= {v_high, v_low_reg};
      limit_mid_carry_reg <= limit_mid[HALF_W];
      limit_top_a_reg     <= limit_high_a_reg[SUM_W-HALF_W-1:HALF_W];
      limit_top_b_reg     <= limit_high_b_reg[SUM_W-HALF_W-1:HALF_W];
    end
  end

  // stage 5: the page fails when its last byte lies at or past 2^48
  wire [HIGH_W-1:0] limit_top = limit_top_a_reg + limit_top_b_reg +
      {{(HIGH_W - 1) {1'b0}}, limit_mid_carry_reg};

  reg [ADDR_W-1:0] out_k_reg;
  reg [ADDR_W-1:0] out_v_reg;
  reg out_fail_reg;

  always @(posedge clk) begin
    if (valid_reg[3]) begin
      out_k_reg    <= k_addr_reg;
      out_v_reg    <= v_addr_reg;
      out_fail_reg <= (limit_top != {HIGH_W{1'b0}});
    end
  end

  assign out_valid = valid_reg[4];
  assign out_push = push_reg[4];
  assign out_index = index_reg[4];
  assign out_k = out_k_reg;
  assign out_v = out_v_reg;
  assign out_fail = out_fail_reg;
  assign busy = |valid_reg;

endmodule
