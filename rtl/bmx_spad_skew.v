`include "bmx_defs.vh"

module bmx_spad_skew (
    input wire clk,

    input wire                   wr_valid,
    input wire                   wr_lane_major,
    input wire [`BMX_STEP_W-1:0] wr_step,
    input wire [`BMX_DATA_W-1:0] wr_codes,

    input  wire [  `BMX_ROWS-1:0] lane_active,
    output wire [`BMX_DATA_W-1:0] lane_code
);

  localparam LANES = `BMX_ROWS;
  localparam DEPTH = `BMX_GROUP;
  localparam CODE_W = `BMX_CODE_W;
  localparam LANE_W = DEPTH * CODE_W;

  // Position p of a lane holds the code presented p cycles later, and every
  // lane shifts once per cycle. Codes are stored unpacked, so a group owns
  // exactly the 32 positions of its own output window, and a job can follow
  // any other with no gap whatever the formats and orientations.
  reg [LANE_W-1:0] lane_reg [0:LANES-1];
  reg [LANE_W-1:0] lane_next[0:LANES-1];

  always @* begin : skew_logic
    integer lane;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      lane_next[lane] = {{CODE_W{1'b0}}, lane_reg[lane][LANE_W-1:CODE_W]};
      // lane-major words fill one lane, K-major words one position per lane
      if (wr_valid && wr_lane_major && (wr_step == lane[`BMX_STEP_W-1:0])) begin
        lane_next[lane] = wr_codes;
      end else if (wr_valid && !wr_lane_major) begin
        lane_next[lane][CODE_W*lane+:CODE_W] = wr_codes[CODE_W*lane+:CODE_W];
      end
    end
  end

  always @(posedge clk) begin : skew_update
    integer lane;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      lane_reg[lane] <= lane_next[lane];
    end
  end

  // positions are not reset, so a lane is gated outside its group window
  genvar output_lane;
  generate
    for (output_lane = 0; output_lane < LANES; output_lane = output_lane + 1) begin : g_lane
      assign lane_code[CODE_W*output_lane+:CODE_W] =
          lane_reg[output_lane][CODE_W-1:0] & {CODE_W{lane_active[output_lane]}};
    end
  endgenerate

endmodule
