`timescale 1ns / 1ps

// simulation stand-ins for the asap7 fakeram and fakeregfile macros, which
// come with no model; reads are registered as in the RAM wrappers

module bmx_gate_ram #(
    parameter WORDS  = 256,
    parameter WIDTH  = 256,
    parameter ADDR_W = 8
) (
    input  wire              clk,
    input  wire              ce_in,
    input  wire              we_in,
    input  wire [ADDR_W-1:0] addr_in,
    input  wire [ WIDTH-1:0] wd_in,
    output reg  [ WIDTH-1:0] rd_out
);

  reg [WIDTH-1:0] mem[0:WORDS-1];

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

module bmx_gate_regfile #(
    parameter WORDS  = 128,
    parameter WIDTH  = 64,
    parameter ADDR_W = 7
) (
    input  wire              wclk,
    input  wire              wen_in,
    input  wire [ADDR_W-1:0] waddr_in,
    input  wire [ WIDTH-1:0] wdata_in,
    input  wire [ WIDTH-1:0] wmask_in,
    input  wire              rclk,
    input  wire              ren_in,
    input  wire [ADDR_W-1:0] raddr_in,
    output reg  [ WIDTH-1:0] rdata_out
);

  reg [WIDTH-1:0] mem[0:WORDS-1];
  integer bit_index;

  always @(posedge wclk) begin
    if (wen_in) begin
      for (bit_index = 0; bit_index < WIDTH; bit_index = bit_index + 1) begin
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

module fakeram7_256x256 (
    input wire clk,
    input wire ce_in,
    input wire we_in,
    input wire [7:0] addr_in,
    input wire [255:0] wd_in,
    output wire [255:0] rd_out
);

  bmx_gate_ram #(
      .WORDS (256),
      .WIDTH (256),
      .ADDR_W(8)
  ) u_ram (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule

module fakeram7_64x256 (
    input wire clk,
    input wire ce_in,
    input wire we_in,
    input wire [5:0] addr_in,
    input wire [255:0] wd_in,
    output wire [255:0] rd_out
);

  bmx_gate_ram #(
      .WORDS (64),
      .WIDTH (256),
      .ADDR_W(6)
  ) u_ram (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule

module fakeram7_128x64 (
    input wire clk,
    input wire ce_in,
    input wire we_in,
    input wire [6:0] addr_in,
    input wire [63:0] wd_in,
    output wire [63:0] rd_out
);

  bmx_gate_ram #(
      .WORDS (128),
      .WIDTH (64),
      .ADDR_W(7)
  ) u_ram (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule

module fakeregfile_128x64 (
    input wire wclk,
    input wire wen_in,
    input wire [6:0] waddr_in,
    input wire [63:0] wdata_in,
    input wire [63:0] wmask_in,
    input wire rclk,
    input wire ren_in,
    input wire [6:0] raddr_in,
    output wire [63:0] rdata_out
);

  bmx_gate_regfile #(
      .WORDS (128),
      .WIDTH (64),
      .ADDR_W(7)
  ) u_regfile (
      .wclk     (wclk),
      .wen_in   (wen_in),
      .waddr_in (waddr_in),
      .wdata_in (wdata_in),
      .wmask_in (wmask_in),
      .rclk     (rclk),
      .ren_in   (ren_in),
      .raddr_in (raddr_in),
      .rdata_out(rdata_out)
  );

endmodule

module fakeregfile_64x64 (
    input wire wclk,
    input wire wen_in,
    input wire [5:0] waddr_in,
    input wire [63:0] wdata_in,
    input wire [63:0] wmask_in,
    input wire rclk,
    input wire ren_in,
    input wire [5:0] raddr_in,
    output wire [63:0] rdata_out
);

  bmx_gate_regfile #(
      .WORDS (64),
      .WIDTH (64),
      .ADDR_W(6)
  ) u_regfile (
      .wclk     (wclk),
      .wen_in   (wen_in),
      .waddr_in (waddr_in),
      .wdata_in (wdata_in),
      .wmask_in (wmask_in),
      .rclk     (rclk),
      .ren_in   (ren_in),
      .raddr_in (raddr_in),
      .rdata_out(rdata_out)
  );

endmodule

module fakeregfile_32x46 (
    input wire wclk,
    input wire wen_in,
    input wire [4:0] waddr_in,
    input wire [45:0] wdata_in,
    input wire [45:0] wmask_in,
    input wire rclk,
    input wire ren_in,
    input wire [4:0] raddr_in,
    output wire [45:0] rdata_out
);

  bmx_gate_regfile #(
      .WORDS (32),
      .WIDTH (46),
      .ADDR_W(5)
  ) u_regfile (
      .wclk     (wclk),
      .wen_in   (wen_in),
      .waddr_in (waddr_in),
      .wdata_in (wdata_in),
      .wmask_in (wmask_in),
      .rclk     (rclk),
      .ren_in   (ren_in),
      .raddr_in (raddr_in),
      .rdata_out(rdata_out)
  );

endmodule
