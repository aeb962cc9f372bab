`timescale 1ns / 1ps

// simulation stand-ins for the asap7 fakeram and fakeregfile macros, which
// come with no model; reads are registered as in the RAM wrappers

module fakeram7_256x256 (
    input  wire         clk,
    input  wire         ce_in,
    input  wire         we_in,
    input  wire [  7:0] addr_in,
    input  wire [255:0] wd_in,
    output reg  [255:0] rd_out
);

  reg [255:0] mem[0:255];

  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end

endmodule

module fakeram7_64x256 (
    input  wire         clk,
    input  wire         ce_in,
    input  wire         we_in,
    input  wire [  5:0] addr_in,
    input  wire [255:0] wd_in,
    output reg  [255:0] rd_out
);

  reg [255:0] mem[0:63];

  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end

endmodule

module fakeram7_128x64 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [ 6:0] addr_in,
    input  wire [63:0] wd_in,
    output reg  [63:0] rd_out
);

  reg [63:0] mem[0:127];

  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end

endmodule

module fakeregfile_128x64 (
    input  wire        wclk,
    input  wire        wen_in,
    input  wire [ 6:0] waddr_in,
    input  wire [63:0] wdata_in,
    input  wire [63:0] wmask_in,
    input  wire        rclk,
    input  wire        ren_in,
    input  wire [ 6:0] raddr_in,
    output reg  [63:0] rdata_out
);

  reg [63:0] mem[0:127];
  integer bit_index;

  always @(posedge wclk) begin
    if (wen_in) begin
      for (bit_index = 0; bit_index < 64; bit_index = bit_index + 1) begin
        if (wmask_in[bit_index]) begin
          mem[waddr_in][bit_index] <= wdata_in[bit_index];
        end
      end
    end
  end

  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end

endmodule

module fakeregfile_64x64 (
    input  wire        wclk,
    input  wire        wen_in,
    input  wire [ 5:0] waddr_in,
    input  wire [63:0] wdata_in,
    input  wire [63:0] wmask_in,
    input  wire        rclk,
    input  wire        ren_in,
    input  wire [ 5:0] raddr_in,
    output reg  [63:0] rdata_out
);

  reg [63:0] mem[0:63];
  integer bit_index;

  always @(posedge wclk) begin
    if (wen_in) begin
      for (bit_index = 0; bit_index < 64; bit_index = bit_index + 1) begin
        if (wmask_in[bit_index]) begin
          mem[waddr_in][bit_index] <= wdata_in[bit_index];
        end
      end
    end
  end

  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end

endmodule

module fakeregfile_32x46 (
    input  wire        wclk,
    input  wire        wen_in,
    input  wire [ 4:0] waddr_in,
    input  wire [45:0] wdata_in,
    input  wire [45:0] wmask_in,
    input  wire        rclk,
    input  wire        ren_in,
    input  wire [ 4:0] raddr_in,
    output reg  [45:0] rdata_out
);

  reg [45:0] mem[0:31];
  integer bit_index;

  always @(posedge wclk) begin
    if (wen_in) begin
      for (bit_index = 0; bit_index < 46; bit_index = bit_index + 1) begin
        if (wmask_in[bit_index]) begin
          mem[waddr_in][bit_index] <= wdata_in[bit_index];
        end
      end
    end
  end

  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end

endmodule
