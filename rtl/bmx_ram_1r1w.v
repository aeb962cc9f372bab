module bmx_ram_1r1w #(
    parameter WORDS = 64,
    parameter WIDTH = 64,
    parameter ADDR_W = 6
) (
    input  wire              clk,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output reg  [ WIDTH-1:0] rd_data
);

  // behavioural model, mapped to a register file macro in synthesis
  reg [WIDTH-1:0] mem[0:WORDS-1];

  always @(posedge clk) begin
    if (wr_en) begin
      mem[wr_addr] <= wr_data;
    end
  end

  // a read of the word written in the same cycle returns the old contents
  always @(posedge clk) begin
    if (rd_en) begin
      rd_data <= mem[rd_addr];
    end
  end

endmodule
