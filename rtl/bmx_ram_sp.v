module bmx_ram_sp #(
    parameter WORDS = 256,
    parameter WIDTH = 256,
    parameter ADDR_W = 8
) (
    input  wire              clk,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output reg  [ WIDTH-1:0] rdata
);

  // behavioural model, mapped to the fakeram7 macros in synthesis
  reg [WIDTH-1:0] mem[0:WORDS-1];

  always @(posedge clk) begin
    if (en) begin
      if (we) begin
        mem[addr] <= wdata;
      end else begin
        rdata <= mem[addr];
      end
    end
  end

endmodule
