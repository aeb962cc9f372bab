`include "bmx_defs.vh"

module bmx_epi_read (
    input wire clk,
    input wire rst_n,
    input wire flush,

    // word entering the lanes
    input wire                                                           in_fp,
    input wire [                                         `BMX_JOB_W-1:0] in_job,
    input wire [                                        `BMX_SIZE_W-1:0] in_size,
    input wire                                                           in_ring_use,
    input wire [                                        `BMX_CIN_AW-1:0] in_ring,
    input wire [`BMX_BEAT_OFFSET_W-$clog2(`BMX_DATA_W / `BMX_ACC_W)-1:0] in_ring_part,
    input wire                                                           in_ring_release,
    input wire [                                   `BMX_ROW_BEATS_W-1:0] in_ring_words,
    input wire [                                        `BMX_ACC_AW-1:0] in_word,

    // c input ring and column vector writes
    input wire                        ring_write,
    input wire                        vector_write,
    /* verilator lint_off UNUSEDSIGNAL */
    // ring and vector addresses are eight and seven bits
    input wire [`BMX_DEST_ADDR_W-1:0] rw_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [     `BMX_DATA_W-1:0] rw_data,

    // read data, with the fields of its word
    output wire [                                        `BMX_DATA_W-1:0] ring_data,
    output wire [                                        `BMX_DATA_W-1:0] scale_data,
    output wire [                                        `BMX_DATA_W-1:0] bias_data,
    output wire [`BMX_BEAT_OFFSET_W-$clog2(`BMX_DATA_W / `BMX_ACC_W)-1:0] c_part,
    output wire [                                         `BMX_JOB_W-1:0] c_job,
    output wire [                                        `BMX_SIZE_W-1:0] c_size,
    output wire                                                           c_acc_fp,

    // c input ring words released
    output wire                        cin_free_valid,
    output wire [`BMX_ROW_BEATS_W-1:0] cin_free_words
);

  localparam JOB_W = `BMX_JOB_W;
  localparam DATA_W = `BMX_DATA_W;
  localparam LANES = DATA_W / `BMX_ACC_W;
  localparam LANE_W = $clog2(LANES);
  localparam OFFSET_W = `BMX_BEAT_OFFSET_W;
  localparam SIZE_W = `BMX_SIZE_W;
  localparam PART_W = OFFSET_W - LANE_W;
  localparam RING_AW = `BMX_CIN_AW;
  localparam RING_WORDS = 1 << RING_AW;
  localparam VEC_AW = `BMX_VEC_AW;
  localparam VEC_WORDS = 1 << VEC_AW;
  localparam ROW_WORDS_W = `BMX_ROW_BEATS_W;
  localparam STEP_W = 1 + JOB_W + SIZE_W + 1 + RING_AW + PART_W + 1 + ROW_WORDS_W + VEC_AW;
  localparam STEP_WORDS = VEC_AW;
  localparam STEP_RELEASE = STEP_WORDS + ROW_WORDS_W;
  localparam STEP_PART = STEP_RELEASE + 1;
  localparam STEP_RING = STEP_PART + PART_W;
  localparam STEP_USE = STEP_RING + RING_AW;
  localparam STEP_SIZE = STEP_USE + 1;
  localparam STEP_JOB = STEP_SIZE + SIZE_W;
  localparam STEP_FP = STEP_JOB + JOB_W;
  localparam SCALE_READ = 1;
  localparam BIAS_READ = 5;
  localparam RING_READ = 9;

  // ring and vector reads follow the word down the pipeline
  reg [STEP_W-1:0] step_reg[0:RING_READ+1];
  wire [STEP_W-1:0] step_in = {
    in_fp,
    in_job,
    in_size,
    in_ring_use,
    in_ring,
    in_ring_part,
    in_ring_release,
    in_ring_words,
    in_word
  };

  always @(posedge clk) begin : step_update
    integer t;
    if (!rst_n || flush) begin
      for (t = 0; t < RING_READ + 2; t = t + 1) begin
        step_reg[t] <= {STEP_W{1'b0}};
      end
    end else begin
      step_reg[0] <= step_in;
      for (t = 1; t < RING_READ + 2; t = t + 1) begin
        step_reg[t] <= step_reg[t-1];
      end
    end
  end

  wire [VEC_AW-1:0] scale_addr = step_reg[SCALE_READ][VEC_AW-1:0];
  wire [VEC_AW-1:0] bias_addr = step_reg[BIAS_READ][VEC_AW-1:0];
  wire ring_read = step_reg[RING_READ][STEP_USE];
  wire [RING_AW-1:0] ring_addr = step_reg[RING_READ][STEP_RING+:RING_AW];
  wire ring_release = step_reg[RING_READ][STEP_RELEASE];
  wire [ROW_WORDS_W-1:0] ring_release_words = step_reg[RING_READ][STEP_WORDS+:ROW_WORDS_W];
  assign c_part = step_reg[RING_READ+1][STEP_PART+:PART_W];

  // c input ring and column vectors
  bmx_ram_1r1w #(
      .WORDS (RING_WORDS),
      .WIDTH (DATA_W),
      .ADDR_W(RING_AW)
  ) u_ring (
      .clk    (clk),
      .wr_en  (ring_write),
      .wr_addr(rw_addr[RING_AW-1:0]),
      .wr_data(rw_data),
      .rd_en  (ring_read),
      .rd_addr(ring_addr),
      .rd_data(ring_data)
  );

  bmx_ram_1r1w #(
      .WORDS (VEC_WORDS),
      .WIDTH (DATA_W),
      .ADDR_W(VEC_AW)
  ) u_scale (
      .clk    (clk),
      .wr_en  (vector_write && !rw_addr[VEC_AW]),
      .wr_addr(rw_addr[VEC_AW-1:0]),
      .wr_data(rw_data),
      .rd_en  (1'b1),
      .rd_addr(scale_addr),
      .rd_data(scale_data)
  );

  bmx_ram_1r1w #(
      .WORDS (VEC_WORDS),
      .WIDTH (DATA_W),
      .ADDR_W(VEC_AW)
  ) u_bias (
      .clk    (clk),
      .wr_en  (vector_write && rw_addr[VEC_AW]),
      .wr_addr(rw_addr[VEC_AW-1:0]),
      .wr_data(rw_data),
      .rd_en  (1'b1),
      .rd_addr(bias_addr),
      .rd_data(bias_data)
  );

  reg cin_free_valid_reg;
  reg [ROW_WORDS_W-1:0] cin_free_words_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      cin_free_valid_reg <= 1'b0;
    end else begin
      cin_free_valid_reg <= ring_release;
    end
  end

  always @(posedge clk) begin
    cin_free_words_reg <= ring_release_words;
  end

  assign cin_free_valid = cin_free_valid_reg;
  assign cin_free_words = cin_free_words_reg;

  // fields of the word whose ring data is out
  assign c_job = step_reg[RING_READ+1][STEP_JOB+:JOB_W];
  assign c_size = step_reg[RING_READ+1][STEP_SIZE+:SIZE_W];
  assign c_acc_fp = step_reg[RING_READ+1][STEP_FP];

endmodule
